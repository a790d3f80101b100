module nfe_uoc_build_equiv_top
  import nfe_pkg::*;
  import nfe_uoc_pkg::*;
#(
    parameter int unsigned SETS = 64,
    parameter int unsigned WAYS = UOC_WAYS
) (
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
    input logic [WAYS-1:0] bc_valid_i,
    input logic [WAYS-1:0] bc_used_i,
    input uoc_tag_t [WAYS-1:0] bc_tag_i,
    input logic [WAYS-1:0] lock_ways_i,
    input logic [1:0][WAYS-1:0] data_busy_i,
    input uoc_line_t [1:0][WAYS-1:0] rdata_i
);

  localparam int unsigned SET_W = $clog2(SETS);

  typedef struct packed {
    logic [SET_W-1:0] bc_set;
    logic wr_valid;
    logic [SET_W-1:0] wr_set;
    logic [SLOT_W-1:0] wr_way;
    uoc_tag_t wr_tag;
    uoc_meta_t wr_meta;
    uoc_line_t wr_data;
    logic clr_valid;
    logic [SET_W-1:0] clr_set;
    logic [WAYS-1:0] clr_ways;
    logic age;
    logic [SET_W-1:0] age_set;
    logic [SLOT_W-1:0] age_way;
    logic fill_rd;
    logic [SET_W-1:0] fill_rd_set;
    logic [SLOT_W-1:0] fill_rd_way;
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
      .SETS(SETS),
      .WAYS(WAYS)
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
      .wr_meta_o(original.wr_meta),
      .wr_data_o(original.wr_data),
      .clr_valid_o(original.clr_valid),
      .clr_set_o(original.clr_set),
      .clr_ways_o(original.clr_ways),
      .age_o(original.age),
      .age_set_o(original.age_set),
      .age_way_o(original.age_way),
      .fill_rd_o(original.fill_rd),
      .fill_rd_set_o(original.fill_rd_set),
      .fill_rd_way_o(original.fill_rd_way),
      .rdata_i(rdata_i)
  );

  nfe_uoc_build_mutant #(
      .SETS(SETS),
      .WAYS(WAYS)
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
      .wr_meta_o(mutant.wr_meta),
      .wr_data_o(mutant.wr_data),
      .clr_valid_o(mutant.clr_valid),
      .clr_set_o(mutant.clr_set),
      .clr_ways_o(mutant.clr_ways),
      .age_o(mutant.age),
      .age_set_o(mutant.age_set),
      .age_way_o(mutant.age_way),
      .fill_rd_o(mutant.fill_rd),
      .fill_rd_set_o(mutant.fill_rd_set),
      .fill_rd_way_o(mutant.fill_rd_way),
      .rdata_i(rdata_i)
  );

  // both copies power up in one arbitrary state, and the first cycle is held in reset
  // verilator lint_off PROCASSINIT
  logic first_cycle = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) first_cycle <= 1'b0;

  // every output of the two copies is compared at each clock edge, which checks the values of
  // the cycle before the edge; in the induction step they are the outputs of the free first state
  assert property (@(posedge clk_i) original.bc_set == mutant.bc_set);
  assert property (@(posedge clk_i) original.wr_valid == mutant.wr_valid);
  assert property (@(posedge clk_i) original.wr_set == mutant.wr_set);
  assert property (@(posedge clk_i) original.wr_way == mutant.wr_way);
  assert property (@(posedge clk_i) original.wr_tag == mutant.wr_tag);
  assert property (@(posedge clk_i) original.wr_meta == mutant.wr_meta);
  assert property (@(posedge clk_i) original.wr_data == mutant.wr_data);
  assert property (@(posedge clk_i) original.clr_valid == mutant.clr_valid);
  assert property (@(posedge clk_i) original.clr_set == mutant.clr_set);
  assert property (@(posedge clk_i) original.clr_ways == mutant.clr_ways);
  assert property (@(posedge clk_i) original.age == mutant.age);
  assert property (@(posedge clk_i) original.age_set == mutant.age_set);
  assert property (@(posedge clk_i) original.age_way == mutant.age_way);
  assert property (@(posedge clk_i) original.fill_rd == mutant.fill_rd);
  assert property (@(posedge clk_i) original.fill_rd_set == mutant.fill_rd_set);
  assert property (@(posedge clk_i) original.fill_rd_way == mutant.fill_rd_way);

  // the paired state, checked in the cycle itself, so that the invariant is 1-inductive: every
  // register equal. Each check names one register, or below one field, so that in the induction
  // step each is an equality of two state variables, which the solver substitutes instead of
  // comparing two copies of the logic
  always_comb begin
    if (first_cycle) begin
      assume (rst_i);
      assume (u_original.rec_q == u_mutant.rec_q);
      assume (u_original.rec_rd_q == u_mutant.rec_rd_q);
      assume (u_original.rec_wr_q == u_mutant.rec_wr_q);
      assume (u_original.rec_count_q == u_mutant.rec_count_q);
      assume (u_original.group_q == u_mutant.group_q);
      assume (u_original.group_v_q == u_mutant.group_v_q);
      assume (u_original.group_lane_q == u_mutant.group_lane_q);
      assume (u_original.group_idx_q == u_mutant.group_idx_q);
      assume (u_original.group_end_q == u_mutant.group_end_q);
      assume (u_original.group_kept_q == u_mutant.group_kept_q);
      assume (u_original.group_base_q == u_mutant.group_base_q);
      assume (u_original.arrived_count_q == u_mutant.arrived_count_q);
      assume (u_original.arrived_q == u_mutant.arrived_q);
      assume (u_original.open_q == u_mutant.open_q);
      assume (u_original.ok_q == u_mutant.ok_q);
      assume (u_original.stop_q == u_mutant.stop_q);
      assume (u_original.count_q == u_mutant.count_q);
      assume (u_original.split_q == u_mutant.split_q);
      assume (u_original.held_q == u_mutant.held_q);
      assume (u_original.held_end_q == u_mutant.held_end_q);
      assume (u_original.held_split_q == u_mutant.held_split_q);
      assume (u_original.busy_q == u_mutant.busy_q);
      assume (u_original.wrec_q == u_mutant.wrec_q);
      assume (u_original.pend_q == u_mutant.pend_q);
      assume (u_original.prec_q == u_mutant.prec_q);
      assume (u_original.pend_end_q == u_mutant.pend_end_q);
      assume (u_original.pend_split_q == u_mutant.pend_split_q);
      assume (u_original.part_q == u_mutant.part_q);
      assume (u_original.fresh_q == u_mutant.fresh_q);
      assume (u_original.index_q == u_mutant.index_q);
      assume (u_original.lines_left_q == u_mutant.lines_left_q);
      assume (u_original.rr_q == u_mutant.rr_q);
      assume (u_original.fill_wait_q == u_mutant.fill_wait_q);
      assume (u_original.fill_rd_q == u_mutant.fill_rd_q);
