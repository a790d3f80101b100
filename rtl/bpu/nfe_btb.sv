module nfe_btb
  import nfe_pkg::*;
#(
    localparam int unsigned ROWS   = BTB_SETS / BTB_BANKS,
    localparam int unsigned BANK_W = $clog2(BTB_BANKS),
    localparam int unsigned WAY_W  = $clog2(BTB_WAYS)
) (
    input logic clk_i,
    input logic rst_i,

    // s0 lookup launch
    input logic   lookup_i,
    input vaddr_t lookup_start_i,

    // s1 result for the block launched last cycle
    input vaddr_t s1_start_i,
    output logic hit_o,
    output logic [WAY_W-1:0] hit_way_o,
    output logic [BTB_WAYS-1:0] set_valid_o,
    output btb_entry_t entry_o,

    // training write
    input logic train_we_i,
    input logic [BTB_SET_W-1:0] train_set_i,
    input logic [WAY_W-1:0] train_way_i,
    input btb_entry_t train_entry_i
);

  localparam int unsigned ENTRY_W = $bits(btb_entry_t);

  logic [BTB_SET_W-1:0] lookup_set;
  logic [BANK_W-1:0] lookup_bank;
  logic [BANK_W-1:0] s1_bank;
  logic [BANK_W-1:0] train_bank;

  logic [BTB_WAYS-1:0][BTB_SETS-1:0] valid_q;
  logic [BTB_WAYS-1:0] set_valid_q;

  btb_entry_t [BTB_WAYS-1:0][BTB_BANKS-1:0] bank_rdata;
  btb_entry_t [BTB_WAYS-1:0] way_entry;
  logic [BTB_WAYS-1:0] way_hit;

  assign lookup_set = btb_set(lookup_start_i);
  assign lookup_bank = lookup_set[BANK_W-1:0];
  assign s1_bank = pred_bank(s1_start_i);
  assign train_bank = train_set_i[BANK_W-1:0];

  // one macro per way and bank
  for (genvar way = 0; way < BTB_WAYS; way++) begin : g_way
    for (genvar bank = 0; bank < BTB_BANKS; bank++) begin : g_bank
      logic write;
      logic read;

      assign write = train_we_i && (train_way_i == WAY_W'(way)) && (train_bank == BANK_W'(bank));
      assign read  = lookup_i && (lookup_bank == BANK_W'(bank));

      nfe_ram_1rw #(
          .DEPTH(ROWS),
          .WIDTH(ENTRY_W)
      ) u_ram (
          .clk_i(clk_i),
          .en_i(write || read),
          .we_i(write),
          .addr_i(write ? train_set_i[BTB_SET_W-1:BANK_W] : lookup_set[BTB_SET_W-1:BANK_W]),
          .wdata_i(train_entry_i),
          .rdata_o(bank_rdata[way][bank])
      );
    end

    assign way_entry[way] = bank_rdata[way][s1_bank];
  end

  // valid bits in flops, read with the launch
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      valid_q <= '0;
    end else if (train_we_i) begin
      valid_q[train_way_i][train_set_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      set_valid_q <= '0;
    end else if (lookup_i) begin
      for (int way = 0; way < BTB_WAYS; way++) begin
        set_valid_q[way] <= valid_q[way][lookup_set];
      end
    end
  end

  // tag compare, lowest way wins
  always_comb begin
    hit_way_o = '0;
    for (int way = 0; way < BTB_WAYS; way++) begin
      way_hit[way] = set_valid_q[way] && (way_entry[way].tag == btb_tag(s1_start_i));
    end
    for (int way = BTB_WAYS - 1; way >= 0; way--) begin
      if (way_hit[way]) begin
        hit_way_o = WAY_W'(way);
      end
    end
  end

  assign hit_o = |way_hit;
  assign entry_o = way_entry[hit_way_o];
  assign set_valid_o = set_valid_q;

endmodule
