module nfe_ram_1rw #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 128,
    parameter  bit          MACRO  = 1'b0,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic en_i,
    input logic we_i,
    input logic [ADDR_W-1:0] addr_i,
    input logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  // arrays above 4096 bits, and smaller ones that set MACRO, map onto the ASAP7
  // fakeram macros in synthesis
`ifdef NFE_ASAP7_MACROS
  localparam bit USE_MACRO = MACRO || (DEPTH * WIDTH > 4096);
`else
  localparam bit USE_MACRO = 1'b0;
  logic unused_macro;
  assign unused_macro = MACRO;
`endif

  if (USE_MACRO) begin : g_macro
    localparam int unsigned MACRO_W = (DEPTH == 64) ? 256 : (DEPTH == 128) ? 64 : (DEPTH == 512) ? 8 : (DEPTH == 2048) ? 39 : 128;
    localparam int unsigned TILES = (WIDTH + MACRO_W - 1) / MACRO_W;

    logic [TILES*MACRO_W-1:0] wdata_pad;
    logic [TILES*MACRO_W-1:0] rdata_pad;

    if (DEPTH != 64 && DEPTH != 128 && DEPTH != 256 && DEPTH != 512 && DEPTH != 2048) begin : g_no_macro
      $error("nfe_ram_1rw: no ASAP7 macro of depth %0d", DEPTH);
    end

    assign wdata_pad = {{(TILES * MACRO_W - WIDTH) {1'b0}}, wdata_i};
    assign rdata_o   = rdata_pad[WIDTH-1:0];

    // one macro per column, since the macros have no write mask
    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      if (DEPTH == 64) begin : g_64
        fakeram7_64x256 u_macro (
            .rd_out(rdata_pad[tile*MACRO_W+:MACRO_W]),
            .addr_in(addr_i),
            .we_in(we_i),
            .wd_in(wdata_pad[tile*MACRO_W+:MACRO_W]),
            .clk(clk_i),
            .ce_in(en_i)
        );
      end else if (DEPTH == 128) begin : g_128
        fakeram7_128x64 u_macro (
            .rd_out(rdata_pad[tile*MACRO_W+:MACRO_W]),
            .addr_in(addr_i),
            .we_in(we_i),
            .wd_in(wdata_pad[tile*MACRO_W+:MACRO_W]),
            .clk(clk_i),
            .ce_in(en_i)
        );
      end else if (DEPTH == 512) begin : g_512
        fakeram_512x8 u_macro (
            .rd_out(rdata_pad[tile*MACRO_W+:MACRO_W]),
            .addr_in(addr_i),
            .we_in(we_i),
            .wd_in(wdata_pad[tile*MACRO_W+:MACRO_W]),
            .clk(clk_i),
            .ce_in(en_i)
        );
      end else if (DEPTH == 2048) begin : g_2048
        fakeram7_2048x39 u_macro (
            .rd_out(rdata_pad[tile*MACRO_W+:MACRO_W]),
            .addr_in(addr_i),
            .we_in(we_i),
            .wd_in(wdata_pad[tile*MACRO_W+:MACRO_W]),
            .clk(clk_i),
            .ce_in(en_i)
        );
      end else begin : g_256
        fakeram_256x128 u_macro (
            .rd_out(rdata_pad[tile*MACRO_W+:MACRO_W]),
            .addr_in(addr_i),
            .we_in(we_i),
            .wd_in(wdata_pad[tile*MACRO_W+:MACRO_W]),
            .clk(clk_i),
            .ce_in(en_i)
        );
      end
    end
  end else begin : g_flops
    // contents start random when the simulator randomizes state
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem[addr_i];
        end
      end
    end
  end

endmodule
