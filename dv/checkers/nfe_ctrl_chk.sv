module nfe_ctrl_chk
  import nfe_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    input logic backend_arrival,
    input logic correction_arrival,
    input logic redirect_valid,
    input redirect_cause_e redirect_cause,
    input logic redirect_flush_all,
    input logic redirect_halted,
    input logic tr_valid,
    input logic tr_take,
    input vaddr_t tr_start,
    input logic tr_hit,
    input btb_entry_t tr_hit_entry,
    input logic btb_we,
    input logic [BTB_SET_W-1:0] btb_wr_set,
    input logic [BTB_SLOTS-1:0] bim_we,
    input logic [BIM_IDX_W-1:0] bim_wr_idx,
    input logic ind_we,
    input logic [IND_IDX_W-1:0] ind_wr_idx,
    input vaddr_t redirect_target,
    input ftq_idx_t redirect_ftq_idx,
    input logic [OFF_W-1:0] redirect_offset,
    input logic applied_backend,
    input logic applied_correction,
    input logic applied_launch,
    input ftq_idx_t applied_correction_idx,
    input logic [OFF_W-1:0] applied_correction_offset,
    input logic train_held
);

  localparam int unsigned BANK_W = $clog2(BTB_BANKS);

  // steps in flight, which a held cycle keeps where they are
  logic [TRAIN_LATENCY-1:0] take_history;
  vaddr_t [TRAIN_LATENCY-1:0] start_history;
  logic take_due;
  vaddr_t start_due;
  logic first_launch;
  logic [BANK_W-1:0] launch_bank_prev;
  logic launch_bank_written;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      take_history <= '0;
      start_history <= '0;
      first_launch <= 1'b0;
      launch_bank_prev <= '0;
    end else begin
      if (!train_held) begin
        take_history  <= {take_history[TRAIN_LATENCY-2:0], tr_take};
        start_history <= {start_history[TRAIN_LATENCY-2:0], tr_start};
      end
      first_launch <= redirect_valid && redirect_cause != CAUSE_DEBUG_HALT;
      launch_bank_prev <= pred_bank(redirect_target);
    end
  end

  assign take_due = take_history[TRAIN_LATENCY-1] && !train_held;
  assign start_due = start_history[TRAIN_LATENCY-1];
  assign launch_bank_written = (btb_we && btb_wr_set[BANK_W-1:0] == launch_bank_prev)
      || (ind_we && ind_wr_idx[BANK_W-1:0] == launch_bank_prev);


