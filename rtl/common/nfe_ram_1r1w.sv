module nfe_ram_1r1w #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    parameter  bit          MACRO  = 1'b0,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk_i,
    // read port
    input logic re_i,
    input logic [ADDR_W-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o,
    // write port
    input logic we_i,
    input logic [ADDR_W-1:0] waddr_i,
    input logic [WIDTH-1:0] wdata_i,
    input logic [WIDTH-1:0] wmask_i
);

  // arrays above 4096 bits, and smaller ones that set MACRO, map onto the ASAP7
  // fakeregfile macros in synthesis
`ifdef NFE_ASAP7_MACROS
  localparam bit USE_MACRO = MACRO || (DEPTH * WIDTH > 4096);
`else
  localparam bit USE_MACRO = 1'b0;
  logic unused_macro;
  assign unused_macro = MACRO;
`endif

  if (USE_MACRO) begin : g_macro
    localparam int unsigned MACRO_DEPTH = (DEPTH == 32) ? 32 : (DEPTH == 64) ? 64 : 128;
    localparam int unsigned MACRO_W = (DEPTH == 32) ? 46 : 64;
    localparam int unsigned ROW_W = $clog2(MACRO_DEPTH);
    localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned TILES = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int unsigned PAD_W = TILES * MACRO_W;

    logic [BANKS-1:0] read_bank;
    logic [BANKS-1:0] write_bank;
    logic [BANKS-1:0] ren;
    logic [BANKS-1:0] wen;
    logic [PAD_W-1:0] wdata_pad;
    logic [PAD_W-1:0] wmask_pad;
    logic [PAD_W-1:0] bank_rdata [BANKS];
    logic [PAD_W-1:0] rdata_pad;

    if (DEPTH != 32 && DEPTH != 64 && (DEPTH < 128 || DEPTH % 128 != 0)) begin : g_no_macro
      $error("nfe_ram_1r1w: no ASAP7 register file of depth %0d", DEPTH);
    end

    // padding columns are never written, their mask bits are clear
    assign wdata_pad = PAD_W'(wdata_i);
    assign wmask_pad = PAD_W'(wmask_i);
    // rdata_o holds between reads only because a macro keeps rdata_out while
    // ren_in is low, which the Liberty view of the macros does not state
    assign ren = read_bank & {BANKS{re_i}};
    assign wen = write_bank & {BANKS{we_i}};

    // bank select
    if (BANKS == 1) begin : g_one_bank
      assign read_bank  = 1'b1;
      assign write_bank = 1'b1;
      assign rdata_pad  = bank_rdata[0];
    end else begin : g_banks
      localparam int unsigned BANK_W = ADDR_W - ROW_W;

      logic [BANKS-1:0] read_bank_q;

      for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_select
        assign read_bank[bank]  = raddr_i[ADDR_W-1:ROW_W] == BANK_W'(bank);
        assign write_bank[bank] = waddr_i[ADDR_W-1:ROW_W] == BANK_W'(bank);
      end

      // the row select follows the data, so it only moves with a read
      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_bank_q <= read_bank;
        end
      end

      always_comb begin
        rdata_pad = '0;
        for (int unsigned bank = 0; bank < BANKS; bank++) begin
          rdata_pad |= bank_rdata[bank] & {PAD_W{read_bank_q[bank]}};
        end
      end
    end

    assign rdata_o = rdata_pad[WIDTH-1:0];

    if (PAD_W > WIDTH) begin : g_unused_columns
      logic unused_rdata;
      assign unused_rdata = ^rdata_pad[PAD_W-1:WIDTH];
    end

    // macros, stacked by depth and tiled across the width
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
        if (DEPTH == 32) begin : g_32
          fakeregfile_32x46 u_macro (
              .rclk(clk_i),
              .ren_in(ren[bank]),
              .raddr_in(raddr_i[ROW_W-1:0]),
              .rdata_out(bank_rdata[bank][tile*MACRO_W+:MACRO_W]),
              .wclk(clk_i),
              .wen_in(wen[bank]),
              .waddr_in(waddr_i[ROW_W-1:0]),
              .wdata_in(wdata_pad[tile*MACRO_W+:MACRO_W]),
              .wmask_in(wmask_pad[tile*MACRO_W+:MACRO_W])
          );
        end else if (DEPTH == 64) begin : g_64
          fakeregfile_64x64 u_macro (
              .rclk(clk_i),
              .ren_in(ren[bank]),
              .raddr_in(raddr_i[ROW_W-1:0]),
              .rdata_out(bank_rdata[bank][tile*MACRO_W+:MACRO_W]),
              .wclk(clk_i),
              .wen_in(wen[bank]),
              .waddr_in(waddr_i[ROW_W-1:0]),
              .wdata_in(wdata_pad[tile*MACRO_W+:MACRO_W]),
              .wmask_in(wmask_pad[tile*MACRO_W+:MACRO_W])
          );
        end else if (DEPTH >= 128) begin : g_128
          fakeregfile_128x64 u_macro (
              .rclk(clk_i),
              .ren_in(ren[bank]),
              .raddr_in(raddr_i[ROW_W-1:0]),
              .rdata_out(bank_rdata[bank][tile*MACRO_W+:MACRO_W]),
              .wclk(clk_i),
              .wen_in(wen[bank]),
              .waddr_in(waddr_i[ROW_W-1:0]),
              .wdata_in(wdata_pad[tile*MACRO_W+:MACRO_W]),
              .wmask_in(wmask_pad[tile*MACRO_W+:MACRO_W])
          );
        end
      end
    end
  end else begin : g_flops
    // contents start random when the simulator randomizes state
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        for (int unsigned column = 0; column < WIDTH; column++) begin
          if (wmask_i[column]) begin
            mem[waddr_i][column] <= wdata_i[column];
          end
        end
      end
      if (re_i) begin
        rdata_o <= mem[raddr_i];
      end
    end
  end

endmodule
