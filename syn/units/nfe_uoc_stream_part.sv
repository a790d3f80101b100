module nfe_uoc_stream_part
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

    // hit decided in the cycle before
    input logic load_i,
    input ftq_idx_t load_idx_i,
    input vaddr_t load_start_i,
    input logic load_taken_i,
    input vaddr_t load_target_i,
    input logic [BLOCK_UOP_W-1:0] load_count_i,
    input uoc_pick_t [BLOCK_UOPS-1:0] load_pick_i,
    input logic [1:0][SET_W-1:0] load_set_i,
    input logic [1:0][WAYS-1:0] load_ways_i,
    input logic [HIT_SEQ_W-1:0] load_seq_i,
    input logic [STREAM_W-1:0][1:0][WAYS-1:0][LINE_UOPS-1:0] load_take_i,
    input logic [STREAM_W-1:0][PAGE_OFF_W-1:0] load_page_off_i,
    input logic [STREAM_W-1:0][OFF_W-1:0] load_offset_i,

    // number of the next hit that align takes
    input logic [HIT_SEQ_W-1:0] align_seq_i,

    // macro outputs, loaded into the capture registers in the cycle after their read
    input uoc_line_t [1:0][WAYS-1:0] rdata_i,
    input logic [1:0][WAYS-1:0] capture_i,

    // streamed writes
    input ftq_idx_t stream_expect_idx_i,
    input logic [$clog2(UOPQ_IN_W+1)-1:0] stream_free_i,
    input logic stream_open_i,
    output logic stream_held_o,
    output logic stream_valid_o,
    output logic [UOPQ_IN_W-1:0] stream_uop_v_o,
    output uop_t [UOPQ_IN_W-1:0] stream_uop_o,
    output ftq_idx_t stream_ftq_idx_o,
    output logic stream_block_end_o,

    // waiting hits and the macros they hold
    output logic [STREAM_DEPTH_W:0] count_o,
    output logic [1:0][WAYS-1:0] held_o,
    output logic [1:0][WAYS-1:0] last_o,
    output logic [STREAM_DEPTH-1:0] valid_o,
    output ftq_idx_t [STREAM_DEPTH-1:0] idx_o,
    output logic [STREAM_DEPTH-1:0][1:0][SET_W-1:0] set_o,
    output logic [STREAM_DEPTH-1:0][1:0][WAYS-1:0] ways_o
);

  nfe_redirect_if u_redirect_if ();
  nfe_uopq_wr_if u_stream_if ();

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

  // streamed writes
  assign u_stream_if.expect_idx = stream_expect_idx_i;
  assign u_stream_if.free = stream_free_i;
  assign u_stream_if.open = stream_open_i;
  assign stream_held_o = u_stream_if.held;
  assign stream_valid_o = u_stream_if.valid;
  assign stream_uop_v_o = u_stream_if.uop_v;
  assign stream_uop_o = u_stream_if.uop;
  assign stream_ftq_idx_o = u_stream_if.ftq_idx;
  assign stream_block_end_o = u_stream_if.block_end;

  nfe_uoc_stream #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_stream (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(u_redirect_if.unit),
      .load_i(load_i),
      .load_idx_i(load_idx_i),
      .load_start_i(load_start_i),
      .load_taken_i(load_taken_i),
      .load_target_i(load_target_i),
      .load_count_i(load_count_i),
      .load_pick_i(load_pick_i),
      .load_set_i(load_set_i),
      .load_ways_i(load_ways_i),
      .load_seq_i(load_seq_i),
      .load_take_i(load_take_i),
      .load_page_off_i(load_page_off_i),
      .load_offset_i(load_offset_i),
      .align_seq_i(align_seq_i),
      .rdata_i(rdata_i),
      .capture_i(capture_i),
      .stream(u_stream_if.producer),
      .count_o(count_o),
      .held_o(held_o),
      .last_o(last_o),
      .valid_o(valid_o),
      .idx_o(idx_o),
      .set_o(set_o),
      .ways_o(ways_o)
  );

endmodule
