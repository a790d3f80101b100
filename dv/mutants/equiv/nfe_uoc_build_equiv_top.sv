module nfe_uoc_build_equiv_top
  import nfe_pkg::*;
  import nfe_uoc_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    input logic redirect_valid,
    input logic redirect_flush_all,
    input logic inval_valid,
    input logic inval_all,
    input logic [IC_SET_W-1:0] inval_set,
    input logic [IC_WAY_W-1:0] inval_way,
    input logic build_valid,
    input logic build_ready,
    input logic [UOPQ_IN_W-1:0] build_uop_v,
    input uop_t [UOPQ_IN_W-1:0] build_uop,
    input ftq_idx_t build_ftq_idx,
    input logic build_end,
    input logic brec_push_i,
    input uoc_brec_t brec_i,
    input ways_t bc_valid_i,
    input ways_t bc_used_i,
    input uoc_tag_t [UOC_WAYS-1:0] bc_tag_i,
    input ways_t lock_ways_i,
    input ways_t [1:0] data_busy_i
);

  localparam int unsigned SETS = 64;
  localparam int unsigned SET_W = $clog2(SETS);

  typedef struct packed {
    logic [SET_W-1:0] bc_set;
    logic wr_valid;
    logic [SET_W-1:0] wr_set;
    logic [SLOT_W-1:0] wr_way;
    uoc_tag_t wr_tag;
    uoc_line_t wr_data;
    logic clr_valid;
    logic [SET_W-1:0] clr_set;
    ways_t clr_ways;
    logic age;
    logic [SET_W-1:0] age_set;
    logic [SLOT_W-1:0] age_way;
  } build_out_t;

  // both copies read one set of interfaces, so they see the same inputs
  nfe_redirect_if u_redirect_if ();
  nfe_inval_if u_inval_if ();
  nfe_uop_wr_if u_build_if ();

  assign u_redirect_if.valid = redirect_valid;
  assign u_redirect_if.flush_all = redirect_flush_all;
  assign u_inval_if.valid = inval_valid;
  assign u_inval_if.all = inval_all;
  assign u_inval_if.set = inval_set;
  assign u_inval_if.way = inval_way;
  assign u_build_if.valid = build_valid;
  assign u_build_if.ready = build_ready;
  assign u_build_if.uop_v = build_uop_v;
  assign u_build_if.uop = build_uop;
  assign u_build_if.ftq_idx = build_ftq_idx;
  assign u_build_if.block_end = build_end;

  build_out_t original;
  build_out_t mutant;

  nfe_uoc_build #(
      .SETS(SETS)
  ) u_original (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(u_redirect_if.unit),
      .inval(u_inval_if.uoc),
      .build(u_build_if.monitor),
      .brec_push_i(brec_push_i),
      .brec_i(brec_i),
      .bc_set_o(original.bc_set),
      .bc_valid_i(bc_valid_i),
      .bc_used_i(bc_used_i),
      .bc_tag_i(bc_tag_i),
      .lock_ways_i(lock_ways_i),
      .data_busy_i(data_busy_i),
      .wr_valid_o(original.wr_valid),
      .wr_set_o(original.wr_set),
      .wr_way_o(original.wr_way),
      .wr_tag_o(original.wr_tag),
      .wr_data_o(original.wr_data),
      .clr_valid_o(original.clr_valid),
      .clr_set_o(original.clr_set),
      .clr_ways_o(original.clr_ways),
      .age_o(original.age),
      .age_set_o(original.age_set),
      .age_way_o(original.age_way)
  );

  nfe_uoc_build_mutant #(
      .SETS(SETS)
  ) u_mutant (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(u_redirect_if.unit),
      .inval(u_inval_if.uoc),
      .build(u_build_if.monitor),
      .brec_push_i(brec_push_i),
      .brec_i(brec_i),
      .bc_set_o(mutant.bc_set),
      .bc_valid_i(bc_valid_i),
      .bc_used_i(bc_used_i),
      .bc_tag_i(bc_tag_i),
      .lock_ways_i(lock_ways_i),
      .data_busy_i(data_busy_i),
      .wr_valid_o(mutant.wr_valid),
      .wr_set_o(mutant.wr_set),
      .wr_way_o(mutant.wr_way),
      .wr_tag_o(mutant.wr_tag),
      .wr_data_o(mutant.wr_data),
      .clr_valid_o(mutant.clr_valid),
      .clr_set_o(mutant.clr_set),
      .clr_ways_o(mutant.clr_ways),
      .age_o(mutant.age),
      .age_set_o(mutant.age_set),
      .age_way_o(mutant.age_way)
  );

  // paired state other than fill_q, whose value matters only while a block is open
  logic same_state;
  logic same_fill;

  assign same_state = (u_original.rec_q == u_mutant.rec_q) &&
      (u_original.rec_rd_q == u_mutant.rec_rd_q) && (u_original.rec_wr_q == u_mutant.rec_wr_q) &&
      (u_original.rec_count_q == u_mutant.rec_count_q) && (u_original.open_q == u_mutant.open_q) &&
      (u_original.ok_q == u_mutant.ok_q) && (u_original.stop_q == u_mutant.stop_q) &&
      (u_original.held_q == u_mutant.held_q) && (u_original.fill_sel_q == u_mutant.fill_sel_q) &&
      (u_original.write_sel_q == u_mutant.write_sel_q) && (u_original.busy_q == u_mutant.busy_q) &&
      (u_original.wrec_q == u_mutant.wrec_q) && (u_original.pend_q == u_mutant.pend_q) &&
      (u_original.prec_q == u_mutant.prec_q) && (u_original.ptotal_q == u_mutant.ptotal_q) &&
      (u_original.part_q == u_mutant.part_q) && (u_original.fresh_q == u_mutant.fresh_q) &&
      (u_original.index_q == u_mutant.index_q) &&
      (u_original.lines_left_q == u_mutant.lines_left_q) && (u_original.rr_q == u_mutant.rr_q) &&
      (u_original.total_q == u_mutant.total_q);
  assign same_fill = u_original.fill_q == u_mutant.fill_q;

  // both copies power up in one arbitrary state, and the first cycle is held in reset
  // verilator lint_off PROCASSINIT
  logic first_cycle = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) first_cycle <= 1'b0;

  assume property (@(posedge clk_i) !first_cycle || (rst_i && same_state && same_fill));

  assert property (@(posedge clk_i) original == mutant);
  assert property (@(posedge clk_i) same_state);
  assert property (@(posedge clk_i) !u_original.open_q || same_fill);

endmodule
