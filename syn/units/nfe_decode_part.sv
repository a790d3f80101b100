module nfe_decode_part
  import nfe_pkg::*;
(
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

    // instruction groups
    input logic inst_valid_i,
    output logic inst_ready_o,
    input logic [DECODE_W-1:0] inst_inst_v_i,
    input inst_t [DECODE_W-1:0] inst_inst_i,
    input ftq_idx_t inst_ftq_idx_i,
    input logic inst_block_end_i,
    input logic inst_tail_i,

    // micro-op writes
    output logic uop_valid_o,
    input logic uop_ready_i,
    output logic [UOPQ_IN_W-1:0] uop_uop_v_o,
    output uop_t [UOPQ_IN_W-1:0] uop_uop_o,
    output ftq_idx_t uop_ftq_idx_o,
    output logic uop_block_end_o
);

  nfe_redirect_if u_redirect_if ();
  nfe_inst_if u_inst_if ();
  nfe_uop_wr_if u_uop_if ();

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

  // instruction groups
  assign u_inst_if.valid = inst_valid_i;
  assign inst_ready_o = u_inst_if.ready;
  assign u_inst_if.inst_v = inst_inst_v_i;
  assign u_inst_if.inst = inst_inst_i;
  assign u_inst_if.ftq_idx = inst_ftq_idx_i;
  assign u_inst_if.block_end = inst_block_end_i;
  assign u_inst_if.tail = inst_tail_i;

  // micro-op writes
  assign uop_valid_o = u_uop_if.valid;
  assign u_uop_if.ready = uop_ready_i;
  assign uop_uop_v_o = u_uop_if.uop_v;
  assign uop_uop_o = u_uop_if.uop;
  assign uop_ftq_idx_o = u_uop_if.ftq_idx;
  assign uop_block_end_o = u_uop_if.block_end;

  nfe_decode u_decode (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(u_redirect_if.unit),
      .inst(u_inst_if.decode),
      .uop(u_uop_if.producer)
  );

endmodule
