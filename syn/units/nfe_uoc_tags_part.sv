module nfe_uoc_tags_part
  import nfe_pkg::*;
  import nfe_uoc_pkg::*;
#(
    parameter  int unsigned SETS   = nfe_pkg::UOC_SETS,
    parameter  int unsigned CLEARS = 5,
    parameter  int unsigned WAYS   = UOC_WAYS,
    localparam int unsigned SET_W  = $clog2(SETS)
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

    // lookup read of the two windows of a block
    input logic lk_read_i,
    input logic [1:0][SET_W-1:0] lk_set_i,
    output logic [1:0][WAYS-1:0] lk_valid_o,
    output logic [1:0][WAYS-1:0] lk_kill_o,
    output uoc_tag_t [1:0][WAYS-1:0] lk_tag_o,

    // metadata rows of the last lookup read, by bank
    output uoc_meta_t [1:0][WAYS-1:0] lk_meta_o,

    // build read of one set
    input logic [SET_W-1:0] bc_set_i,
    output logic [WAYS-1:0] bc_valid_o,
    output logic [WAYS-1:0] bc_used_o,
    output uoc_tag_t [WAYS-1:0] bc_tag_o,

    // lines that a hit streams, and a line that a declined build ages
    input logic use_i,
    input logic [1:0][SET_W-1:0] use_set_i,
    input logic [1:0][WAYS-1:0] use_ways_i,
    input logic age_i,
    input logic [SET_W-1:0] age_set_i,
    input logic [SLOT_W-1:0] age_way_i,

    // valid clears for parity errors and replaced chains
    input logic [CLEARS-1:0] clr_valid_i,
    input logic [CLEARS-1:0][SET_W-1:0] clr_set_i,
    input logic [CLEARS-1:0][WAYS-1:0] clr_ways_i,

    // line write
    input logic wr_valid_i,
    input logic [SET_W-1:0] wr_set_i,
    input logic [SLOT_W-1:0] wr_way_i,
    input uoc_tag_t wr_tag_i,
    input uoc_meta_t wr_meta_i
);

  nfe_redirect_if u_redirect_if ();
  nfe_inval_if u_inval_if ();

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

  nfe_uoc_tags #(
      .SETS  (SETS),
      .CLEARS(CLEARS),
      .WAYS  (WAYS)
  ) u_tags (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(u_redirect_if.unit),
      .inval(u_inval_if.uoc),
      .lk_read_i(lk_read_i),
      .lk_set_i(lk_set_i),
      .lk_valid_o(lk_valid_o),
      .lk_kill_o(lk_kill_o),
      .lk_tag_o(lk_tag_o),
      .lk_meta_o(lk_meta_o),
      .bc_set_i(bc_set_i),
      .bc_valid_o(bc_valid_o),
      .bc_used_o(bc_used_o),
      .bc_tag_o(bc_tag_o),
      .use_i(use_i),
      .use_set_i(use_set_i),
      .use_ways_i(use_ways_i),
      .age_i(age_i),
      .age_set_i(age_set_i),
      .age_way_i(age_way_i),
      .clr_valid_i(clr_valid_i),
      .clr_set_i(clr_set_i),
      .clr_ways_i(clr_ways_i),
      .wr_valid_i(wr_valid_i),
      .wr_set_i(wr_set_i),
      .wr_way_i(wr_way_i),
      .wr_tag_i(wr_tag_i),
      .wr_meta_i(wr_meta_i),
      // the whole tag state is read only by the bound checker, and nfe_uoc drops it as well
      // verilator lint_off PINCONNECTEMPTY
      .valid_o(),
      .tag_o()
      // verilator lint_on PINCONNECTEMPTY
  );

endmodule
