module nfe_align_part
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

    // fetch block
    input logic blk_valid_i,
    output logic blk_ready_o,
    input ftq_idx_t blk_ftq_idx_i,
    input vaddr_t blk_start_i,
    input logic [BLOCK_BITS-1:0] blk_data_i,
    input logic blk_fault_i,
    input logic [CAUSE_W-1:0] blk_cause_i,
    input logic [OFF_W-1:0] blk_fault_off_i,
    input logic [PC_W-1:0] blk_fault_tval_i,
    input logic [1:0][IC_SET_W-1:0] blk_line_set_i,
    input logic [1:0][IC_WAY_W-1:0] blk_line_way_i,
    input logic blk_next_valid_i,
    input logic [15:0] blk_next_parcel_i,

    // micro-op cache lookup
    input logic lookup_read_i,
    input vaddr_t lookup_read_start_i,
    input logic lookup_valid_i,
    input ftq_idx_t lookup_ftq_idx_i,
    input vaddr_t lookup_start_i,
    input pred_t lookup_pred_i,
    input logic lookup_fault_i,
    input logic lookup_translated_i,
    input logic [ASID_W-1:0] lookup_asid_i,
    input logic [1:0] lookup_level_i,
    input logic lookup_global_page_i,
    input logic lookup_line_cross_i,
    input logic [1:0][IC_SET_W-1:0] lookup_line_set_i,
    input logic [1:0][IC_WAY_W-1:0] lookup_line_way_i,

    // ftq read
    output ftq_idx_t ftq_rd_idx_o,
    input vaddr_t ftq_rd_start_i,
    input pred_t ftq_rd_pred_i,

    // micro-op cache decisions
    input logic uoc_dec_valid_i,
    input ftq_idx_t uoc_dec_ftq_idx_i,
    input logic uoc_dec_hit_i,
    input logic uoc_dec_skip_i,
    output logic uoc_dec_pop_o,
    output logic uoc_dec_fix_o,
    output logic uoc_str_valid_o,
    output ftq_idx_t uoc_str_ftq_idx_o,
    output logic uoc_str_straddle_o,

    // instruction groups
    output logic inst_valid_o,
    input logic inst_ready_i,
    output logic [DECODE_W-1:0] inst_inst_v_o,
    output inst_t [DECODE_W-1:0] inst_inst_o,
    output ftq_idx_t inst_ftq_idx_o,
    output logic inst_block_end_o,
    output logic inst_tail_o,

    // predecode correction
    output logic correction_valid_o,
    output ftq_idx_t correction_ftq_idx_o,
    output logic [OFF_W-1:0] correction_offset_o,
    output vaddr_t correction_target_o,
    output br_kind_e correction_kind_o,
    output logic correction_taken_o,
    output logic correction_rvc_o,
    output vaddr_t correction_br_target_o
);

  nfe_redirect_if u_redirect_if ();
  nfe_fetch_block_if u_blk_if ();
  nfe_uoc_lookup_if u_lookup_if ();
  nfe_ftq_rd_if u_ftq_rd_if ();
  nfe_uoc_align_if u_uoc_if ();
  nfe_inst_if u_inst_if ();
  nfe_correction_if u_correction_if ();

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

  // fetch block
  assign u_blk_if.valid = blk_valid_i;
  assign blk_ready_o = u_blk_if.ready;
  assign u_blk_if.ftq_idx = blk_ftq_idx_i;
  assign u_blk_if.start = blk_start_i;
  assign u_blk_if.data = blk_data_i;
  assign u_blk_if.fault = blk_fault_i;
  assign u_blk_if.cause = blk_cause_i;
  assign u_blk_if.fault_off = blk_fault_off_i;
  assign u_blk_if.fault_tval = blk_fault_tval_i;
  assign u_blk_if.line_set = blk_line_set_i;
  assign u_blk_if.line_way = blk_line_way_i;
  assign u_blk_if.next_valid = blk_next_valid_i;
  assign u_blk_if.next_parcel = blk_next_parcel_i;

  // micro-op cache lookup
  assign u_lookup_if.read = lookup_read_i;
  assign u_lookup_if.read_start = lookup_read_start_i;
  assign u_lookup_if.valid = lookup_valid_i;
  assign u_lookup_if.ftq_idx = lookup_ftq_idx_i;
  assign u_lookup_if.start = lookup_start_i;
  assign u_lookup_if.pred = lookup_pred_i;
  assign u_lookup_if.fault = lookup_fault_i;
  assign u_lookup_if.translated = lookup_translated_i;
  assign u_lookup_if.asid = lookup_asid_i;
  assign u_lookup_if.level = lookup_level_i;
  assign u_lookup_if.global_page = lookup_global_page_i;
  assign u_lookup_if.line_cross = lookup_line_cross_i;
  assign u_lookup_if.line_set = lookup_line_set_i;
  assign u_lookup_if.line_way = lookup_line_way_i;

  // ftq read
  assign ftq_rd_idx_o = u_ftq_rd_if.idx;
  assign u_ftq_rd_if.start = ftq_rd_start_i;
  assign u_ftq_rd_if.pred = ftq_rd_pred_i;

  // micro-op cache decisions
  assign u_uoc_if.dec_valid = uoc_dec_valid_i;
  assign u_uoc_if.dec_ftq_idx = uoc_dec_ftq_idx_i;
  assign u_uoc_if.dec_hit = uoc_dec_hit_i;
  assign u_uoc_if.dec_skip = uoc_dec_skip_i;
  assign uoc_dec_pop_o = u_uoc_if.dec_pop;
  assign uoc_dec_fix_o = u_uoc_if.dec_fix;
  assign uoc_str_valid_o = u_uoc_if.str_valid;
  assign uoc_str_ftq_idx_o = u_uoc_if.str_ftq_idx;
  assign uoc_str_straddle_o = u_uoc_if.str_straddle;

  // instruction groups
  assign inst_valid_o = u_inst_if.valid;
  assign u_inst_if.ready = inst_ready_i;
  assign inst_inst_v_o = u_inst_if.inst_v;
  assign inst_inst_o = u_inst_if.inst;
  assign inst_ftq_idx_o = u_inst_if.ftq_idx;
  assign inst_block_end_o = u_inst_if.block_end;
  assign inst_tail_o = u_inst_if.tail;

  // predecode correction
  assign correction_valid_o = u_correction_if.valid;
  assign correction_ftq_idx_o = u_correction_if.ftq_idx;
  assign correction_offset_o = u_correction_if.offset;
  assign correction_target_o = u_correction_if.target;
  assign correction_kind_o = u_correction_if.kind;
  assign correction_taken_o = u_correction_if.taken;
  assign correction_rvc_o = u_correction_if.rvc;
  assign correction_br_target_o = u_correction_if.br_target;

  nfe_align u_align (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(u_redirect_if.unit),
      .blk(u_blk_if.align),
      .lookup(u_lookup_if.uoc),
      .ftq_rd(u_ftq_rd_if.reader),
      .uoc(u_uoc_if.align),
      .inst(u_inst_if.align),
      .correction(u_correction_if.align)
  );

endmodule
