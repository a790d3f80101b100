module nfe_uoc_decide_part
  import nfe_pkg::*;
  import nfe_uoc_pkg::*;
#(
    parameter  int unsigned SETS  = nfe_pkg::UOC_SETS,
    parameter  int unsigned WAYS  = UOC_WAYS,
    localparam int unsigned SET_W = $clog2(SETS)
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

    // line invalidations
    input logic inval_valid_i,
    input logic [IC_SET_W-1:0] inval_set_i,
    input logic [IC_WAY_W-1:0] inval_way_i,
    input logic inval_all_i,

    // micro-op cache lookup, launch and tag stage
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

    // decisions to align
    output logic align_dec_valid_o,
    output ftq_idx_t align_dec_ftq_idx_o,
    output logic align_dec_hit_o,
    output logic align_dec_skip_o,
    input logic align_dec_pop_i,
    input logic align_dec_fix_i,
    input logic align_str_valid_i,
    input ftq_idx_t align_str_ftq_idx_i,
    input logic align_str_straddle_i,

    // tags of both windows of the launched block, and the metadata rows by bank one cycle later
    input logic [1:0][WAYS-1:0] lk_valid_i,
    input logic [1:0][WAYS-1:0] lk_kill_i,
    input uoc_tag_t [1:0][WAYS-1:0] lk_tag_i,
    input uoc_meta_t [1:0][WAYS-1:0] lk_meta_i,

    // line write of this cycle, which no compare may hit
    input logic wr_valid_i,
    input logic [SET_W-1:0] wr_set_i,
    input logic [SLOT_W-1:0] wr_way_i,

    // parity clears: tag errors of both windows, then data errors of both windows
    output logic [3:0] clr_valid_o,
    output logic [3:0][SET_W-1:0] clr_set_o,
    output logic [3:0][WAYS-1:0] clr_ways_o,

    // data macro reads
    output logic [1:0][WAYS-1:0] rd_en_o,
    output logic [1:0][DATA_ROW_W-1:0] rd_row_o,
    input uoc_line_t [1:0][WAYS-1:0] rdata_i,
    output logic [1:0][WAYS-1:0] capture_o,

    // registered hit decision for the stream stage
    output logic load_o,
    output ftq_idx_t load_idx_o,
    output vaddr_t load_start_o,
    output logic load_taken_o,
    output vaddr_t load_target_o,
    output logic [BLOCK_UOP_W-1:0] load_count_o,
    output uoc_pick_t [BLOCK_UOPS-1:0] load_pick_o,
    output logic [1:0][SET_W-1:0] load_set_o,
    output logic [1:0][WAYS-1:0] load_ways_o,
    output logic [HIT_SEQ_W-1:0] load_seq_o,
    output logic [STREAM_W-1:0][1:0][WAYS-1:0][LINE_UOPS-1:0] load_take_o,
    output logic [STREAM_W-1:0][PAGE_OFF_W-1:0] load_page_off_o,
    output logic [STREAM_W-1:0][OFF_W-1:0] load_offset_o,
    output logic [HIT_SEQ_W-1:0] align_seq_o,

    // state of the stream stage, from its registers
    input logic [STREAM_DEPTH_W:0] out_count_i,
    input logic out_write_i,
    input logic [1:0][WAYS-1:0] out_held_i,
    input logic [1:0][WAYS-1:0] out_last_i,

    // decoded block handed to the build buffer
    output logic brec_push_o,
    output uoc_brec_t brec_o,

    // lines that blocks in flight will read, and macros that a build must not write
    output logic [5:0] lock_valid_o,
    output logic [5:0][1:0][SET_W-1:0] lock_set_o,
    output logic [5:0][1:0][WAYS-1:0] lock_ways_o,
    output logic [1:0][WAYS-1:0] data_busy_o
);

  nfe_redirect_if u_redirect_if ();
  nfe_inval_if u_inval_if ();
  nfe_uoc_lookup_if u_lookup_if ();
  nfe_uoc_align_if u_align_if ();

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

  // line invalidations
  assign u_inval_if.valid = inval_valid_i;
  assign u_inval_if.set = inval_set_i;
  assign u_inval_if.way = inval_way_i;
  assign u_inval_if.all = inval_all_i;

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

  // decisions to align
  assign align_dec_valid_o = u_align_if.dec_valid;
  assign align_dec_ftq_idx_o = u_align_if.dec_ftq_idx;
  assign align_dec_hit_o = u_align_if.dec_hit;
  assign align_dec_skip_o = u_align_if.dec_skip;
  assign u_align_if.dec_pop = align_dec_pop_i;
  assign u_align_if.dec_fix = align_dec_fix_i;
  assign u_align_if.str_valid = align_str_valid_i;
  assign u_align_if.str_ftq_idx = align_str_ftq_idx_i;
  assign u_align_if.str_straddle = align_str_straddle_i;

  nfe_uoc_decide #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_decide (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(u_redirect_if.unit),
      .inval(u_inval_if.uoc),
      .lookup(u_lookup_if.uoc),
      .align(u_align_if.uoc),
      .lk_valid_i(lk_valid_i),
      .lk_kill_i(lk_kill_i),
      .lk_tag_i(lk_tag_i),
      .lk_meta_i(lk_meta_i),
      .wr_valid_i(wr_valid_i),
      .wr_set_i(wr_set_i),
      .wr_way_i(wr_way_i),
      .clr_valid_o(clr_valid_o),
      .clr_set_o(clr_set_o),
      .clr_ways_o(clr_ways_o),
      .rd_en_o(rd_en_o),
      .rd_row_o(rd_row_o),
      .rdata_i(rdata_i),
      .capture_o(capture_o),
      .load_o(load_o),
      .load_idx_o(load_idx_o),
      .load_start_o(load_start_o),
      .load_taken_o(load_taken_o),
      .load_target_o(load_target_o),
      .load_count_o(load_count_o),
      .load_pick_o(load_pick_o),
      .load_set_o(load_set_o),
      .load_ways_o(load_ways_o),
      .load_seq_o(load_seq_o),
      .load_take_o(load_take_o),
      .load_page_off_o(load_page_off_o),
      .load_offset_o(load_offset_o),
      .align_seq_o(align_seq_o),
      .out_count_i(out_count_i),
      .out_write_i(out_write_i),
      .out_held_i(out_held_i),
      .out_last_i(out_last_i),
      .brec_push_o(brec_push_o),
      .brec_o(brec_o),
      .lock_valid_o(lock_valid_o),
      .lock_set_o(lock_set_o),
      .lock_ways_o(lock_ways_o),
      .data_busy_o(data_busy_o)
  );

endmodule
