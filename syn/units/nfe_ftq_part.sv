module nfe_ftq_part
  import nfe_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int unsigned FTQ_DEPTH   = nfe_pkg::FTQ_DEPTH,
    parameter int unsigned TAGE_TABLES = nfe_pkg::TAGE_TABLES
    // verilator lint_on VARHIDDEN
) (
    input logic clk_i,
    input logic rst_i,

    // redirect
    input logic redirect_valid_i,
    input redirect_cause_e redirect_cause_i,
    input ftq_idx_t redirect_ftq_idx_i,
    input logic [OFF_W-1:0] redirect_offset_i,
    input vaddr_t redirect_target_i,
    input logic redirect_target_wide_i,
    input logic [PC_W-1:VA_W] redirect_target_high_i,
    input logic redirect_flush_all_i,
    input logic redirect_inclusive_i,
    input br_kind_e redirect_kind_i,
    input logic redirect_taken_i,
    input logic redirect_rvc_i,
    input vaddr_t redirect_br_target_i,
    input logic [PC_W-1:0] redirect_sfence_vaddr_i,
    input logic [ASID_W-1:0] redirect_sfence_asid_i,
    input logic redirect_sfence_rs1_zero_i,
    input logic redirect_sfence_rs2_zero_i,
    input logic redirect_halted_i,

    // blocks from the bpu
    input logic bpu_s0_wr_i,
    input vaddr_t bpu_s0_start_i,
    input pred_t bpu_s0_pred_i,
    input snap_t bpu_s0_snap_i,
    output ftq_idx_t bpu_s0_idx_o,
    output logic bpu_full_o,
    input logic bpu_s1_wr_i,
    input ftq_idx_t bpu_s1_idx_i,
    input pred_t bpu_s1_pred_i,
    input meta_t bpu_s1_meta_i,
    input logic bpu_s1_override_i,
    output vaddr_t bpu_repair_start_o,
    output pred_t bpu_repair_pred_o,
    output snap_t bpu_repair_snap_o,

    // fetch and prefetch
    output logic fetch_f_valid_o,
    output ftq_idx_t fetch_f_idx_o,
    output vaddr_t fetch_f_start_o,
    input logic fetch_f_take_i,
    output logic fetch_pf_valid_o,
    output ftq_idx_t fetch_pf_idx_o,
    output vaddr_t fetch_pf_start_o,
    output pred_t fetch_pf_pred_o,
    input logic fetch_pf_take_i,

    // ftq read by the i-cache
    input ftq_idx_t rd_icache_idx_i,
    output vaddr_t rd_icache_start_o,
    output pred_t rd_icache_pred_o,

    // ftq read by align
    input ftq_idx_t rd_align_idx_i,
    output vaddr_t rd_align_start_o,
    output pred_t rd_align_pred_o,

    // commit and training
    input logic [COMMIT_W-1:0] ctrl_cm_valid_i,
    input ftq_idx_t [COMMIT_W-1:0] ctrl_cm_idx_i,
    input logic [COMMIT_W-1:0] ctrl_cm_last_i,
    output logic ctrl_tr_valid_o,
    output ftq_idx_t ctrl_tr_idx_o,
    output ftq_entry_t ctrl_tr_entry_o,
    input logic ctrl_tr_take_i,
    output logic ctrl_empty_o,

    output logic ev_full_o
);

  nfe_redirect_if u_redirect_if ();
  nfe_bpu_ftq_if u_bpu_if ();
  nfe_ftq_fetch_if u_fetch_if ();
  nfe_ftq_rd_if u_rd_icache_if ();
  nfe_ftq_rd_if u_rd_align_if ();
  nfe_ftq_ctrl_if u_ctrl_if ();

  // redirect
  assign u_redirect_if.valid = redirect_valid_i;
  assign u_redirect_if.cause = redirect_cause_i;
  assign u_redirect_if.ftq_idx = redirect_ftq_idx_i;
  assign u_redirect_if.offset = redirect_offset_i;
  assign u_redirect_if.target = redirect_target_i;
  assign u_redirect_if.target_wide = redirect_target_wide_i;
  assign u_redirect_if.target_high = redirect_target_high_i;
  assign u_redirect_if.flush_all = redirect_flush_all_i;
  assign u_redirect_if.inclusive = redirect_inclusive_i;
  assign u_redirect_if.kind = redirect_kind_i;
  assign u_redirect_if.taken = redirect_taken_i;
  assign u_redirect_if.rvc = redirect_rvc_i;
  assign u_redirect_if.br_target = redirect_br_target_i;
  assign u_redirect_if.sfence_vaddr = redirect_sfence_vaddr_i;
  assign u_redirect_if.sfence_asid = redirect_sfence_asid_i;
  assign u_redirect_if.sfence_rs1_zero = redirect_sfence_rs1_zero_i;
  assign u_redirect_if.sfence_rs2_zero = redirect_sfence_rs2_zero_i;
  assign u_redirect_if.halted = redirect_halted_i;

  // blocks from the bpu
  assign u_bpu_if.s0_wr = bpu_s0_wr_i;
  assign u_bpu_if.s0_start = bpu_s0_start_i;
  assign u_bpu_if.s0_pred = bpu_s0_pred_i;
  assign u_bpu_if.s0_snap = bpu_s0_snap_i;
  assign bpu_s0_idx_o = u_bpu_if.s0_idx;
  assign bpu_full_o = u_bpu_if.full;
  assign u_bpu_if.s1_wr = bpu_s1_wr_i;
  assign u_bpu_if.s1_idx = bpu_s1_idx_i;
  assign u_bpu_if.s1_pred = bpu_s1_pred_i;
  assign u_bpu_if.s1_meta = bpu_s1_meta_i;
  assign u_bpu_if.s1_override = bpu_s1_override_i;
  assign bpu_repair_start_o = u_bpu_if.repair_start;
  assign bpu_repair_pred_o = u_bpu_if.repair_pred;
  assign bpu_repair_snap_o = u_bpu_if.repair_snap;

  // fetch and prefetch
  assign fetch_f_valid_o = u_fetch_if.f_valid;
  assign fetch_f_idx_o = u_fetch_if.f_idx;
  assign fetch_f_start_o = u_fetch_if.f_start;
  assign u_fetch_if.f_take = fetch_f_take_i;
  assign fetch_pf_valid_o = u_fetch_if.pf_valid;
  assign fetch_pf_idx_o = u_fetch_if.pf_idx;
  assign fetch_pf_start_o = u_fetch_if.pf_start;
  assign fetch_pf_pred_o = u_fetch_if.pf_pred;
  assign u_fetch_if.pf_take = fetch_pf_take_i;

  // ftq read by the i-cache
  assign u_rd_icache_if.idx = rd_icache_idx_i;
  assign rd_icache_start_o = u_rd_icache_if.start;
  assign rd_icache_pred_o = u_rd_icache_if.pred;

  // ftq read by align
  assign u_rd_align_if.idx = rd_align_idx_i;
  assign rd_align_start_o = u_rd_align_if.start;
  assign rd_align_pred_o = u_rd_align_if.pred;

  // commit and training
  assign u_ctrl_if.cm_valid = ctrl_cm_valid_i;
  assign u_ctrl_if.cm_idx = ctrl_cm_idx_i;
  assign u_ctrl_if.cm_last = ctrl_cm_last_i;
  assign ctrl_tr_valid_o = u_ctrl_if.tr_valid;
  assign ctrl_tr_idx_o = u_ctrl_if.tr_idx;
  assign ctrl_tr_entry_o = u_ctrl_if.tr_entry;
  assign u_ctrl_if.tr_take = ctrl_tr_take_i;
  assign ctrl_empty_o = u_ctrl_if.empty;

  nfe_ftq #(
      .FTQ_DEPTH  (FTQ_DEPTH),
      .TAGE_TABLES(TAGE_TABLES)
  ) u_ftq (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(u_redirect_if.unit),
      .bpu(u_bpu_if.ftq),
      .fetch(u_fetch_if.ftq),
      .rd_icache(u_rd_icache_if.ftq),
      .rd_align(u_rd_align_if.ftq),
      .ctrl(u_ctrl_if.ftq),
      .ev_full_o(ev_full_o)
  );

endmodule
