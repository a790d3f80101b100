module nfe_btb
  import nfe_pkg::*;
#(
    localparam int unsigned ROWS   = BTB_SETS / BTB_BANKS,
    localparam int unsigned BANK_W = $clog2(BTB_BANKS),
    localparam int unsigned WAY_W  = $clog2(BTB_WAYS)
) (
    input logic clk_i,
    input logic rst_i,
    input logic   lookup_i,
    input vaddr_t lookup_start_i,
    input vaddr_t s1_start_i,
    output logic hit_o,
    output logic [WAY_W-1:0] hit_way_o,
    output logic [BTB_WAYS-1:0] set_valid_o,
    output btb_entry_t entry_o,
    input logic train_we_i,
    input logic [BTB_SET_W-1:0] train_set_i,
    input logic [WAY_W-1:0] train_way_i,
    input btb_entry_t train_entry_i
);
endmodule

module nfe_tage
  import nfe_pkg::*;
#(
    parameter int unsigned TAGE_TABLES = nfe_pkg::TAGE_TABLES
) (
    input logic clk_i,
    input logic rst_i,
    input logic lookup_i,
    input vaddr_t lookup_start_i,
    input tage_fold_t [TAGE_MAX_TABLES-1:0] lookup_fold_i,
    output logic [BTB_SLOTS-1:0] taken_o,
    output logic [BTB_SLOTS-1:0][1:0] bim_ctr_o,
    output tage_meta_t [TAGE_MAX_TABLES-1:0] meta_o,
    input logic [BTB_SLOTS-1:0] train_we_i,
    input logic [BIM_IDX_W-1:0] train_idx_i,
    input logic [BTB_SLOTS-1:0][1:0] train_ctr_i,
    input logic [TAGE_MAX_TABLES-1:0][BTB_SLOTS-1:0] tage_we_i,
    input logic [TAGE_MAX_TABLES-1:0][TAGE_IDX_W-1:0] tage_idx_i,
    input tage_entry_t [TAGE_MAX_TABLES-1:0][BTB_SLOTS-1:0] tage_entry_i
);
endmodule

module nfe_ras_ind
  import nfe_pkg::*;
#(
    localparam int unsigned BANK_W = $clog2(IND_BANKS)
) (
    input logic clk_i,
    input logic rst_i,
    input logic lookup_i,
    input vaddr_t lookup_start_i,
    input logic [IND_FOLD_W-1:0] lookup_fold_i,
    output logic ind_hit_o,
    output vaddr_t ind_target_o,
    output ind_meta_t ind_meta_o,
    input logic ind_we_i,
    input logic [IND_IDX_W-1:0] ind_idx_i,
    input ind_entry_t ind_entry_i,
    input logic   push_i,
    input logic   pop_i,
    input vaddr_t push_addr_i,
    input logic   repair_i,
    input snap_t  repair_snap_i,
    input logic   repair_push_i,
    input logic   repair_pop_i,
    input vaddr_t repair_addr_i,
    output vaddr_t top_o,
    output snap_t  snap_o
);
endmodule

module nfe_ubtb
  import nfe_pkg::*;
#(
    localparam int unsigned IDX_W = $clog2(UBTB_ENTRIES)
) (
    input logic clk_i,
    input logic rst_i,
    input vaddr_t lookup_start_i,
    input logic lookup_used_i,
    output logic hit_o,
    output logic [IDX_W-1:0] hit_idx_o,
    output logic [OFF_W-1:0] end_off_o,
    output logic taken_o,
    output vaddr_t target_o,
    output logic [HIST_CNT_W-1:0] hist_cnt_o,
    output logic hist_taken_o,
    input logic wr_i,
    input logic wr_hit_i,
    input logic [IDX_W-1:0] wr_hit_idx_i,
    input vaddr_t wr_start_i,
    input logic [OFF_W-1:0] wr_end_off_i,
    input logic wr_taken_i,
    input vaddr_t wr_target_i,
    input logic [HIST_CNT_W-1:0] wr_hist_cnt_i,
    input logic wr_hist_taken_i
);
endmodule

module nfe_succ
  import nfe_pkg::*;
#(
    parameter int unsigned ENTRIES = 2048,
    parameter int unsigned WAYS = 4,
    parameter int unsigned BANKS = BTB_BANKS,
    parameter int unsigned WBUF_DEPTH = 4,
    localparam int unsigned SETS = ENTRIES / WAYS,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned WAY_W = $clog2(WAYS)
) (
    input logic clk_i,
    input logic rst_i,
    input logic   lookup_i,
    input vaddr_t s0_start_i,
    input logic   s0_wr_i,
    input  logic   s1_valid_i,
    input  vaddr_t s1_start_i,
    input  logic   flush_i,
    output logic   hit_o,
    output pred_t  pred_o,
    input logic  override_i,
    input pred_t override_pred_i
);
endmodule

module nfe_tage_hist
  import nfe_pkg::*;
#(
    parameter int unsigned TAGE_TABLES = nfe_pkg::TAGE_TABLES
) (
    input logic clk_i,
    input logic rst_i,
    output hist_t hist_o,
    output logic [GHIST_BUF-1:0] ghist_o,
    input logic advance_i,
    input logic [HIST_CNT_W-1:0] advance_cnt_i,
    input logic advance_taken_i,
    input logic override_i,
    input hist_t override_hist_i,
    input logic [HIST_CNT_W-1:0] override_cnt_i,
    input logic override_taken_i,
    input logic repair_i,
    input hist_t repair_hist_i,
    input logic [REPAIR_CNT_W-1:0] repair_cnt_i,
    input logic repair_taken_i
);
endmodule
