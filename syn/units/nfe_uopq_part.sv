module nfe_uopq_part
  import nfe_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int unsigned FTQ_DEPTH = nfe_pkg::FTQ_DEPTH,
    // verilator lint_on VARHIDDEN
    parameter int unsigned DEPTH = UOPQ_DEPTH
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

    // decoder writes
    input logic dec_valid_i,
    output logic dec_ready_o,
    input logic [UOPQ_IN_W-1:0] dec_uop_v_i,
    input uop_t [UOPQ_IN_W-1:0] dec_uop_i,
    input ftq_idx_t dec_ftq_idx_i,
    input logic dec_block_end_i,

    // micro-op cache writes
    input logic uoc_valid_i,
    output logic uoc_ready_o,
    input logic [UOPQ_IN_W-1:0] uoc_uop_v_i,
    input uop_t [UOPQ_IN_W-1:0] uoc_uop_i,
    input ftq_idx_t uoc_ftq_idx_i,
    input logic uoc_block_end_i,

    output logic [DELIVER_W-1:0] uop_valid_o,
    output uop_t [DELIVER_W-1:0] uop_o,
    input logic uop_ready_i,
    output logic ev_full_o,
    output logic ev_bubble_o
);

  nfe_redirect_if u_redirect_if ();
  nfe_uop_wr_if u_dec_if ();
  nfe_uop_wr_if u_uoc_if ();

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

  // decoder writes
  assign u_dec_if.valid = dec_valid_i;
  assign dec_ready_o = u_dec_if.ready;
  assign u_dec_if.uop_v = dec_uop_v_i;
  assign u_dec_if.uop = dec_uop_i;
  assign u_dec_if.ftq_idx = dec_ftq_idx_i;
  assign u_dec_if.block_end = dec_block_end_i;

  // micro-op cache writes
  assign u_uoc_if.valid = uoc_valid_i;
  assign uoc_ready_o = u_uoc_if.ready;
  assign u_uoc_if.uop_v = uoc_uop_v_i;
  assign u_uoc_if.uop = uoc_uop_i;
  assign u_uoc_if.ftq_idx = uoc_ftq_idx_i;
  assign u_uoc_if.block_end = uoc_block_end_i;

  nfe_uopq #(
      .FTQ_DEPTH(FTQ_DEPTH),
      .DEPTH(DEPTH)
  ) u_uopq (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(u_redirect_if.unit),
      .dec(u_dec_if.uopq),
      .uoc(u_uoc_if.uopq),
      .uop_valid_o(uop_valid_o),
      .uop_o(uop_o),
      .uop_ready_i(uop_ready_i),
      .ev_full_o(ev_full_o),
      .ev_bubble_o(ev_bubble_o)
  );

endmodule
