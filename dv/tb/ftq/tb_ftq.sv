module tb_ftq
  import nfe_pkg::*;
#(
    parameter int unsigned DEPTH = 48,
    parameter int unsigned TAGE_TABLES = nfe_pkg::TAGE_TABLES
);

  localparam int unsigned MAX_DEPTH = 64;

  logic clk;
  logic rst;
  logic ev_full;

  nfe_redirect_if redirect_if ();
  nfe_bpu_ftq_if bpu_if ();
  nfe_ftq_fetch_if fetch_if ();
  nfe_ftq_rd_if rd_icache_if ();
  nfe_ftq_rd_if rd_align_if ();
  nfe_ftq_ctrl_if ctrl_if ();

  nfe_ftq #(
      .FTQ_DEPTH(DEPTH),
      .TAGE_TABLES(TAGE_TABLES)
  ) dut (
      .clk_i(clk),
      .rst_i(rst),
      .redirect(redirect_if.unit),
      .bpu(bpu_if.ftq),
      .fetch(fetch_if.ftq),
      .rd_icache(rd_icache_if.ftq),
      .rd_align(rd_align_if.ftq),
      .ctrl(ctrl_if.ftq),
      .ev_full_o(ev_full)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // random source
  longint unsigned rng;
  int unsigned seed;
  longint unsigned cycle;
  int unsigned cycles;
  int unsigned errors;

  function automatic longint unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng;
  endfunction

  function automatic int unsigned below(int unsigned n);
    return (n == 0) ? 0 : int'(rnd() % longint'(n));
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  function automatic vaddr_t rnd_addr();
    vaddr_t a;
    a = vaddr_t'(rnd());
    a[0] = 1'b0;
    return a;
  endfunction

  function automatic pred_t rnd_pred();
    logic [$bits(pred_t)-1:0] bits;
    bits = {rnd(), rnd(), rnd(), rnd()};
    return pred_t'(bits);
  endfunction

  // tables that are not built read as zeros from the FTQ, so the stimulus leaves them zero
  function automatic meta_t rnd_meta();
    logic [$bits(meta_t)-1:0] bits;
    meta_t meta;
    for (int word = 0; word < $bits(meta_t); word += 64) bits = {bits, rnd()};
    meta = meta_t'(bits);
    for (int t = int'(TAGE_TABLES); t < int'(TAGE_MAX_TABLES); t++) meta.tage[t] = '0;
    return meta;
  endfunction

  function automatic snap_t rnd_snap();
    logic [$bits(snap_t)-1:0] bits;
    snap_t snap;
    for (int word = 0; word < $bits(snap_t); word += 64) bits = {bits, rnd()};
    snap = snap_t'(bits);
    for (int t = int'(TAGE_TABLES); t < int'(TAGE_MAX_TABLES); t++) begin
      snap.hist.fold[t] = '0;
      snap.hist.drop[t] = '0;
    end
    return snap;
  endfunction

  // model pointers, as sequence numbers that never wrap
  longint unsigned bpu_ptr;
  longint unsigned prefetch_ptr;
  longint unsigned fetch_ptr;
  longint unsigned commit_ptr;
  longint unsigned train_ptr;

  // model entries
  vaddr_t entry_start[MAX_DEPTH];
  pred_t entry_pred[MAX_DEPTH];
  snap_t entry_snap[MAX_DEPTH];
  meta_t entry_meta[MAX_DEPTH];
  resolved_t entry_res[MAX_DEPTH];
  bit entry_meta_valid[MAX_DEPTH];
  bit entry_final[MAX_DEPTH];
  bit entry_repaired[MAX_DEPTH];
  bit entry_excluded[MAX_DEPTH];
  bit entry_empty[MAX_DEPTH];

  // bpu stub state
  bit s1_pending;
  longint unsigned s1_ptr;
  bit halted;
  longint unsigned halt_ptr;
  logic [OFF_W-1:0] halt_offset;
  bit idle_cycle;

  // knobs of the current phase
  int unsigned s0_percent;
  int unsigned s1_percent;
  int unsigned override_percent;
  int unsigned fetch_percent;
  int unsigned prefetch_percent;
  int unsigned commit_percent;
  int unsigned train_percent;
  int unsigned redirect_percent;
  bit draining;

  // stimulus of the current cycle
  bit do_redirect;
  longint unsigned named_ptr;
  bit do_s0;
  bit do_s1;
  bit do_override;
  bit do_ftake;
  bit do_pftake;
  bit do_trtake;
  longint unsigned read_ptr[2];
  bit read_live[2];

  // coverage
  int unsigned cov_cause[8];
  int unsigned cov_full;
  int unsigned cov_bypass;
  int unsigned cov_pf_bypass;
  int unsigned cov_clamp;
  int unsigned cov_trap_pass;
  int unsigned cov_flag_pass;
  int unsigned cov_younger_pass;
  int unsigned cov_train;
  int unsigned cov_empty;
  int unsigned cov_override;
  int unsigned cov_resets;
  int unsigned cov_wrap;

  function automatic int unsigned index_of(longint unsigned s);
    return int'(s % longint'(DEPTH));
  endfunction

  function automatic bit queue_full();
    return (bpu_ptr - train_ptr) == longint'(DEPTH);
  endfunction

  task automatic fail(string what, logic [511:0] expected, logic [511:0] seen);
    errors++;
    if (errors <= 5) begin
      $display("FAIL tb_ftq depth=%0d seed=%0d cycle=%0d %s expected=%0h seen=%0h", DEPTH, seed, cycle,
               what, expected, seen);
    end
  endtask

  // an entry's prediction after repair keeps the fields that the repair does not define
  function automatic bit pred_matches(int unsigned i, pred_t seen);
    pred_t expected;
    expected = entry_pred[i];
    if (seen.btb_hit !== expected.btb_hit) return 0;
    if (seen.slot !== expected.slot) return 0;
    if (seen.taken !== expected.taken) return 0;
    if (!entry_repaired[i] && seen.taken_slot !== expected.taken_slot) return 0;
    if (!entry_empty[i] && seen.end_off !== expected.end_off) return 0;
    if (!(entry_repaired[i] && entry_excluded[i]) && seen.target !== expected.target) return 0;
    return 1;
  endfunction

  task automatic model_reset();
    bpu_ptr = 0;
    prefetch_ptr = 0;
    fetch_ptr = 0;
    commit_ptr = 0;
    train_ptr = 0;
    s1_pending = 0;
    halted = 0;
    for (int i = 0; i < MAX_DEPTH; i++) begin
      entry_meta_valid[i] = 0;
      entry_final[i] = 0;
      entry_repaired[i] = 0;
      entry_excluded[i] = 0;
      entry_empty[i] = 0;
      entry_res[i] = '0;
    end
  endtask

  task automatic drive_idle();
    redirect_if.valid = 1'b0;
    redirect_if.cause = CAUSE_MISPREDICT;
    redirect_if.ftq_idx = '0;
    redirect_if.offset = '0;
    redirect_if.target = '0;
    redirect_if.flush_all = 1'b0;
    redirect_if.inclusive = 1'b0;
    redirect_if.kind = BR_NONE;
    redirect_if.taken = 1'b0;
    redirect_if.rvc = 1'b0;
    redirect_if.br_target = '0;
    redirect_if.sfence_vaddr = '0;
    redirect_if.sfence_asid = '0;
    redirect_if.sfence_rs1_zero = 1'b0;
    redirect_if.sfence_rs2_zero = 1'b0;
    redirect_if.halted = halted;
    bpu_if.s0_wr = 1'b0;
    bpu_if.s0_start = '0;
    bpu_if.s0_pred = '0;
    bpu_if.s0_snap = '0;
    bpu_if.s1_wr = 1'b0;
    bpu_if.s1_idx = '0;
    bpu_if.s1_pred = '0;
    bpu_if.s1_meta = '0;
    bpu_if.s1_override = 1'b0;
    fetch_if.f_take = 1'b0;
    fetch_if.pf_take = 1'b0;
    rd_icache_if.idx = '0;
    rd_align_if.idx = '0;
    ctrl_if.cm_valid = '0;
    ctrl_if.cm_idx = '0;
    ctrl_if.cm_last = '0;
    ctrl_if.tr_take = 1'b0;
    do_redirect = 0;
    do_s0 = 0;
    do_s1 = 0;
    do_override = 0;
    do_ftake = 0;
    do_pftake = 0;
    do_trtake = 0;
    read_live[0] = 0;
    read_live[1] = 0;
  endtask

  task automatic new_phase();
    s0_percent = 30 + below(71);
    s1_percent = 70 + below(31);
    override_percent = below(20);
    fetch_percent = 20 + below(81);
    prefetch_percent = below(101);
    commit_percent = chance(20) ? below(5) : 20 + below(81);
    train_percent = chance(15) ? below(10) : 40 + below(61);
    case (below(5))
      0: redirect_percent = 0;
      1: redirect_percent = 1;
      2: redirect_percent = 3;
      3: redirect_percent = 6;
      default: redirect_percent = 12;
    endcase
  endtask

  // redirect choice
  task automatic plan_redirect();
    longint unsigned candidates[$];
    int unsigned pick;
    redirect_cause_e cause;
    logic [OFF_W-1:0] offset;
    br_kind_e kind;
    logic taken;
    int unsigned i;

    if (halted) begin
      if (!chance(20)) return;
      // the halt ends with an interrupt that names the halted instruction again
      named_ptr = halt_ptr;
      cause = CAUSE_INTERRUPT;
      offset = halt_offset;
    end else begin
      if (draining || !chance(redirect_percent)) return;
      for (longint unsigned s = commit_ptr; s < fetch_ptr; s++) begin
        // a named micro-op was delivered, so s1 wrote its entry in an earlier cycle
        if (!entry_empty[index_of(s)] && entry_meta_valid[index_of(s)]) candidates.push_back(s);
      end
      cause = redirect_cause_e'(below(8));
      if (candidates.size() == 0) return;
      pick = below(candidates.size());
      named_ptr = candidates[pick];
      i = index_of(named_ptr);
      offset = (OFF_W)'(below(int'(entry_pred[i].end_off) + 1));
    end

    kind = BR_NONE;
    taken = 1'b0;
    if (cause == CAUSE_MISPREDICT || cause == CAUSE_PREDECODE) begin
      kind = br_kind_e'(below(7));
      if (kind == BR_COND) taken = chance(50);
      else if (kind != BR_NONE) taken = 1'b1;
    end

    do_redirect = 1;
    redirect_if.valid = 1'b1;
    redirect_if.cause = cause;
    redirect_if.ftq_idx = ftq_idx_t'(index_of(named_ptr));
    redirect_if.offset = offset;
    redirect_if.target = rnd_addr();
    redirect_if.flush_all = cause != CAUSE_PREDECODE;
    redirect_if.inclusive = !(cause inside {CAUSE_EXCEPTION, CAUSE_INTERRUPT, CAUSE_DEBUG_HALT});
    redirect_if.kind = kind;
    redirect_if.taken = taken;
    redirect_if.rvc = chance(50);
    redirect_if.br_target = rnd_addr();
    redirect_if.sfence_vaddr = rnd();
    redirect_if.sfence_asid = 16'(rnd());
    redirect_if.sfence_rs1_zero = chance(50);
    redirect_if.sfence_rs2_zero = chance(50);
  endtask

  // commit slots in program order, never past a redirect of this cycle
  task automatic plan_commits();
    longint unsigned c;
    longint unsigned limit;
    longint unsigned e;
    bit last;

    c = commit_ptr;
    limit = fetch_ptr;
    if (do_redirect) limit = named_ptr + 1;
    if (halted) limit = commit_ptr;
    // nothing commits before s1 has written its entry in an earlier cycle
    while (limit > c && !entry_meta_valid[index_of(limit - 1)]) limit--;

    for (int slot = 0; slot < COMMIT_W; slot++) begin
      if (draining) begin
        if (c >= limit) break;
        e = c;
        last = 1;
      end else begin
        if (!chance(commit_percent)) continue;
        if (c >= limit) break;
        e = c;
        if (chance(25)) e = c + below(int'((limit - c) > 3 ? 3 : (limit - c)));
        last = chance(40);
      end
      if (do_redirect && e == named_ptr) last = 0;
      ctrl_if.cm_valid[slot] = 1'b1;
      ctrl_if.cm_idx[slot] = ftq_idx_t'(index_of(e));
      ctrl_if.cm_last[slot] = last;
      if (last) c = e + 1;
      else if (e > c) c = e;
    end
  endtask

  task automatic plan_bpu();
    if (do_redirect || halted) return;

    if (s1_pending && (draining || chance(s1_percent))) begin
      do_s1 = 1;
      bpu_if.s1_wr = 1'b1;
      bpu_if.s1_idx = ftq_idx_t'(index_of(s1_ptr));
      bpu_if.s1_pred = rnd_pred();
      bpu_if.s1_meta = rnd_meta();
      if (!draining && chance(override_percent)) begin
        do_override = 1;
        bpu_if.s1_override = 1'b1;
      end
    end

    if (draining || do_override) return;
    if (s1_pending && !do_s1) return;
    if (queue_full() || !chance(s0_percent)) return;
    do_s0 = 1;
    bpu_if.s0_wr = 1'b1;
    bpu_if.s0_start = rnd_addr();
    bpu_if.s0_pred = rnd_pred();
    bpu_if.s0_snap = rnd_snap();
  endtask

  task automatic plan_reads();
    for (int port = 0; port < 2; port++) begin
      if (bpu_ptr > train_ptr) begin
        read_live[port] = 1;
        read_ptr[port] = train_ptr + below(int'(bpu_ptr - train_ptr));
        if (chance(50) && bpu_ptr > fetch_ptr) read_ptr[port] = bpu_ptr - 1;
      end
    end
    if (read_live[0]) rd_icache_if.idx = ftq_idx_t'(index_of(read_ptr[0]));
    if (read_live[1]) rd_align_if.idx = ftq_idx_t'(index_of(read_ptr[1]));
  endtask

  // outputs that depend on registered state and on this cycle's s0 and s1 inputs
  task automatic check_outputs();
    int unsigned i;
    bit exp_f_valid;
    bit exp_pf_valid;
    bit pf_bypass;
    bit exp_tr_valid;
    vaddr_t exp_f_start;

    if (bpu_if.s0_idx !== ftq_idx_t'(index_of(bpu_ptr))) fail("s0_idx", index_of(bpu_ptr), bpu_if.s0_idx);
    if (bpu_if.full !== queue_full()) fail("full", queue_full(), bpu_if.full);
    // the event leaves the debug halt to nfe_ctrl
    if (ev_full !== queue_full()) fail("ev_full_o", queue_full(), ev_full);
    if (queue_full()) cov_full++;

    // fetch pointer and s0 bypass
    if (!do_redirect) begin
      exp_f_valid = (fetch_ptr < bpu_ptr) || (fetch_ptr == bpu_ptr && do_s0);
      if (fetch_if.f_valid !== exp_f_valid) fail("f_valid", exp_f_valid, fetch_if.f_valid);
      if (exp_f_valid && fetch_if.f_valid === 1'b1) begin
        exp_f_start = (fetch_ptr == bpu_ptr) ? bpu_if.s0_start : entry_start[index_of(fetch_ptr)];
        if (fetch_if.f_idx !== ftq_idx_t'(index_of(fetch_ptr))) fail("f_idx", index_of(fetch_ptr), fetch_if.f_idx);
        if (fetch_if.f_start !== exp_f_start) fail("f_start", exp_f_start, fetch_if.f_start);
      end
    end

    // prefetch pointer, which may wait for the final prediction of its entry or see the s0 write early
    if (!do_redirect) begin
      exp_pf_valid = prefetch_ptr < bpu_ptr;
      pf_bypass = prefetch_ptr == bpu_ptr && do_s0;
      i = index_of(prefetch_ptr);
      if (fetch_if.pf_valid === 1'b1 && !exp_pf_valid && !pf_bypass) fail("pf_valid", exp_pf_valid, fetch_if.pf_valid);
      if (fetch_if.pf_valid !== 1'b1 && exp_pf_valid && entry_final[i]) fail("pf_valid", 1, fetch_if.pf_valid);
      if (fetch_if.pf_valid === 1'b1 && pf_bypass) begin
        cov_pf_bypass++;
        if (fetch_if.pf_idx !== ftq_idx_t'(i)) fail("pf_idx", i, fetch_if.pf_idx);
        if (fetch_if.pf_start !== bpu_if.s0_start) fail("pf_start", bpu_if.s0_start, fetch_if.pf_start);
        if (fetch_if.pf_pred !== bpu_if.s0_pred) fail("pf_pred", bpu_if.s0_pred, fetch_if.pf_pred);
      end
      if (fetch_if.pf_valid === 1'b1 && exp_pf_valid) begin
        if (fetch_if.pf_idx !== ftq_idx_t'(i)) fail("pf_idx", i, fetch_if.pf_idx);
        if (fetch_if.pf_start !== entry_start[i]) fail("pf_start", entry_start[i], fetch_if.pf_start);
        if (!pred_matches(i, fetch_if.pf_pred) && !(do_s1 && s1_ptr == prefetch_ptr && fetch_if.pf_pred === bpu_if.s1_pred))
          fail("pf_pred", entry_pred[i], fetch_if.pf_pred);
      end
    end

    // read ports
    for (int port = 0; port < 2; port++) begin
      vaddr_t seen_start;
      pred_t seen_pred;
      if (!read_live[port]) continue;
      i = index_of(read_ptr[port]);
      seen_start = (port == 0) ? rd_icache_if.start : rd_align_if.start;
      seen_pred = (port == 0) ? rd_icache_if.pred : rd_align_if.pred;
      if (seen_start !== entry_start[i]) fail(port == 0 ? "rd_icache.start" : "rd_align.start", entry_start[i], seen_start);
      if (!pred_matches(i, seen_pred) && !(do_s1 && s1_ptr == read_ptr[port] && seen_pred === bpu_if.s1_pred))
        fail(port == 0 ? "rd_icache.pred" : "rd_align.pred", entry_pred[i], seen_pred);
    end

    // repair view of the named entry
    if (do_redirect) begin
      i = index_of(named_ptr);
      if (bpu_if.repair_start !== entry_start[i]) fail("repair_start", entry_start[i], bpu_if.repair_start);
      if (!pred_matches(i, bpu_if.repair_pred)) fail("repair_pred", entry_pred[i], bpu_if.repair_pred);
      if (bpu_if.repair_snap !== entry_snap[i]) fail("repair_snap", entry_snap[i], bpu_if.repair_snap);
    end

    // training view
    exp_tr_valid = train_ptr < commit_ptr;
    if (ctrl_if.tr_valid !== exp_tr_valid) fail("tr_valid", exp_tr_valid, ctrl_if.tr_valid);
    if (exp_tr_valid && ctrl_if.tr_valid === 1'b1) begin
      ftq_entry_t seen;
      i = index_of(train_ptr);
      seen = ctrl_if.tr_entry;
      if (ctrl_if.tr_idx !== ftq_idx_t'(i)) fail("tr_idx", i, ctrl_if.tr_idx);
      if (seen.start !== entry_start[i]) fail("tr_entry.start", entry_start[i], seen.start);
      if (!pred_matches(i, seen.pred)) fail("tr_entry.pred", entry_pred[i], seen.pred);
      if (seen.snap !== entry_snap[i]) fail("tr_entry.snap", entry_snap[i], seen.snap);
      if (!entry_meta_valid[i]) fail("tr_entry before s1", 1, 0);
      else if (seen.meta !== entry_meta[i]) fail("tr_entry.meta", entry_meta[i], seen.meta);
      if (entry_res[i].v) begin
        if (seen.res !== entry_res[i]) fail("tr_entry.res", entry_res[i], seen.res);
      end else if (seen.res.v !== 1'b0) begin
        fail("tr_entry.res.v", 0, seen.res.v);
      end
    end
  endtask

  task automatic plan_takes();
    if (do_redirect) return;
    if ((fetch_ptr < bpu_ptr || (fetch_ptr == bpu_ptr && do_s0)) && fetch_if.f_valid === 1'b1 && (draining || chance(fetch_percent))) begin
      do_ftake = 1;
      fetch_if.f_take = 1'b1;
      if (fetch_ptr == bpu_ptr) cov_bypass++;
    end
    if ((prefetch_ptr < bpu_ptr || (prefetch_ptr == bpu_ptr && do_s0)) && fetch_if.pf_valid === 1'b1 && chance(prefetch_percent)) begin
      do_pftake = 1;
      fetch_if.pf_take = 1'b1;
    end
  endtask

  task automatic plan_training();
    if (train_ptr >= commit_ptr) return;
    if (!draining && !chance(train_percent)) return;
    do_trtake = 1;
    ctrl_if.tr_take = 1'b1;
  endtask

  // state update at the clock edge, in the order the unit rules give
  task automatic model_update();
    int unsigned i;

    if (do_s1) begin
      i = index_of(s1_ptr);
      entry_pred[i] = bpu_if.s1_pred;
      entry_meta[i] = bpu_if.s1_meta;
      entry_meta_valid[i] = 1;
      entry_final[i] = 1;
      s1_pending = 0;
      if (do_override) cov_override++;
    end

    if (do_s0) begin
      i = index_of(bpu_ptr);
      entry_start[i] = bpu_if.s0_start;
      entry_pred[i] = bpu_if.s0_pred;
      entry_snap[i] = bpu_if.s0_snap;
      entry_meta_valid[i] = 0;
      entry_final[i] = 0;
      entry_repaired[i] = 0;
      entry_excluded[i] = 0;
      entry_empty[i] = 0;
      entry_res[i] = '0;
      s1_pending = 1;
      s1_ptr = bpu_ptr;
      if (bpu_ptr >= longint'(DEPTH)) cov_wrap++;
      bpu_ptr++;
    end

    if (do_ftake) fetch_ptr++;
    if (do_pftake) prefetch_ptr++;
    if (prefetch_ptr < fetch_ptr) prefetch_ptr = fetch_ptr;

    for (int slot = 0; slot < COMMIT_W; slot++) begin
      longint unsigned e;
      if (!ctrl_if.cm_valid[slot]) continue;
      e = commit_ptr;
      while (index_of(e) != int'(ctrl_if.cm_idx[slot])) e++;
      if (ctrl_if.cm_last[slot]) begin
        commit_ptr = e + 1;
        cov_flag_pass++;
      end else if (e > commit_ptr) begin
        commit_ptr = e;
        cov_younger_pass++;
      end
    end

    if (do_trtake) begin
      train_ptr++;
      cov_train++;
    end

    if (do_redirect) begin
      resolved_t res;
      i = index_of(named_ptr);
      res = '{
          1'b1,
          redirect_if.offset,
          redirect_if.inclusive,
          redirect_if.kind,
          redirect_if.taken,
          redirect_if.rvc,
          redirect_if.target,
          redirect_if.br_target
      };
      entry_res[i] = res;
      entry_repaired[i] = 1;
      if (redirect_if.inclusive) begin
        int unsigned last_parcel;
        last_parcel = int'(redirect_if.offset) + (redirect_if.rvc ? 0 : 1);
        entry_pred[i].end_off = (OFF_W)'(last_parcel > 15 ? 15 : last_parcel);
        entry_pred[i].taken = redirect_if.kind != BR_NONE && redirect_if.taken;
        entry_pred[i].target = redirect_if.target;
        entry_excluded[i] = 0;
        entry_empty[i] = 0;
      end else begin
        if (redirect_if.offset == 0) begin
          entry_empty[i] = 1;
          cov_empty++;
        end else begin
          entry_pred[i].end_off = redirect_if.offset - 1'b1;
        end
        entry_pred[i].taken = 1'b0;
        entry_excluded[i] = 1;
        if (redirect_if.cause != CAUSE_DEBUG_HALT && named_ptr + 1 > commit_ptr) begin
          commit_ptr = named_ptr + 1;
          cov_trap_pass++;
        end
      end
      if (prefetch_ptr > named_ptr + 1) cov_clamp++;
      bpu_ptr = named_ptr + 1;
      if (fetch_ptr > bpu_ptr) fetch_ptr = bpu_ptr;
      if (prefetch_ptr > bpu_ptr) prefetch_ptr = bpu_ptr;
      s1_pending = 0;
      cov_cause[redirect_if.cause]++;
      if (redirect_if.cause == CAUSE_DEBUG_HALT) begin
        halted = 1;
        halt_ptr = named_ptr;
        halt_offset = redirect_if.offset;
      end else begin
        halted = 0;
      end
    end

    if (!(train_ptr <= commit_ptr && commit_ptr <= fetch_ptr && fetch_ptr <= prefetch_ptr && prefetch_ptr <= bpu_ptr && bpu_ptr - train_ptr <= longint'(DEPTH)))
      fail("model pointer order", 0, 1);
  endtask

  task automatic do_reset(int unsigned length);
    rst = 1'b1;
    drive_idle();
    repeat (length) @(posedge clk);
    #1;
    rst = 1'b0;
    model_reset();
    cov_resets++;
    idle_cycle = 1;
  endtask

  initial begin
    bit pass;
    longint unsigned drain_start;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    rng = 64'h9e37_79b9_7f4a_7c15 ^ (longint'(seed) * 64'hbf58_476d_1ce4_e5b9);
    if (rng == 0) rng = 1;
    errors = 0;
    cycle = 0;
    draining = 0;
    new_phase();
    drive_idle();
    do_reset(3);

    while (cycle < cycles + 4 * DEPTH + 200) begin
      @(negedge clk);
      cycle++;
      if (!draining && cycle >= cycles) draining = 1;
      if (!draining && cycle % 500 == 0) new_phase();

      // reset in mid-traffic
      if (!draining && chance(1) && below(40) == 0) begin
        do_reset(1 + below(3));
        continue;
      end

      drive_idle();
      if (idle_cycle) begin
        // nothing is presented in the first cycle after reset
        idle_cycle = 0;
        #1;
        check_outputs();
        if (fetch_if.pf_valid !== 1'b0) fail("pf_valid after reset", 0, fetch_if.pf_valid);
        continue;
      end

      plan_redirect();
      plan_commits();
      plan_bpu();
      plan_reads();
      plan_training();
      #1;
      check_outputs();
      plan_takes();
      #1;
      @(posedge clk);
      model_update();
      if (errors > 20) break;
    end

    // every entry trained and freed
    @(negedge clk);
    drive_idle();
    #1;
    if (train_ptr != bpu_ptr) fail("drain incomplete in model", bpu_ptr, train_ptr);
    if (ctrl_if.tr_valid !== 1'b0) fail("tr_valid after drain", 0, ctrl_if.tr_valid);
    if (bpu_if.full !== 1'b0) fail("full after drain", 0, bpu_if.full);
    if (fetch_if.f_valid !== 1'b0) fail("f_valid after drain", 0, fetch_if.f_valid);

    // every case reached
    for (int c = 0; c < 8; c++) begin
      if (cov_cause[c] == 0) fail($sformatf("cover redirect cause %0d", c), 1, 0);
    end
    if (cov_full == 0) fail("cover full", 1, 0);
    if (cov_bypass == 0) fail("cover fetch bypass", 1, 0);
    if (cov_clamp == 0) fail("cover prefetch clamped by redirect", 1, 0);
    if (cov_trap_pass == 0) fail("cover trap passes commit", 1, 0);
    if (cov_younger_pass == 0) fail("cover younger commit passes", 1, 0);
    if (cov_flag_pass == 0) fail("cover flagged commit passes", 1, 0);
    if (cov_empty == 0) fail("cover emptied entry", 1, 0);
    if (cov_override == 0) fail("cover s1 override", 1, 0);
    if (cov_wrap == 0) fail("cover pointer wrap", 1, 0);

    pass = errors == 0;
    $display("%s tb_ftq depth=%0d seed=%0d cycles=%0d trained=%0d redirects=%0d full_cycles=%0d prefetch_bypass=%0d resets=%0d errors=%0d",
             pass ? "PASS" : "FAIL", DEPTH, seed, cycle, cov_train,
             cov_cause[0] + cov_cause[1] + cov_cause[2] + cov_cause[3] + cov_cause[4] + cov_cause[5] + cov_cause[6] + cov_cause[7],
             cov_full, cov_pf_bypass, cov_resets, errors);
    if (!pass) $fatal(1, "tb_ftq failed");
    $finish;
  end

endmodule
