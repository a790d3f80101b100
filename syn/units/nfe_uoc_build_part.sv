module nfe_uoc_build_part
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

    // decoder writes seen by the build
    input logic build_valid_i,
    input logic build_ready_i,
    input logic [UOPQ_IN_W-1:0] build_uop_v_i,
    input uop_t [UOPQ_IN_W-1:0] build_uop_i,
    input ftq_idx_t build_ftq_idx_i,
    input logic build_block_end_i,

    // decoded blocks in fetch order
    input logic brec_push_i,
    input uoc_brec_t brec_i,

    // tags of the set being written
    output logic [SET_W-1:0] bc_set_o,
    input logic [WAYS-1:0] bc_valid_i,
    input logic [WAYS-1:0] bc_used_i,
    input uoc_tag_t [WAYS-1:0] bc_tag_i,
    input logic [WAYS-1:0] lock_ways_i,
    input logic [1:0][WAYS-1:0] data_busy_i,

    // line write and the chain it replaces
    output logic wr_valid_o,
    output logic [SET_W-1:0] wr_set_o,
    output logic [SLOT_W-1:0] wr_way_o,
    output uoc_tag_t wr_tag_o,
    output uoc_meta_t wr_meta_o,
    output uoc_line_t wr_data_o,
    output logic clr_valid_o,
    output logic [SET_W-1:0] clr_set_o,
    output logic [WAYS-1:0] clr_ways_o,

    // line aged by a declined write
    output logic age_o,
    output logic [SET_W-1:0] age_set_o,
    output logic [SLOT_W-1:0] age_way_o,

    // read of the chain's last line for an append that fills it, and the macro outputs
    output logic fill_rd_o,
    output logic [SET_W-1:0] fill_rd_set_o,
    output logic [SLOT_W-1:0] fill_rd_way_o,
    input uoc_line_t [1:0][WAYS-1:0] rdata_i
);

  nfe_redirect_if u_redirect_if ();
  nfe_inval_if u_inval_if ();
  nfe_uop_wr_if u_build_if ();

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

  // decoder writes seen by the build
  assign u_build_if.valid = build_valid_i;
  assign u_build_if.ready = build_ready_i;
  assign u_build_if.uop_v = build_uop_v_i;
  assign u_build_if.uop = build_uop_i;
  assign u_build_if.ftq_idx = build_ftq_idx_i;
  assign u_build_if.block_end = build_block_end_i;

  nfe_uoc_build #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_build (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(u_redirect_if.unit),
      .inval(u_inval_if.uoc),
      .build(u_build_if.monitor),
      .brec_push_i(brec_push_i),
      .brec_i(brec_i),
      .bc_set_o(bc_set_o),
      .bc_valid_i(bc_valid_i),
      .bc_used_i(bc_used_i),
      .bc_tag_i(bc_tag_i),
      .lock_ways_i(lock_ways_i),
      .data_busy_i(data_busy_i),
      .wr_valid_o(wr_valid_o),
      .wr_set_o(wr_set_o),
      .wr_way_o(wr_way_o),
      .wr_tag_o(wr_tag_o),
      .wr_meta_o(wr_meta_o),
      .wr_data_o(wr_data_o),
      .clr_valid_o(clr_valid_o),
      .clr_set_o(clr_set_o),
      .clr_ways_o(clr_ways_o),
      .age_o(age_o),
      .age_set_o(age_set_o),
      .age_way_o(age_way_o),
      .fill_rd_o(fill_rd_o),
      .fill_rd_set_o(fill_rd_set_o),
      .fill_rd_way_o(fill_rd_way_o),
      .rdata_i(rdata_i)
  );

endmodule