`ifdef ROW_87
      assume (!u_original.busy_q || (u_original.fill_tried_q == u_mutant.fill_tried_q));
`else
      assume (u_original.fill_tried_q == u_mutant.fill_tried_q);
`endif
      assume (u_original.fill_way_q == u_mutant.fill_way_q);
      assume (u_original.kept_q == u_mutant.kept_q);
    end

    // row 87 pairs fill_tried_q only while busy_q is set, since reset and flush clear busy_q as
    // well
    assert (u_original.rec_rd_q == u_mutant.rec_rd_q);
    assert (u_original.rec_wr_q == u_mutant.rec_wr_q);
    assert (u_original.rec_count_q == u_mutant.rec_count_q);
    assert (u_original.group_q == u_mutant.group_q);
    assert (u_original.group_v_q == u_mutant.group_v_q);
    assert (u_original.group_idx_q == u_mutant.group_idx_q);
    assert (u_original.group_end_q == u_mutant.group_end_q);
    assert (u_original.group_kept_q == u_mutant.group_kept_q);
    assert (u_original.group_base_q == u_mutant.group_base_q);
    assert (u_original.arrived_count_q == u_mutant.arrived_count_q);
    assert (u_original.open_q == u_mutant.open_q);
    assert (u_original.ok_q == u_mutant.ok_q);
    assert (u_original.stop_q == u_mutant.stop_q);
    assert (u_original.count_q == u_mutant.count_q);
    assert (u_original.split_q == u_mutant.split_q);
    assert (u_original.held_end_q == u_mutant.held_end_q);
    assert (u_original.held_split_q == u_mutant.held_split_q);
    assert (u_original.busy_q == u_mutant.busy_q);
    assert (u_original.pend_q == u_mutant.pend_q);
    assert (u_original.pend_end_q == u_mutant.pend_end_q);
    assert (u_original.pend_split_q == u_mutant.pend_split_q);
    assert (u_original.part_q == u_mutant.part_q);
    assert (u_original.fresh_q == u_mutant.fresh_q);
    assert (u_original.index_q == u_mutant.index_q);
    assert (u_original.lines_left_q == u_mutant.lines_left_q);
    assert (u_original.rr_q == u_mutant.rr_q);
    assert (u_original.fill_wait_q == u_mutant.fill_wait_q);
    assert (u_original.fill_rd_q == u_mutant.fill_rd_q);
`ifdef ROW_87
    assert (!u_original.busy_q || (u_original.fill_tried_q == u_mutant.fill_tried_q));
