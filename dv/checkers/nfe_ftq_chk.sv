module nfe_ftq_chk
  import nfe_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int unsigned FTQ_DEPTH = nfe_pkg::FTQ_DEPTH
    // verilator lint_on VARHIDDEN
) (
    input logic clk_i,
    input logic rst_i,
    input logic [FTQ_IDX_W:0] bpu_ptr,
    input logic [FTQ_IDX_W:0] prefetch_ptr,
    input logic [FTQ_IDX_W:0] fetch_ptr,
    input logic [FTQ_IDX_W:0] commit_ptr,
    input logic [FTQ_IDX_W:0] train_ptr,
    input logic s0_wr,
    input logic s0_accept,
    input logic full,
    input logic redirect_valid,
    input ftq_idx_t redirect_idx,
    input logic redirect_inclusive,
    input logic [COMMIT_W-1:0] cm_valid,
    input ftq_idx_t [COMMIT_W-1:0] cm_idx,
    input logic [COMMIT_W-1:0] cm_last,
    input logic tr_valid,
    input logic tr_take,
    input logic s1_wr,
    input ftq_idx_t s1_idx,
    input logic meta_re,
    input ftq_idx_t meta_raddr
);

  localparam ftq_idx_t LAST_IDX = ftq_idx_t'(FTQ_DEPTH - 1);
  localparam int unsigned QUIET_BOUND = FTQ_DEPTH + 1;

  function automatic logic [FTQ_IDX_W:0] ptr_inc(logic [FTQ_IDX_W:0] ptr);
    if (ptr[FTQ_IDX_W-1:0] == LAST_IDX) return {~ptr[FTQ_IDX_W], {FTQ_IDX_W{1'b0}}};
    return {ptr[FTQ_IDX_W], ptr[FTQ_IDX_W-1:0] + 1'b1};
  endfunction

  // distance from the training pointer, which no live pointer precedes
  function automatic int rel(logic [FTQ_IDX_W:0] ptr, logic [FTQ_IDX_W:0] base);
    if (ptr[FTQ_IDX_W] == base[FTQ_IDX_W])
      return int'(ptr[FTQ_IDX_W-1:0]) - int'(base[FTQ_IDX_W-1:0]);
    return int'(ptr[FTQ_IDX_W-1:0]) + int'(FTQ_DEPTH) - int'(base[FTQ_IDX_W-1:0]);
  endfunction

  function automatic int rel_idx(ftq_idx_t idx, ftq_idx_t base);
    if (idx >= base) return int'(idx) - int'(base);
    return int'(idx) + int'(FTQ_DEPTH) - int'(base);
  endfunction

  int prefetch_rel;
  int fetch_rel;
  int commit_rel;
  int bpu_rel;

  logic in_range;
  logic redirect_live;
  int redirect_rel;
  logic [COMMIT_W-1:0] commit_before_redirect;
  logic redirect_after_commits;
  logic commit_live;
  logic [COMMIT_W-1:0] slot_live;
  logic quiet;
  logic flagged_at_commit;

  assign in_range = bpu_ptr[FTQ_IDX_W-1:0] <= LAST_IDX && prefetch_ptr[FTQ_IDX_W-1:0] <= LAST_IDX
      && fetch_ptr[FTQ_IDX_W-1:0] <= LAST_IDX && commit_ptr[FTQ_IDX_W-1:0] <= LAST_IDX
      && train_ptr[FTQ_IDX_W-1:0] <= LAST_IDX;

  assign commit_rel = rel(commit_ptr, train_ptr);
  assign fetch_rel = rel(fetch_ptr, train_ptr);
  assign prefetch_rel = rel(prefetch_ptr, train_ptr);
  assign bpu_rel = rel(bpu_ptr, train_ptr);

  always_comb begin
    flagged_at_commit = 1'b0;
    for (int slot = 0; slot < COMMIT_W; slot++) begin
      if (cm_valid[slot] && cm_last[slot] && cm_idx[slot] == commit_ptr[FTQ_IDX_W-1:0])
        flagged_at_commit = 1'b1;
    end
  end

  // named entries lie between commit and fetch. The commits of the redirect cycle are not yet in
  // the commit pointer, so an entry released by a flagged commit in an earlier cycle is behind it.
  assign redirect_rel = rel_idx(redirect_idx, train_ptr[FTQ_IDX_W-1:0]);
  assign redirect_live = redirect_idx <= LAST_IDX && redirect_rel < fetch_rel
      && redirect_rel >= commit_rel && redirect_after_commits;

  // slots in program order, nothing of an entry after its flagged micro-op
  int slot_rel[COMMIT_W];

  for (genvar slot = 0; slot < COMMIT_W; slot++) begin : g_slot
    logic [COMMIT_W-1:0] after_older;
    assign slot_rel[slot] = rel_idx(cm_idx[slot], train_ptr[FTQ_IDX_W-1:0]);
    for (genvar older = 0; older < COMMIT_W; older++) begin : g_older
      if (older < slot) begin : g_pair
        assign after_older[older] = !cm_valid[older]
            || slot_rel[slot] >= slot_rel[older] + int'(cm_last[older]);
      end else begin : g_none
        assign after_older[older] = 1'b1;
      end
    end
    assign slot_live[slot] = !cm_valid[slot]
        || (&after_older && cm_idx[slot] <= LAST_IDX && slot_rel[slot] >= commit_rel && slot_rel[slot] < fetch_rel);
  end

  assign commit_live = &slot_live;

  // commits of the redirect cycle end at or before the named instruction
  for (genvar slot = 0; slot < COMMIT_W; slot++) begin : g_redirect
    assign commit_before_redirect[slot] = !cm_valid[slot]
        || slot_rel[slot] + int'(cm_last[slot]) <= redirect_rel + int'(redirect_inclusive);
  end

  assign redirect_after_commits = &commit_before_redirect;

  assign quiet = cm_valid == '0 && !redirect_valid && (tr_take || !tr_valid);

  // entries that s1 wrote since s0 took them, and the last metadata read
  logic [FTQ_DEPTH-1:0] s1_done_q;
  logic meta_read_q;
  ftq_idx_t meta_read_idx_q;
  logic meta_read_done_q;
  logic meta_read_ok;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      s1_done_q <= '0;
      meta_read_q <= 1'b0;
      meta_read_idx_q <= '0;
      meta_read_done_q <= 1'b0;
    end else begin
      if (s0_accept) s1_done_q[bpu_ptr[FTQ_IDX_W-1:0]] <= 1'b0;
      if (s1_wr) s1_done_q[s1_idx] <= 1'b1;
      meta_read_q <= meta_re;
      meta_read_idx_q <= meta_raddr;
      meta_read_done_q <= s1_done_q[meta_raddr];
    end
  end

  // the row presented was read in the previous cycle, after the s1 write of its entry
  assign meta_read_ok = meta_read_q && meta_read_idx_q == train_ptr[FTQ_IDX_W-1:0] && meta_read_done_q;

`ifdef FORMAL
  // the solver starts from an arbitrary state, so the first cycle is held in reset
  // verilator lint_off PROCASSINIT
  logic first_cycle = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) first_cycle <= 1'b0;

  assume property (@(posedge clk_i) !first_cycle || rst_i);

  logic order_ok;
  logic train_step_ok;
  logic [FTQ_IDX_W:0] train_prev;
  logic [FTQ_IDX_W:0] commit_prev;
  logic take_prev;
  logic flagged_prev;
  logic past_valid;
  logic [$clog2(QUIET_BOUND+1)-1:0] quiet_count;

  assign order_ok = commit_rel >= 0 && commit_rel <= fetch_rel && fetch_rel <= prefetch_rel
      && prefetch_rel <= bpu_rel && bpu_rel <= int'(FTQ_DEPTH);

  // history for the single-expression forms
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      past_valid <= 1'b0;
      train_prev <= '0;
      commit_prev <= '0;
      take_prev <= 1'b0;
      flagged_prev <= 1'b0;
      quiet_count <= '0;
    end else begin
      past_valid <= 1'b1;
      train_prev <= train_ptr;
      commit_prev <= commit_ptr;
      take_prev <= tr_take && tr_valid;
      flagged_prev <= flagged_at_commit;
      if (!quiet) quiet_count <= '0;
      else if (quiet_count != QUIET_BOUND[$bits(quiet_count)-1:0])
        quiet_count <= quiet_count + 1'b1;
    end
  end

  assign train_step_ok = take_prev ? (train_ptr == ptr_inc(train_prev)) : (train_ptr == train_prev);

  // environment of the queue, where s0 may write into a full queue so that the refusal is proved
  assume property (@(posedge clk_i) rst_i || !tr_take || tr_valid);
  assume property (@(posedge clk_i) rst_i || !redirect_valid || redirect_live);
  assume property (@(posedge clk_i) rst_i || commit_live);

  // single-expression forms of the proof properties
  assert property (@(posedge clk_i) rst_i || in_range);
  assert property (@(posedge clk_i) rst_i || order_ok);
  assert property (@(posedge clk_i) rst_i || !past_valid || train_step_ok);
  assert property (@(posedge clk_i) rst_i || !s0_accept || !full);
  assert property (@(posedge clk_i) rst_i || !past_valid || !flagged_prev || commit_ptr != commit_prev);
  assert property (@(posedge clk_i) rst_i || quiet_count != QUIET_BOUND[$bits(
      quiet_count
  )-1:0] || !tr_valid);

  // training gains one entry on commit in every quiet cycle, which closes the induction
  assert property (@(posedge clk_i) rst_i || commit_rel == 0 || commit_rel + int'(quiet_count) <= int'(FTQ_DEPTH));
`else
  // requests from the environment
  a_redirect_names_live :
  assert property (@(posedge clk_i) disable iff (rst_i) redirect_valid |-> redirect_live);
  a_commit_names_live :
  assert property (@(posedge clk_i) disable iff (rst_i) commit_live);

  // ordering and range
  a_in_range :
  assert property (@(posedge clk_i) disable iff (rst_i) in_range);
  a_train_le_commit :
  assert property (@(posedge clk_i) disable iff (rst_i) commit_rel >= 0);
  a_commit_le_fetch :
  assert property (@(posedge clk_i) disable iff (rst_i) commit_rel <= fetch_rel);
  a_fetch_le_prefetch :
  assert property (@(posedge clk_i) disable iff (rst_i) fetch_rel <= prefetch_rel);
  a_prefetch_le_bpu :
  assert property (@(posedge clk_i) disable iff (rst_i) prefetch_rel <= bpu_rel);
  a_bpu_within_depth :
  assert property (@(posedge clk_i) disable iff (rst_i) bpu_rel <= int'(FTQ_DEPTH));

  // an entry is freed only by a training step
  a_train_only_on_take :
  assert property (@(posedge clk_i) disable iff (rst_i)
      (tr_take && tr_valid) |=> train_ptr == ptr_inc(
      $past(train_ptr)
  ));
  a_train_holds :
  assert property (@(posedge clk_i) disable iff (rst_i)
      !(tr_take && tr_valid) |=> train_ptr == $past(
      train_ptr
  ));

  // writes into a full queue
  a_no_write_when_full :
  assert property (@(posedge clk_i) disable iff (rst_i) s0_wr |-> !full);
  a_no_accept_when_full :
  assert property (@(posedge clk_i) disable iff (rst_i) s0_accept |-> !full);

  // progress of commit and training
  a_commit_moves :
  assert property (@(posedge clk_i) disable iff (rst_i) flagged_at_commit |=> commit_ptr != $past(
      commit_ptr
  ));
  a_training_catches_up :
  assert property (@(posedge clk_i) disable iff (rst_i) quiet [* QUIET_BOUND] |-> !tr_valid);

  // training metadata
  a_train_meta_fresh :
  assert property (@(posedge clk_i) disable iff (rst_i) tr_valid |-> meta_read_ok);

  c_full :
  cover property (@(posedge clk_i) disable iff (rst_i) full);
  c_wrap :
  cover property (@(posedge clk_i) disable iff (rst_i) train_ptr[FTQ_IDX_W] && train_ptr[FTQ_IDX_W-1:0] == '0);
`endif

endmodule

bind nfe_ftq nfe_ftq_chk #(
    .FTQ_DEPTH(FTQ_DEPTH)
) u_ftq_chk (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .bpu_ptr(bpu_q),
    .prefetch_ptr(prefetch_q),
    .fetch_ptr(fetch_q),
    .commit_ptr(commit_q),
    .train_ptr(train_q),
    .s0_wr(bpu.s0_wr),
    .s0_accept(s0_accept),
    .full(full),
    .redirect_valid(redirect.valid),
    .redirect_idx(redirect.ftq_idx),
    .redirect_inclusive(redirect.inclusive),
    .cm_valid(ctrl.cm_valid),
    .cm_idx(ctrl.cm_idx),
    .cm_last(ctrl.cm_last),
    .tr_valid(ctrl.tr_valid),
    .tr_take(ctrl.tr_take && ctrl.tr_valid),
    .s1_wr(bpu.s1_wr),
    .s1_idx(bpu.s1_idx),
    .meta_re(u_meta.re_i),
    .meta_raddr(ftq_idx_t'(u_meta.raddr_i))
);
