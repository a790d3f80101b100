module nfe_ctrl_part
  import nfe_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int unsigned FTQ_DEPTH   = nfe_pkg::FTQ_DEPTH,
    parameter int unsigned TAGE_TABLES = nfe_pkg::TAGE_TABLES
    // verilator lint_on VARHIDDEN
) (
    input logic clk_i,
    input logic rst_i,

    // back-end redirect
    input logic redirect_valid_i,
    input logic [2:0] redirect_cause_i,
    input logic [FTQ_IDX_W-1:0] redirect_ftq_idx_i,
    input logic [OFF_W-1:0] redirect_offset_i,
    input logic [PC_W-1:0] redirect_target_i,
    input logic [2:0] redirect_kind_i,
    input logic redirect_taken_i,
    input logic redirect_rvc_i,
    input logic [PC_W-1:0] redirect_br_target_i,
    input logic [PC_W-1:0] sfence_vaddr_i,
    input logic [ASID_W-1:0] sfence_asid_i,
    input logic sfence_rs1_zero_i,
    input logic sfence_rs2_zero_i,

    // commit
    input logic [COMMIT_W-1:0] commit_valid_i,
    input logic [COMMIT_W-1:0][FTQ_IDX_W-1:0] commit_ftq_idx_i,
    input logic [COMMIT_W-1:0] commit_last_i,

    // predecode correction
    input logic correction_valid_i,
    input ftq_idx_t correction_ftq_idx_i,
    input logic [OFF_W-1:0] correction_offset_i,
    input vaddr_t correction_target_i,
    input br_kind_e correction_kind_i,
    input logic correction_taken_i,
    input logic correction_rvc_i,
    input vaddr_t correction_br_target_i,

    // applied redirect
    output logic redirect_valid_o,
    output redirect_cause_e redirect_cause_o,
    output ftq_idx_t redirect_ftq_idx_o,
    output logic [OFF_W-1:0] redirect_offset_o,
    output vaddr_t redirect_target_o,
    output logic redirect_target_wide_o,
    output logic [PC_W-1:VA_W] redirect_target_high_o,
    output logic redirect_flush_all_o,
    output logic redirect_inclusive_o,
    output br_kind_e redirect_kind_o,
    output logic redirect_taken_o,
    output logic redirect_rvc_o,
    output vaddr_t redirect_br_target_o,
    output logic [PC_W-1:0] redirect_sfence_vaddr_o,
    output logic [ASID_W-1:0] redirect_sfence_asid_o,
    output logic redirect_sfence_rs1_zero_o,
    output logic redirect_sfence_rs2_zero_o,
    output logic redirect_halted_o,

    // commit and training
    output logic [COMMIT_W-1:0] ftq_cm_valid_o,
    output ftq_idx_t [COMMIT_W-1:0] ftq_cm_idx_o,
    output logic [COMMIT_W-1:0] ftq_cm_last_o,
    input logic ftq_tr_valid_i,
    input ftq_idx_t ftq_tr_idx_i,
    input ftq_entry_t ftq_tr_entry_i,
    output logic ftq_tr_take_o,
    input logic ftq_empty_i,

    // training writes
    output logic train_btb_we_o,
    output logic [BTB_SET_W-1:0] train_btb_set_o,
    output logic [1:0] train_btb_way_o,
    output btb_entry_t train_btb_entry_o,
    output logic [BTB_SLOTS-1:0] train_bim_we_o,
    output logic [BIM_IDX_W-1:0] train_bim_idx_o,
    output logic [BTB_SLOTS-1:0][1:0] train_bim_ctr_o,
    output logic [TAGE_MAX_TABLES-1:0][BTB_SLOTS-1:0] train_tage_we_o,
    output logic [TAGE_MAX_TABLES-1:0][TAGE_IDX_W-1:0] train_tage_idx_o,
    output tage_entry_t [TAGE_MAX_TABLES-1:0][BTB_SLOTS-1:0] train_tage_entry_o,
    output logic train_ind_we_o,
    output logic [IND_IDX_W-1:0] train_ind_idx_o,
    output ind_entry_t train_ind_entry_o,

    // stall events
    input logic ev_override_i,
    input logic ev_ftq_full_i,
    input logic ev_itlb_miss_i,
    input logic ev_icache_miss_i,
    input logic ev_uoc_miss_i,
    input logic ev_uopq_full_i,
    input logic ev_delivery_bubble_i,
    input logic uop_delivered_i,
    output logic [NUM_EVENTS-1:0] event_o
);

  nfe_correction_if u_correction_if ();
  nfe_redirect_if u_redirect_if ();
  nfe_ftq_ctrl_if u_ftq_if ();
  nfe_train_if u_train_if ();

  // predecode correction
  assign u_correction_if.valid = correction_valid_i;
  assign u_correction_if.ftq_idx = correction_ftq_idx_i;
  assign u_correction_if.offset = correction_offset_i;
  assign u_correction_if.target = correction_target_i;
  assign u_correction_if.kind = correction_kind_i;
  assign u_correction_if.taken = correction_taken_i;
  assign u_correction_if.rvc = correction_rvc_i;
  assign u_correction_if.br_target = correction_br_target_i;

  // applied redirect
  assign redirect_valid_o = u_redirect_if.valid;
  assign redirect_cause_o = u_redirect_if.cause;
  assign redirect_ftq_idx_o = u_redirect_if.ftq_idx;
  assign redirect_offset_o = u_redirect_if.offset;
  assign redirect_target_o = u_redirect_if.target;
  assign redirect_target_wide_o = u_redirect_if.target_wide;
  assign redirect_target_high_o = u_redirect_if.target_high;
  assign redirect_flush_all_o = u_redirect_if.flush_all;
  assign redirect_inclusive_o = u_redirect_if.inclusive;
  assign redirect_kind_o = u_redirect_if.kind;
  assign redirect_taken_o = u_redirect_if.taken;
  assign redirect_rvc_o = u_redirect_if.rvc;
  assign redirect_br_target_o = u_redirect_if.br_target;
  assign redirect_sfence_vaddr_o = u_redirect_if.sfence_vaddr;
  assign redirect_sfence_asid_o = u_redirect_if.sfence_asid;
  assign redirect_sfence_rs1_zero_o = u_redirect_if.sfence_rs1_zero;
  assign redirect_sfence_rs2_zero_o = u_redirect_if.sfence_rs2_zero;
  assign redirect_halted_o = u_redirect_if.halted;

  // commit and training
  assign ftq_cm_valid_o = u_ftq_if.cm_valid;
  assign ftq_cm_idx_o = u_ftq_if.cm_idx;
  assign ftq_cm_last_o = u_ftq_if.cm_last;
  assign u_ftq_if.tr_valid = ftq_tr_valid_i;
  assign u_ftq_if.tr_idx = ftq_tr_idx_i;
  assign u_ftq_if.tr_entry = ftq_tr_entry_i;
  assign ftq_tr_take_o = u_ftq_if.tr_take;
  assign u_ftq_if.empty = ftq_empty_i;

  // training writes
  assign train_btb_we_o = u_train_if.btb_we;
  assign train_btb_set_o = u_train_if.btb_set;
  assign train_btb_way_o = u_train_if.btb_way;
  assign train_btb_entry_o = u_train_if.btb_entry;
  assign train_bim_we_o = u_train_if.bim_we;
  assign train_bim_idx_o = u_train_if.bim_idx;
  assign train_bim_ctr_o = u_train_if.bim_ctr;
  assign train_tage_we_o = u_train_if.tage_we;
  assign train_tage_idx_o = u_train_if.tage_idx;
  assign train_tage_entry_o = u_train_if.tage_entry;
  assign train_ind_we_o = u_train_if.ind_we;
  assign train_ind_idx_o = u_train_if.ind_idx;
  assign train_ind_entry_o = u_train_if.ind_entry;

  nfe_ctrl #(
      .FTQ_DEPTH  (FTQ_DEPTH),
      .TAGE_TABLES(TAGE_TABLES)
  ) u_ctrl (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect_valid_i(redirect_valid_i),
      .redirect_cause_i(redirect_cause_i),
      .redirect_ftq_idx_i(redirect_ftq_idx_i),
      .redirect_offset_i(redirect_offset_i),
      .redirect_target_i(redirect_target_i),
      .redirect_kind_i(redirect_kind_i),
      .redirect_taken_i(redirect_taken_i),
      .redirect_rvc_i(redirect_rvc_i),
      .redirect_br_target_i(redirect_br_target_i),
      .sfence_vaddr_i(sfence_vaddr_i),
      .sfence_asid_i(sfence_asid_i),
      .sfence_rs1_zero_i(sfence_rs1_zero_i),
      .sfence_rs2_zero_i(sfence_rs2_zero_i),
      .commit_valid_i(commit_valid_i),
      .commit_ftq_idx_i(commit_ftq_idx_i),
      .commit_last_i(commit_last_i),
      .correction(u_correction_if.ctrl),
      .redirect(u_redirect_if.ctrl),
      .ftq(u_ftq_if.ctrl),
      .train(u_train_if.ctrl),
      .ev_override_i(ev_override_i),
      .ev_ftq_full_i(ev_ftq_full_i),
      .ev_itlb_miss_i(ev_itlb_miss_i),
      .ev_icache_miss_i(ev_icache_miss_i),
      .ev_uoc_miss_i(ev_uoc_miss_i),
      .ev_uopq_full_i(ev_uopq_full_i),
      .ev_delivery_bubble_i(ev_delivery_bubble_i),
      .uop_delivered_i(uop_delivered_i),
      .event_o(event_o)
  );

endmodule