`else
    assert (u_original.fill_tried_q == u_mutant.fill_tried_q);
`endif
    assert (u_original.fill_way_q == u_mutant.fill_way_q);
  end

  // the lane fields of the registered group, and the stored micro-ops of a fill
  for (genvar lane = 0; lane < UOPQ_IN_W; lane++) begin : g_lane
    always_comb begin
      assert (u_original.group_lane_q[lane].fault == u_mutant.group_lane_q[lane].fault);
      assert (u_original.group_lane_q[lane].fused == u_mutant.group_lane_q[lane].fused);
      assert (u_original.group_lane_q[lane].rvc == u_mutant.group_lane_q[lane].rvc);
      assert (u_original.group_lane_q[lane].upper_end == u_mutant.group_lane_q[lane].upper_end);
      assert (u_original.group_lane_q[lane].offset == u_mutant.group_lane_q[lane].offset);
    end
  end

  for (genvar slot = 0; slot < LINE_UOPS - 1; slot++) begin : g_kept
    always_comb assert (u_original.kept_q[slot] == u_mutant.kept_q[slot]);
  end

  // the records and the build buffer are compared one field at a time, since each field is a
  // register of its own in the netlist
  for (genvar e = 0; e < 8; e++) begin : g_rec
    always_comb begin
      assert (u_original.rec_q[e].ftq_idx == u_mutant.rec_q[e].ftq_idx);
      assert (u_original.rec_q[e].start == u_mutant.rec_q[e].start);
      assert (u_original.rec_q[e].end_off == u_mutant.rec_q[e].end_off);
      assert (u_original.rec_q[e].translated == u_mutant.rec_q[e].translated);
      assert (u_original.rec_q[e].asid == u_mutant.rec_q[e].asid);
      assert (u_original.rec_q[e].level == u_mutant.rec_q[e].level);
      assert (u_original.rec_q[e].global_page == u_mutant.rec_q[e].global_page);
      assert (u_original.rec_q[e].line_cross == u_mutant.rec_q[e].line_cross);
      assert (u_original.rec_q[e].line_way[0] == u_mutant.rec_q[e].line_way[0]);
      assert (u_original.rec_q[e].line_way[1] == u_mutant.rec_q[e].line_way[1]);
      assert (u_original.rec_q[e].buildable == u_mutant.rec_q[e].buildable);
    end
  end

  for (genvar e = 0; e < BLOCK_UOPS; e++) begin : g_held
    always_comb begin
      assert (u_original.held_q[e].uop.instr == u_mutant.held_q[e].uop.instr);
      assert (u_original.held_q[e].uop.einstr == u_mutant.held_q[e].uop.einstr);
      assert (u_original.held_q[e].uop.instr2 == u_mutant.held_q[e].uop.instr2);
      assert (u_original.held_q[e].uop.rvc == u_mutant.held_q[e].uop.rvc);
      assert (u_original.held_q[e].uop.fused == u_mutant.held_q[e].uop.fused);
      assert (u_original.held_q[e].uop.fu == u_mutant.held_q[e].uop.fu);
      assert (u_original.held_q[e].uop.br == u_mutant.held_q[e].uop.br);
      assert (u_original.held_q[e].uop.rd == u_mutant.held_q[e].uop.rd);
      assert (u_original.held_q[e].uop.rd_v == u_mutant.held_q[e].uop.rd_v);
      assert (u_original.held_q[e].uop.rd_fp == u_mutant.held_q[e].uop.rd_fp);
      assert (u_original.held_q[e].uop.rs1 == u_mutant.held_q[e].uop.rs1);
      assert (u_original.held_q[e].uop.rs1_v == u_mutant.held_q[e].uop.rs1_v);
      assert (u_original.held_q[e].uop.rs1_fp == u_mutant.held_q[e].uop.rs1_fp);
      assert (u_original.held_q[e].uop.rs2 == u_mutant.held_q[e].uop.rs2);
      assert (u_original.held_q[e].uop.rs2_v == u_mutant.held_q[e].uop.rs2_v);
      assert (u_original.held_q[e].uop.rs2_fp == u_mutant.held_q[e].uop.rs2_fp);
      assert (u_original.held_q[e].uop.rs3 == u_mutant.held_q[e].uop.rs3);
      assert (u_original.held_q[e].uop.rs3_v == u_mutant.held_q[e].uop.rs3_v);
      assert (u_original.held_q[e].uop.imm == u_mutant.held_q[e].uop.imm);
      assert (u_original.held_q[e].uop.parity == u_mutant.held_q[e].uop.parity);
      assert (u_original.held_q[e].parcel == u_mutant.held_q[e].parcel);
      assert (u_original.held_q[e].len == u_mutant.held_q[e].len);
      assert (u_original.arrived_q[e].uop == u_mutant.arrived_q[e].uop);
      assert (u_original.arrived_q[e].offset == u_mutant.arrived_q[e].offset);
    end
  end

  always_comb begin
    assert (u_original.wrec_q.ftq_idx == u_mutant.wrec_q.ftq_idx);
    assert (u_original.wrec_q.start == u_mutant.wrec_q.start);
    assert (u_original.wrec_q.end_off == u_mutant.wrec_q.end_off);
    assert (u_original.wrec_q.translated == u_mutant.wrec_q.translated);
    assert (u_original.wrec_q.asid == u_mutant.wrec_q.asid);
    assert (u_original.wrec_q.level == u_mutant.wrec_q.level);
    assert (u_original.wrec_q.global_page == u_mutant.wrec_q.global_page);
    assert (u_original.wrec_q.line_cross == u_mutant.wrec_q.line_cross);
    assert (u_original.wrec_q.line_way[0] == u_mutant.wrec_q.line_way[0]);
    assert (u_original.wrec_q.line_way[1] == u_mutant.wrec_q.line_way[1]);
    assert (u_original.wrec_q.buildable == u_mutant.wrec_q.buildable);
    assert (u_original.prec_q.ftq_idx == u_mutant.prec_q.ftq_idx);
    assert (u_original.prec_q.start == u_mutant.prec_q.start);
    assert (u_original.prec_q.end_off == u_mutant.prec_q.end_off);
    assert (u_original.prec_q.translated == u_mutant.prec_q.translated);
    assert (u_original.prec_q.asid == u_mutant.prec_q.asid);
    assert (u_original.prec_q.level == u_mutant.prec_q.level);
    assert (u_original.prec_q.global_page == u_mutant.prec_q.global_page);
    assert (u_original.prec_q.line_cross == u_mutant.prec_q.line_cross);
    assert (u_original.prec_q.line_way[0] == u_mutant.prec_q.line_way[0]);
    assert (u_original.prec_q.line_way[1] == u_mutant.prec_q.line_way[1]);
    assert (u_original.prec_q.buildable == u_mutant.prec_q.buildable);
  end

endmodule
