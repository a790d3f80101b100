module nfe_tage
  import nfe_pkg::*;
#(
    localparam int unsigned ROWS   = BIM_ENTRIES / BIM_BANKS,
    localparam int unsigned BANK_W = $clog2(BIM_BANKS)
) (
    input logic clk_i,
    // the bimodal base holds no control state to reset
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rst_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // s0 lookup launch
    input logic   lookup_i,
    input vaddr_t lookup_start_i,

    // s1 direction per slot
    input logic [BANK_W-1:0] s1_bank_i,
    output logic [BTB_SLOTS-1:0] taken_o,
    output logic [BTB_SLOTS-1:0][1:0] bim_ctr_o,

    // training write
    input logic [BTB_SLOTS-1:0] train_we_i,
    input logic [BIM_IDX_W-1:0] train_idx_i,
    input logic [BTB_SLOTS-1:0][1:0] train_ctr_i
);

  logic [BIM_IDX_W-1:0] lookup_idx;
  logic [BANK_W-1:0] lookup_bank;
  logic [BANK_W-1:0] train_bank;

  logic [BTB_SLOTS-1:0][BIM_BANKS-1:0][1:0] bank_rdata;

  assign lookup_idx  = bim_index(lookup_start_i);
  assign lookup_bank = lookup_idx[BANK_W-1:0];
  assign train_bank  = train_idx_i[BANK_W-1:0];

  // bimodal base, 2,048 bits per slot and bank, so flops with a registered read
  for (genvar slot = 0; slot < BTB_SLOTS; slot++) begin : g_slot
    for (genvar bank = 0; bank < BIM_BANKS; bank++) begin : g_bank
      logic [1:0] ctr_q[ROWS];
      logic write;
      logic read;

      assign write = train_we_i[slot] && (train_bank == BANK_W'(bank));
      assign read  = lookup_i && (lookup_bank == BANK_W'(bank));

      always_ff @(posedge clk_i) begin
        if (write) begin
          ctr_q[train_idx_i[BIM_IDX_W-1:BANK_W]] <= train_ctr_i[slot];
        end else if (read) begin
          bank_rdata[slot][bank] <= ctr_q[lookup_idx[BIM_IDX_W-1:BANK_W]];
        end
      end
    end

    assign bim_ctr_o[slot] = bank_rdata[slot][s1_bank_i];
    assign taken_o[slot]   = bim_ctr_o[slot][1];
  end

endmodule
