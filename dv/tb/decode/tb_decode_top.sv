module tb_decode_top
  import nfe_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    input logic redirect_valid_i,

    input logic in_valid_i,
    output logic in_ready_o,
    input logic [DECODE_W-1:0] in_inst_v_i,
    input logic [FTQ_IDX_W-1:0] in_ftq_idx_i,
    input logic in_block_end_i,
    input logic in_tail_i,
    input logic [FTQ_IDX_W-1:0] in_tail_idx_i,
    input logic [DECODE_W-1:0][VA_W-1:0] in_pc_i,
    input logic [DECODE_W-1:0][31:0] in_bits_i,
    input logic [DECODE_W-1:0] in_rvc_i,
    input logic [DECODE_W-1:0][OFF_W-1:0] in_offset_i,
    input logic [DECODE_W-1:0] in_last_i,
    input logic [DECODE_W-1:0] in_pred_taken_i,
    input logic [DECODE_W-1:0][VA_W-1:0] in_pred_target_i,
    input logic [DECODE_W-1:0] in_fault_i,
    input logic [DECODE_W-1:0][CAUSE_W-1:0] in_cause_i,
    input logic [DECODE_W-1:0][63:0] in_tval_i,

    output logic out_valid_o,
    input logic out_ready_i,
    output logic [UOPQ_IN_W-1:0] out_uop_v_o,
    output logic [FTQ_IDX_W-1:0] out_ftq_idx_o,
    output logic out_block_end_o,
    output logic [UOPQ_IN_W-1:0][VA_W-1:0] out_pc_o,
    output logic [UOPQ_IN_W-1:0][31:0] out_instr_o,
    output logic [UOPQ_IN_W-1:0][31:0] out_einstr_o,
    output logic [UOPQ_IN_W-1:0][31:0] out_instr2_o,
    output logic [UOPQ_IN_W-1:0] out_rvc_o,
    output logic [UOPQ_IN_W-1:0] out_fused_o,
    output logic [UOPQ_IN_W-1:0][3:0] out_fu_o,
    output logic [UOPQ_IN_W-1:0][2:0] out_br_o,
    output logic [UOPQ_IN_W-1:0][4:0] out_rd_o,
    output logic [UOPQ_IN_W-1:0] out_rd_v_o,
    output logic [UOPQ_IN_W-1:0] out_rd_fp_o,
    output logic [UOPQ_IN_W-1:0][4:0] out_rs1_o,
    output logic [UOPQ_IN_W-1:0] out_rs1_v_o,
    output logic [UOPQ_IN_W-1:0] out_rs1_fp_o,
    output logic [UOPQ_IN_W-1:0][4:0] out_rs2_o,
    output logic [UOPQ_IN_W-1:0] out_rs2_v_o,
    output logic [UOPQ_IN_W-1:0] out_rs2_fp_o,
    output logic [UOPQ_IN_W-1:0][4:0] out_rs3_o,
    output logic [UOPQ_IN_W-1:0] out_rs3_v_o,
    output logic [UOPQ_IN_W-1:0][63:0] out_imm_o,
    output logic [UOPQ_IN_W-1:0][FTQ_IDX_W-1:0] out_uop_ftq_idx_o,
    output logic [UOPQ_IN_W-1:0][OFF_W-1:0] out_offset_o,
    output logic [UOPQ_IN_W-1:0] out_last_o,
    output logic [UOPQ_IN_W-1:0] out_pred_taken_o,
    output logic [UOPQ_IN_W-1:0][VA_W-1:0] out_pred_target_o,
    output logic [UOPQ_IN_W-1:0] out_fault_o,
    output logic [UOPQ_IN_W-1:0][CAUSE_W-1:0] out_cause_o,
    output logic [UOPQ_IN_W-1:0][63:0] out_tval_o
);

  nfe_redirect_if redirect_if ();
  nfe_inst_if inst_if ();
  nfe_uop_wr_if uop_if ();

  nfe_decode dut (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(redirect_if.unit),
      .inst(inst_if.decode),
      .uop(uop_if.producer)
  );

  // back-end mispredict, the only fields decode may look at
  assign redirect_if.valid = redirect_valid_i;
  assign redirect_if.cause = CAUSE_MISPREDICT;
  assign redirect_if.ftq_idx = '0;
  assign redirect_if.offset = '0;
  assign redirect_if.target = '0;
  assign redirect_if.flush_all = 1'b1;
  assign redirect_if.inclusive = 1'b1;
  assign redirect_if.kind = BR_NONE;
  assign redirect_if.taken = 1'b0;
  assign redirect_if.rvc = 1'b0;
  assign redirect_if.br_target = '0;
  assign redirect_if.sfence_vaddr = '0;
  assign redirect_if.sfence_asid = '0;
  assign redirect_if.sfence_rs1_zero = 1'b0;
  assign redirect_if.sfence_rs2_zero = 1'b0;
  assign redirect_if.halted = 1'b0;

  assign inst_if.valid = in_valid_i;
  assign in_ready_o = inst_if.ready;
  assign inst_if.inst_v = in_inst_v_i;
  assign inst_if.ftq_idx = in_ftq_idx_i;
  assign inst_if.block_end = in_block_end_i;
  assign inst_if.tail = in_tail_i;

  for (genvar slot = 0; slot < DECODE_W; slot++) begin : g_in
    assign inst_if.inst[slot].pc = in_pc_i[slot];
    assign inst_if.inst[slot].bits = in_bits_i[slot];
    assign inst_if.inst[slot].rvc = in_rvc_i[slot];
    assign inst_if.inst[slot].ftq_idx = (in_tail_i && (slot == 0)) ? in_tail_idx_i : in_ftq_idx_i;
    assign inst_if.inst[slot].offset = in_offset_i[slot];
    assign inst_if.inst[slot].last = in_last_i[slot];
    assign inst_if.inst[slot].pred_taken = in_pred_taken_i[slot];
    assign inst_if.inst[slot].pred_target = in_pred_target_i[slot];
    assign inst_if.inst[slot].fault = in_fault_i[slot];
    assign inst_if.inst[slot].cause = in_cause_i[slot];
    assign inst_if.inst[slot].tval = in_tval_i[slot];
  end

  assign out_valid_o = uop_if.valid;
  assign uop_if.ready = out_ready_i;
  assign out_uop_v_o = uop_if.uop_v;
  assign out_ftq_idx_o = uop_if.ftq_idx;
  assign out_block_end_o = uop_if.block_end;

  for (genvar slot = 0; slot < UOPQ_IN_W; slot++) begin : g_out
    assign out_pc_o[slot] = uop_if.uop[slot].pc;
    assign out_instr_o[slot] = uop_if.uop[slot].instr;
    assign out_einstr_o[slot] = uop_if.uop[slot].einstr;
    assign out_instr2_o[slot] = uop_if.uop[slot].instr2;
    assign out_rvc_o[slot] = uop_if.uop[slot].rvc;
    assign out_fused_o[slot] = uop_if.uop[slot].fused;
    assign out_fu_o[slot] = uop_if.uop[slot].fu;
    assign out_br_o[slot] = uop_if.uop[slot].br;
    assign out_rd_o[slot] = uop_if.uop[slot].rd;
    assign out_rd_v_o[slot] = uop_if.uop[slot].rd_v;
    assign out_rd_fp_o[slot] = uop_if.uop[slot].rd_fp;
    assign out_rs1_o[slot] = uop_if.uop[slot].rs1;
    assign out_rs1_v_o[slot] = uop_if.uop[slot].rs1_v;
    assign out_rs1_fp_o[slot] = uop_if.uop[slot].rs1_fp;
    assign out_rs2_o[slot] = uop_if.uop[slot].rs2;
    assign out_rs2_v_o[slot] = uop_if.uop[slot].rs2_v;
    assign out_rs2_fp_o[slot] = uop_if.uop[slot].rs2_fp;
    assign out_rs3_o[slot] = uop_if.uop[slot].rs3;
    assign out_rs3_v_o[slot] = uop_if.uop[slot].rs3_v;
    assign out_imm_o[slot] = uop_if.uop[slot].imm;
    assign out_uop_ftq_idx_o[slot] = uop_if.uop[slot].ftq_idx;
    assign out_offset_o[slot] = uop_if.uop[slot].offset;
    assign out_last_o[slot] = uop_if.uop[slot].last;
    assign out_pred_taken_o[slot] = uop_if.uop[slot].pred_taken;
    assign out_pred_target_o[slot] = uop_if.uop[slot].pred_target;
    assign out_fault_o[slot] = uop_if.uop[slot].fault;
    assign out_cause_o[slot] = uop_if.uop[slot].cause;
    assign out_tval_o[slot] = uop_if.uop[slot].tval;
  end

endmodule