`ifdef FORMAL
  // the solver starts from an arbitrary state, so the first cycle is held in reset
  // verilator lint_off PROCASSINIT
  logic first_cycle = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) first_cycle <= 1'b0;

  assume property (@(posedge clk_i) !first_cycle || rst_i);

  logic backend_prev;
  logic arrival_prev;
  logic halted_prev;
  logic past_valid;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      backend_prev <= 1'b0;
      arrival_prev <= 1'b0;
      halted_prev  <= 1'b0;
      past_valid   <= 1'b0;
    end else begin
      backend_prev <= backend_arrival;
      arrival_prev <= backend_arrival || correction_arrival;
      halted_prev  <= redirect_halted;
      past_valid   <= 1'b1;
    end
  end

  // single-expression forms of the proof properties
  assert property (@(posedge clk_i) rst_i || !tr_take || tr_valid);
  assert property (@(posedge clk_i) rst_i || !tr_valid || train_held || tr_take);
  assert property (@(posedge clk_i) rst_i || !train_held || !tr_take);
  assert property (@(posedge clk_i) rst_i || !train_held || first_launch);
  assert property (@(posedge clk_i) rst_i || !btb_we || take_due);
  assert property (@(posedge clk_i) rst_i || bim_we == '0 || take_due);
  assert property (@(posedge clk_i) rst_i || !ind_we || take_due);
  assert property (@(posedge clk_i) rst_i || !btb_we || btb_wr_set == btb_set(start_due));
  assert property (@(posedge clk_i) rst_i || bim_we == '0 || bim_wr_idx == bim_index(start_due));
  assert property (@(posedge clk_i) rst_i || !first_launch || !launch_bank_written);
  assert property (@(posedge clk_i) rst_i || !redirect_valid || arrival_prev);
  assert property (@(posedge clk_i) rst_i || !past_valid || !backend_prev || (redirect_valid && redirect_cause != CAUSE_PREDECODE));
  assert property (@(posedge clk_i) rst_i || !redirect_valid || redirect_flush_all == (redirect_cause != CAUSE_PREDECODE));
  assert property (@(posedge clk_i) rst_i || !past_valid || !redirect_valid || redirect_cause != CAUSE_PREDECODE || !halted_prev);
  assert property (@(posedge clk_i) rst_i || !past_valid || redirect_valid || redirect_halted == halted_prev);
  assert property (@(posedge clk_i) rst_i || applied_backend == (redirect_valid && redirect_flush_all));
  assert property (@(posedge clk_i) rst_i || applied_correction == (redirect_valid && redirect_cause == CAUSE_PREDECODE));
  assert property (@(posedge clk_i) rst_i || applied_launch == (redirect_valid && redirect_cause != CAUSE_DEBUG_HALT));
  assert property (@(posedge clk_i) rst_i || !applied_correction || (applied_correction_idx == redirect_ftq_idx && applied_correction_offset == redirect_offset));
`else
  // training steps
  a_take_only_valid :
  assert property (@(posedge clk_i) disable iff (rst_i) tr_take |-> tr_valid);
  a_take_every_valid :
  assert property (@(posedge clk_i) disable iff (rst_i) tr_valid && !train_held |-> tr_take);
  a_no_take_held :
  assert property (@(posedge clk_i) disable iff (rst_i) train_held |-> !tr_take);
  a_held_after_launch :
  assert property (@(posedge clk_i) disable iff (rst_i) train_held |-> first_launch);
  a_btb_write_latency :
  assert property (@(posedge clk_i) disable iff (rst_i) btb_we |-> take_due);
  a_bim_write_latency :
  assert property (@(posedge clk_i) disable iff (rst_i) bim_we != '0 |-> take_due);
  a_ind_write_latency :
  assert property (@(posedge clk_i) disable iff (rst_i) ind_we |-> take_due);
  a_btb_write_block :
  assert property (@(posedge clk_i) disable iff (rst_i) btb_we |-> btb_wr_set == btb_set(
      start_due
  ));
  a_bim_write_block :
  assert property (@(posedge clk_i) disable iff (rst_i) bim_we != '0 |-> bim_wr_idx == bim_index(
      start_due
  ));
  // the first lookup after a redirect never meets a write to its bank
  a_first_lookup_bank_free :
  assert property (@(posedge clk_i) disable iff (rst_i) first_launch |-> !launch_bank_written);

  c_train_held :
  cover property (@(posedge clk_i) disable iff (rst_i) train_held);

  // checked in reset too but not in the first reset cycle, which starts from an
  // arbitrary state. The miter of mutant row 4 assumes this property.
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) if (rst_i) reset_seen <= 1'b1;

  a_hit_slot_ends_differ :
  assert property (@(posedge clk_i)
      reset_seen && tr_take && tr_hit && tr_hit_entry.slot[0].v && tr_hit_entry.slot[1].v
      |-> tr_hit_entry.slot[0].end_off != tr_hit_entry.slot[1].end_off);

  // redirect arbitration
  a_redirect_registered :
  assert property (@(posedge clk_i) disable iff (rst_i) redirect_valid |-> $past(
      backend_arrival || correction_arrival
  ));
  a_backend_wins :
  assert property (@(posedge clk_i) disable iff (rst_i)
      backend_arrival |=> redirect_valid && redirect_cause != CAUSE_PREDECODE);
  a_flush_by_cause :
  assert property (@(posedge clk_i) disable iff (rst_i)
      redirect_valid |-> redirect_flush_all == (redirect_cause != CAUSE_PREDECODE));
  a_no_correction_while_halted :
  assert property (@(posedge clk_i) disable iff (rst_i)
      redirect_valid && redirect_cause == CAUSE_PREDECODE |-> !$past(
      redirect_halted
  ));
  a_halt_level :
  assert property (@(posedge clk_i) disable iff (rst_i)
      !redirect_valid |-> redirect_halted == $past(
      redirect_halted
  ));

  // internal copies of the port flops
  a_applied_backend :
  assert property (@(posedge clk_i) disable iff (rst_i)
      applied_backend == (redirect_valid && redirect_flush_all));
  a_applied_correction :
  assert property (@(posedge clk_i) disable iff (rst_i)
      applied_correction == (redirect_valid && redirect_cause == CAUSE_PREDECODE));
  a_applied_launch :
  assert property (@(posedge clk_i) disable iff (rst_i)
      applied_launch == (redirect_valid && redirect_cause != CAUSE_DEBUG_HALT));
  a_applied_correction_place :
  assert property (@(posedge clk_i) disable iff (rst_i)
      applied_correction |-> applied_correction_idx == redirect_ftq_idx
      && applied_correction_offset == redirect_offset);

  c_correction :
  cover property (@(posedge clk_i) disable iff (rst_i) redirect_valid && redirect_cause == CAUSE_PREDECODE);
  c_btb_write :
  cover property (@(posedge clk_i) disable iff (rst_i) btb_we);
`endif

endmodule

bind nfe_ctrl nfe_ctrl_chk u_ctrl_chk (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .backend_arrival(backend),
    .correction_arrival(correction_ok),
    .redirect_valid(redirect.valid),
    .redirect_cause(redirect.cause),
    .redirect_flush_all(redirect.flush_all),
    .redirect_halted(redirect.halted),
    .tr_valid(ftq.tr_valid),
    .tr_take(ftq.tr_take && ftq.tr_valid),
    .tr_start(ftq.tr_entry.start),
    .tr_hit(ftq.tr_entry.pred.btb_hit),
    .tr_hit_entry(ftq.tr_entry.meta.entry),
    .btb_we(train.btb_we),
    .btb_wr_set(train.btb_set),
    .bim_we(train.bim_we),
    .bim_wr_idx(train.bim_idx),
    .ind_we(train.ind_we),
    .ind_wr_idx(train.ind_idx),
    .redirect_target(redirect.target),
    .redirect_ftq_idx(redirect.ftq_idx),
    .redirect_offset(redirect.offset),
    .applied_backend(applied_backend_q),
    .applied_correction(applied_correction_q),
    .applied_launch(applied_launch_q),
    .applied_correction_idx(applied_correction_idx_q),
    .applied_correction_offset(applied_correction_offset_q),
    .train_held(train_held)
);
