module nfe_decode_equiv_top
  import nfe_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    input logic redirect_valid,
    input logic redirect_flush_all,
    input logic inst_valid,
    input logic [DECODE_W-1:0] inst_v,
    input inst_t [DECODE_W-1:0] inst,
    input ftq_idx_t inst_ftq_idx,
    input logic inst_block_end,
    input logic inst_tail,
    input logic uop_ready
);

  // each copy drives its own ready and write, so each has its own interfaces on shared inputs
  nfe_redirect_if u_redirect_if ();
  nfe_inst_if u_inst_original_if ();
  nfe_inst_if u_inst_mutant_if ();
  nfe_uop_wr_if u_uop_original_if ();
  nfe_uop_wr_if u_uop_mutant_if ();

  assign u_redirect_if.valid = redirect_valid;
  assign u_redirect_if.flush_all = redirect_flush_all;

  assign u_inst_original_if.valid = inst_valid;
  assign u_inst_original_if.inst_v = inst_v;
  assign u_inst_original_if.inst = inst;
  assign u_inst_original_if.ftq_idx = inst_ftq_idx;
  assign u_inst_original_if.block_end = inst_block_end;
  assign u_inst_original_if.tail = inst_tail;
  assign u_uop_original_if.ready = uop_ready;

  assign u_inst_mutant_if.valid = inst_valid;
  assign u_inst_mutant_if.inst_v = inst_v;
  assign u_inst_mutant_if.inst = inst;
  assign u_inst_mutant_if.ftq_idx = inst_ftq_idx;
  assign u_inst_mutant_if.block_end = inst_block_end;
  assign u_inst_mutant_if.tail = inst_tail;
  assign u_uop_mutant_if.ready = uop_ready;

  nfe_decode u_original (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(u_redirect_if.unit),
      .inst(u_inst_original_if.decode),
      .uop(u_uop_original_if.producer)
  );

  nfe_decode_mutant u_mutant (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(u_redirect_if.unit),
      .inst(u_inst_mutant_if.decode),
      .uop(u_uop_mutant_if.producer)
  );

  // both copies power up in one arbitrary state with every register equal
  // verilator lint_off PROCASSINIT
  logic first_cycle = 1'b1;
  // verilator lint_on PROCASSINIT
  logic after_reset_q;

  always_ff @(posedge clk_i) begin
    first_cycle   <= 1'b0;
    after_reset_q <= rst_i;
  end

  // The proof has two tasks, so that the solver never meets the flags paired under a condition.
  // RESET holds the first cycle in reset and checks the cycles up to the first load of stage 1,
  // which follows at once because nfe_ctrl clears the redirect valid at reset. STEADY starts from
  // any state with every register equal and sees no reset. A later reset is the case of RESET,
  // and so is a reset held longer, because a reset cycle leaves the same state whatever the flags.
  always_comb begin
`ifdef RESET
    assume (rst_i == first_cycle);
    if (after_reset_q) assume (!redirect_valid);
`else
    assume (!rst_i);
