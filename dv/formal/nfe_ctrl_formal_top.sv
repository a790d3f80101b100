module nfe_ctrl_formal_top
  import nfe_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    input logic redirect_valid_i,
    input logic [2:0] redirect_cause_i,
    input logic [FTQ_IDX_W-1:0] redirect_ftq_idx_i,
    input logic [OFF_W-1:0] redirect_offset_i,
    input logic [PC_W-1:0] redirect_target_i,
    input logic [2:0] redirect_kind_i,
    input logic redirect_taken_i,
    input logic redirect_rvc_i,
    input logic [PC_W-1:0] redirect_br_target_i,
    input logic [COMMIT_W-1:0] commit_valid_i,
    input logic [COMMIT_W-1:0][FTQ_IDX_W-1:0] commit_ftq_idx_i,
    input logic [COMMIT_W-1:0] commit_last_i,
    input logic corr_valid,
    input ftq_idx_t corr_idx,
    input logic [OFF_W-1:0] corr_offset,
    input br_kind_e corr_kind,
    input logic corr_taken,
    input logic tr_valid,
    input ftq_idx_t tr_idx,
    input ftq_entry_t tr_entry,
    input logic uop_delivered_i,
    output logic [NUM_EVENTS-1:0] event_o,
    output logic btb_we_o,
    output logic [BTB_SLOTS-1:0] bim_we_o,
    output logic redirect_valid_o
);
  nfe_correction_if u_correction_if ();
  nfe_redirect_if u_redirect_if ();
  nfe_ftq_ctrl_if u_ftq_ctrl_if ();
  nfe_train_if u_train_if ();

  assign u_correction_if.valid = corr_valid;
  assign u_correction_if.ftq_idx = corr_idx;
  assign u_correction_if.offset = corr_offset;
  assign u_correction_if.target = '0;
  assign u_correction_if.kind = corr_kind;
  assign u_correction_if.taken = corr_taken;
  assign u_correction_if.rvc = 1'b0;
  assign u_correction_if.br_target = '0;
  assign u_ftq_ctrl_if.tr_valid = tr_valid;
  assign u_ftq_ctrl_if.tr_idx = tr_idx;
  assign u_ftq_ctrl_if.tr_entry = tr_entry;
  assign u_ftq_ctrl_if.empty = 1'b0;
  assign btb_we_o = u_train_if.btb_we;
  assign bim_we_o = u_train_if.bim_we;
  assign redirect_valid_o = u_redirect_if.valid;

  nfe_ctrl u_ctrl (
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
      .sfence_vaddr_i('0),
      .sfence_asid_i('0),
      .sfence_rs1_zero_i(1'b0),
      .sfence_rs2_zero_i(1'b0),
      .commit_valid_i(commit_valid_i),
      .commit_ftq_idx_i(commit_ftq_idx_i),
      .commit_last_i(commit_last_i),
      .correction(u_correction_if.ctrl),
      .redirect(u_redirect_if.ctrl),
      .ftq(u_ftq_ctrl_if.ctrl),
      .train(u_train_if.ctrl),
      .ev_override_i(1'b0),
      .ev_ftq_full_i(1'b0),
      .ev_itlb_miss_i(1'b0),
      .ev_icache_miss_i(1'b0),
      .ev_uoc_miss_i(1'b0),
      .ev_uopq_full_i(1'b0),
      .ev_delivery_bubble_i(1'b0),
      .uop_delivered_i(uop_delivered_i),
      .event_o(event_o)
  );
endmodule
