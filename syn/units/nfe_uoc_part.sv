module nfe_uoc_part
  import nfe_pkg::*;
  import nfe_uoc_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int unsigned UOC_SETS = nfe_pkg::UOC_SETS,
    // verilator lint_on VARHIDDEN
    parameter int unsigned WAYS = UOC_WAYS
) (
    input logic clk_i,
    input logic rst_i,

    // csr file
    input logic csr_enable_i,
    input logic [PC_W-1:0] csr_boot_addr_i,
    input logic [63:0] csr_satp_i,
    input logic [1:0] csr_priv_i,
    input logic [PMP_ENTRIES-1:0][7:0] csr_pmpcfg_i,
    input logic [PMP_ENTRIES-1:0][PMP_ADDR_W-1:0] csr_pmpaddr_i,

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

    // micro-op cache lookup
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
    input logic align_str_valid_i,
    input ftq_idx_t align_str_ftq_idx_i,
    input logic align_str_straddle_i,

    // decoder writes seen by the build
    input logic build_valid_i,
    input logic build_ready_i,
    input logic [UOPQ_IN_W-1:0] build_uop_v_i,
    input uop_t [UOPQ_IN_W-1:0] build_uop_i,
    input ftq_idx_t build_ftq_idx_i,
    input logic build_block_end_i,

    // streamed writes
    output logic stream_valid_o,
    input logic stream_ready_i,
    output logic [UOPQ_IN_W-1:0] stream_uop_v_o,
    output uop_t [UOPQ_IN_W-1:0] stream_uop_o,
    output ftq_idx_t stream_ftq_idx_o,
    output logic stream_block_end_o,

    output logic ev_miss_o
);

  nfe_csr_if u_csr_if ();
  nfe_redirect_if u_redirect_if ();
  nfe_inval_if u_inval_if ();
  nfe_uoc_lookup_if u_lookup_if ();
  nfe_uoc_align_if u_align_if ();
  nfe_uop_wr_if u_build_if ();
  nfe_uop_wr_if u_stream_if ();

  // csr file
  assign u_csr_if.enable = csr_enable_i;
  assign u_csr_if.boot_addr = csr_boot_addr_i;
  assign u_csr_if.satp = csr_satp_i;
  assign u_csr_if.priv = csr_priv_i;
  assign u_csr_if.pmpcfg = csr_pmpcfg_i;
  assign u_csr_if.pmpaddr = csr_pmpaddr_i;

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
  assign u_align_if.str_valid = align_str_valid_i;
  assign u_align_if.str_ftq_idx = align_str_ftq_idx_i;
  assign u_align_if.str_straddle = align_str_straddle_i;

  // decoder writes seen by the build
  assign u_build_if.valid = build_valid_i;
  assign u_build_if.ready = build_ready_i;
  assign u_build_if.uop_v = build_uop_v_i;
  assign u_build_if.uop = build_uop_i;
  assign u_build_if.ftq_idx = build_ftq_idx_i;
  assign u_build_if.block_end = build_block_end_i;

  // streamed writes
  assign stream_valid_o = u_stream_if.valid;
  assign u_stream_if.ready = stream_ready_i;
  assign stream_uop_v_o = u_stream_if.uop_v;
  assign stream_uop_o = u_stream_if.uop;
  assign stream_ftq_idx_o = u_stream_if.ftq_idx;
  assign stream_block_end_o = u_stream_if.block_end;

  nfe_uoc #(
      .UOC_SETS(UOC_SETS),
      .WAYS(WAYS)
  ) u_uoc (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .csr(u_csr_if.unit),
      .redirect(u_redirect_if.unit),
      .inval(u_inval_if.uoc),
      .lookup(u_lookup_if.uoc),
      .align(u_align_if.uoc),
      .build(u_build_if.monitor),
      .stream(u_stream_if.producer),
      .ev_miss_o(ev_miss_o)
  );

endmodule