`endif
  end

  // the ready and valid are compared in every cycle, and the write itself while it is valid,
  // since no consumer reads it otherwise
  assert property (@(posedge clk_i) u_inst_original_if.ready == u_inst_mutant_if.ready);
  assert property (@(posedge clk_i) u_uop_original_if.valid == u_uop_mutant_if.valid);
  assert property (@(posedge clk_i)
      !u_uop_original_if.valid || (u_uop_original_if.uop_v == u_uop_mutant_if.uop_v));
  assert property (@(posedge clk_i)
      !u_uop_original_if.valid || (u_uop_original_if.uop == u_uop_mutant_if.uop));
  assert property (@(posedge clk_i)
      !u_uop_original_if.valid || (u_uop_original_if.ftq_idx == u_uop_mutant_if.ftq_idx));
  assert property (@(posedge clk_i)
      !u_uop_original_if.valid || (u_uop_original_if.block_end == u_uop_mutant_if.block_end));

  // the paired state, one check per register, and stage_tail_q equal except in a cycle after reset
  always_comb begin
    if (first_cycle) begin
      assume (u_original.skid_valid_q == u_mutant.skid_valid_q);
      assume (u_original.skid_empty_q == u_mutant.skid_empty_q);
      assume (u_original.skid_v_q == u_mutant.skid_v_q);
      assume (u_original.skid_inst_q == u_mutant.skid_inst_q);
      assume (u_original.skid_idx_q == u_mutant.skid_idx_q);
      assume (u_original.skid_end_q == u_mutant.skid_end_q);
      assume (u_original.skid_tail_q == u_mutant.skid_tail_q);
      assume (u_original.stage_valid_q == u_mutant.stage_valid_q);
      assume (u_original.stage_uop_q == u_mutant.stage_uop_q);
      assume (u_original.stage_idx_q == u_mutant.stage_idx_q);
      assume (u_original.stage_tail_q == u_mutant.stage_tail_q);
      assume (u_original.stage_first_addi_q == u_mutant.stage_first_addi_q);
      assume (u_original.stage_send_q == u_mutant.stage_send_q);
      assume (u_original.stage_front_q == u_mutant.stage_front_q);
      assume (u_original.stage_first_send_q == u_mutant.stage_first_send_q);
      assume (u_original.stage_lead_send_q == u_mutant.stage_lead_send_q);
      assume (u_original.stage_rank_q == u_mutant.stage_rank_q);
      assume (u_original.stage_place_q == u_mutant.stage_place_q);
      assume (u_original.stage_count_q == u_mutant.stage_count_q);
      assume (u_original.stage_body_valid_q == u_mutant.stage_body_valid_q);
      assume (u_original.stage_room_q == u_mutant.stage_room_q);
      assume (u_original.stage_hold_q == u_mutant.stage_hold_q);
      assume (u_original.stage_hold_pick_q == u_mutant.stage_hold_pick_q);
      assume (u_original.stage_fault_q == u_mutant.stage_fault_q);
      assume (u_original.stage_body_end_q == u_mutant.stage_body_end_q);
      assume (u_original.hold_valid_q == u_mutant.hold_valid_q);
      assume (u_original.hold_uop_q == u_mutant.hold_uop_q);
      assume (u_original.hold_lower_q == u_mutant.hold_lower_q);
      assume (u_original.fuse_lead_q == u_mutant.fuse_lead_q);
      assume (u_original.stopped_q == u_mutant.stopped_q);
      assume (u_original.carry_q == u_mutant.carry_q);
      assume (u_original.carry_shift_q == u_mutant.carry_shift_q);
      assume (u_original.carry_same_body_q == u_mutant.carry_same_body_q);
      assume (u_original.carry_same_tail_q == u_mutant.carry_same_tail_q);
    end

    assert (u_original.skid_valid_q == u_mutant.skid_valid_q);
    assert (u_original.skid_empty_q == u_mutant.skid_empty_q);
    assert (u_original.skid_v_q == u_mutant.skid_v_q);
    assert (u_original.skid_inst_q == u_mutant.skid_inst_q);
    assert (u_original.skid_idx_q == u_mutant.skid_idx_q);
    assert (u_original.skid_end_q == u_mutant.skid_end_q);
    assert (u_original.skid_tail_q == u_mutant.skid_tail_q);
    assert (u_original.stage_valid_q == u_mutant.stage_valid_q);
    assert (u_original.stage_uop_q == u_mutant.stage_uop_q);
    assert (u_original.stage_idx_q == u_mutant.stage_idx_q);
`ifdef RESET
    assert (after_reset_q || (u_original.stage_tail_q == u_mutant.stage_tail_q));
`else
    assert (u_original.stage_tail_q == u_mutant.stage_tail_q);
`endif
    assert (u_original.stage_first_addi_q == u_mutant.stage_first_addi_q);
    assert (u_original.stage_send_q == u_mutant.stage_send_q);
    assert (u_original.stage_front_q == u_mutant.stage_front_q);
    assert (u_original.stage_first_send_q == u_mutant.stage_first_send_q);
    assert (u_original.stage_lead_send_q == u_mutant.stage_lead_send_q);
    assert (u_original.stage_rank_q == u_mutant.stage_rank_q);
    assert (u_original.stage_place_q == u_mutant.stage_place_q);
    assert (u_original.stage_count_q == u_mutant.stage_count_q);
    assert (u_original.stage_body_valid_q == u_mutant.stage_body_valid_q);
    assert (u_original.stage_room_q == u_mutant.stage_room_q);
    assert (u_original.stage_hold_q == u_mutant.stage_hold_q);
    assert (u_original.stage_hold_pick_q == u_mutant.stage_hold_pick_q);
    assert (u_original.stage_fault_q == u_mutant.stage_fault_q);
    assert (u_original.stage_body_end_q == u_mutant.stage_body_end_q);
    assert (u_original.hold_valid_q == u_mutant.hold_valid_q);
    assert (u_original.hold_uop_q == u_mutant.hold_uop_q);
    assert (u_original.hold_lower_q == u_mutant.hold_lower_q);
    assert (u_original.fuse_lead_q == u_mutant.fuse_lead_q);
    assert (u_original.stopped_q == u_mutant.stopped_q);
    assert (u_original.carry_q.valid == u_mutant.carry_q.valid);
    assert (u_original.carry_q.v == u_mutant.carry_q.v);
    assert (u_original.carry_q.uop == u_mutant.carry_q.uop);
    assert (u_original.carry_q.count == u_mutant.carry_q.count);
    assert (u_original.carry_q.ftq_idx == u_mutant.carry_q.ftq_idx);
    assert (u_original.carry_q.block_end == u_mutant.carry_q.block_end);
    assert (u_original.carry_shift_q == u_mutant.carry_shift_q);
    assert (u_original.carry_same_body_q == u_mutant.carry_same_body_q);
    assert (u_original.carry_same_tail_q == u_mutant.carry_same_tail_q);
  end

endmodule
