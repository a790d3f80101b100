module nfe_bpu_tb;
  import nfe_pkg::*;

  localparam int unsigned DEPTH = 48;

  typedef struct {
    int unsigned cycle;
    logic s0_wr;
    vaddr_t s0_start;
    pred_t s0_pred;
    snap_t s0_snap;
    logic [GHIST_BUF-1:0] s0_ghist;
    ftq_idx_t s0_idx;
    logic s1_wr;
    ftq_idx_t s1_idx;
    pred_t s1_pred;
    meta_t s1_meta;
    logic s1_override;
  } sample_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic ev_override;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  sample_t trace[$];

  nfe_csr_if csr ();
  nfe_redirect_if redirect ();
  nfe_bpu_ftq_if ftq ();
  nfe_train_if train ();
  nfe_train_if train_out ();
  logic train_take = 1'b0;
  ftq_entry_t train_entry;

  nfe_bpu #(
      .FTQ_DEPTH  (DEPTH),
      .TAGE_TABLES(6)
  ) dut (
      .clk_i(clk),
      .rst_i(rst),
      .csr(csr.unit),
      .redirect(redirect.unit),
      .ftq(ftq.bpu),
      .train(train.bpu),
      .ev_override_o(ev_override)
  );

  // commit-time training, checked on its own interface
  nfe_ctrl_train #(
      .TAGE_TABLES(6)
  ) u_train (
      .clk_i  (clk),
      .rst_i  (rst),
      .take_i (train_take),
      .entry_i(train_entry),
      .train  (train_out.ctrl)
  );

  always #5 clk = ~clk;

  // ftq stub
  ftq_idx_t wr_ptr;
  vaddr_t entry_start[DEPTH];
  snap_t entry_snap[DEPTH];
  pred_t entry_pred[DEPTH];
  logic full_force = 1'b0;
  logic repair_force = 1'b0;
  vaddr_t force_start;
  snap_t force_snap;
  pred_t force_pred;

  assign ftq.s0_idx = wr_ptr;
  assign ftq.full = full_force;
  assign ftq.repair_start = repair_force ? force_start : entry_start[redirect.ftq_idx];
  assign ftq.repair_snap = repair_force ? force_snap : entry_snap[redirect.ftq_idx];
  assign ftq.repair_pred = repair_force ? force_pred : entry_pred[redirect.ftq_idx];

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr <= '0;
    end else if (redirect.valid) begin
      wr_ptr <= ftq_idx_t'((redirect.ftq_idx + 1) % DEPTH);
    end else if (ftq.s0_wr) begin
      wr_ptr <= ftq_idx_t'((wr_ptr + 1) % DEPTH);
    end
    if (!rst && ftq.s0_wr) begin
      entry_start[wr_ptr] <= ftq.s0_start;
      entry_snap[wr_ptr]  <= ftq.s0_snap;
      entry_pred[wr_ptr]  <= ftq.s0_pred;
    end
    if (!rst && ftq.s1_wr) begin
      entry_pred[ftq.s1_idx] <= ftq.s1_pred;
    end
  end

  // a stalled s0 leaves the wait loops below spinning, so the run ends at a cycle limit
  localparam int unsigned CYCLE_LIMIT = 10000;

  always @(posedge clk) begin
    if (cycle == CYCLE_LIMIT) begin
      $display("FAIL watchdog: no end after %0d cycles", CYCLE_LIMIT);
      $fatal(1, "nfe_bpu_tb failed");
    end
  end

  // trace of every cycle
  always @(posedge clk) begin
    if (!rst) begin
      trace.push_back('{cycle: cycle, s0_wr: ftq.s0_wr, s0_start: ftq.s0_start,
                      s0_pred: ftq.s0_pred, s0_snap: ftq.s0_snap, s0_ghist: ftq.s0_ghist,
                      s0_idx: ftq.s0_idx, s1_wr: ftq.s1_wr, s1_idx: ftq.s1_idx,
                      s1_pred: ftq.s1_pred, s1_meta: ftq.s1_meta, s1_override: ftq.s1_override});
    end
    cycle <= cycle + 1;
  end

  // stimulus helpers, all driven at the falling edge
  task automatic idle_inputs();
    redirect.valid = 1'b0;
    redirect.cause = CAUSE_MISPREDICT;
    redirect.ftq_idx = '0;
    redirect.offset = '0;
    redirect.target = '0;
    redirect.flush_all = 1'b0;
    redirect.inclusive = 1'b0;
    redirect.kind = BR_NONE;
    redirect.taken = 1'b0;
    redirect.rvc = 1'b0;
    redirect.br_target = '0;
    redirect.sfence_vaddr = '0;
    redirect.sfence_asid = '0;
    redirect.sfence_rs1_zero = 1'b0;
    redirect.sfence_rs2_zero = 1'b0;
    redirect.halted = 1'b0;
    train.btb_we = 1'b0;
    train.btb_set = '0;
    train.btb_way = '0;
    train.btb_entry = '0;
    train.bim_we = '0;
    train.bim_idx = '0;
    train.bim_ctr = '0;
    train.tage_we = '0;
    train.tage_idx = '0;
    train.tage_entry = '0;
    train.ind_we = 1'b0;
    train.ind_idx = '0;
    train.ind_entry = '0;
  endtask

  function automatic snap_t snap_of(int unsigned ptr, vaddr_t top);
    snap_t snap;
    snap = '0;
    snap.ras_ptr = RAS_PTR_W'(ptr);
    snap.ras_top = top;
    return snap;
  endfunction

  // one tagged-table write for slot 0 of a block, prediction held off by a full FTQ
  task automatic tage_write(int unsigned table_nr, logic [TAGE_IDX_W-1:0] idx,
                            logic [TAGE_TAG_W-1:0] tag, int unsigned ctr);
    full_force = 1'b1;
    train.tage_we = '0;
    train.tage_we[table_nr][0] = 1'b1;
    train.tage_idx[table_nr] = idx;
    train.tage_entry[table_nr][0] = '{tag: tag, ctr: TAGE_CTR_W'(ctr), u: '0};
    train.bim_idx = BIM_IDX_W'(idx[1:0]);
    step();
    train.tage_we = '0;
    full_force = 1'b0;
  endtask

  task automatic step(int unsigned n = 1);
    repeat (n) @(negedge clk);
  endtask

  function automatic btb_slot_t slot_of(logic v, br_kind_e kind, int unsigned end_off,
                                        vaddr_t target);
    btb_slot_t slot;
    slot.v = v;
    slot.kind = kind;
    slot.end_off = OFF_W'(end_off);
    slot.target = target;
    return slot;
  endfunction

  function automatic btb_entry_t entry_of(vaddr_t start, int unsigned ft, btb_slot_t slot0,
                                          btb_slot_t slot1);
    btb_entry_t entry;
    entry.tag = btb_tag(start);
    entry.ft = (OFF_W + 1)'(ft);
    entry.slot[0] = slot0;
    entry.slot[1] = slot1;
    return entry;
  endfunction

  // one training cycle with prediction held off by a full FTQ
  task automatic train_write(vaddr_t start, int unsigned way, btb_entry_t entry, logic [1:0] bim_we,
                             logic [1:0] ctr0, logic [1:0] ctr1);
    full_force = 1'b1;
    train.btb_we = 1'b1;
    train.btb_set = btb_set(start);
    train.btb_way = 2'(way);
    train.btb_entry = entry;
    train.bim_we = bim_we;
    train.bim_idx = bim_index(start);
    train.bim_ctr[0] = ctr0;
    train.bim_ctr[1] = ctr1;
    step();
    train.btb_we = 1'b0;
    train.bim_we = '0;
    full_force   = 1'b0;
  endtask

  task automatic send_redirect(redirect_cause_e cause, vaddr_t target, ftq_idx_t idx = '0,
                               logic inclusive = 1'b0, br_kind_e kind = BR_NONE,
                               int unsigned offset = 0, logic rvc = 1'b0);
    redirect.valid = 1'b1;
    redirect.cause = cause;
    redirect.target = target;
    redirect.ftq_idx = idx;
    redirect.inclusive = inclusive;
    redirect.kind = kind;
    redirect.offset = OFF_W'(offset);
    redirect.rvc = rvc;
    step();
    redirect.valid = 1'b0;
    redirect.inclusive = 1'b0;
    redirect.kind = BR_NONE;
    repair_force = 1'b0;
  endtask

  // trace queries
  function automatic ftq_idx_t last_written();
    for (int i = trace.size() - 1; i >= 0; i--) begin
      if (trace[i].s0_wr) return trace[i].s0_idx;
    end
    return '0;
  endfunction

  function automatic int find_s0(vaddr_t start, int from);
    for (int i = from; i < trace.size(); i++) begin
      if (trace[i].s0_wr && trace[i].s0_start == start) return i;
    end
    return -1;
  endfunction

  function automatic int find_s1(ftq_idx_t idx, int from);
    for (int i = from; i < trace.size(); i++) begin
      if (trace[i].s1_wr && trace[i].s1_idx == idx) return i;
    end
    return -1;
  endfunction

  task automatic check(logic ok, string what);
    if (!ok) begin
      errors++;
      $display("FAIL %s", what);
    end else begin
      $display("ok   %s", what);
    end
  endtask

  // s0 writes of a list of starts in consecutive cycles, from a position in the trace
  task automatic expect_chain(vaddr_t starts[$], int from, output int first, input string what);
    int at;
    at = find_s0(starts[0], from);
    first = at;
    check(at >= 0, $sformatf("%s: first block %h written", what, starts[0]));
    if (at < 0) return;
    for (int i = 1; i < starts.size(); i++) begin
      check(at + i < trace.size() && trace[at+i].s0_wr && trace[at+i].s0_start == starts[i],
            $sformatf("%s: block %h written in the next cycle", what, starts[i]));
    end
  endtask

  task automatic expect_s1(int s0_at, logic hit, logic taken, logic taken_slot,
                           int unsigned end_off, vaddr_t target, logic override, string what);
    int at;
    at = find_s1(trace[s0_at].s0_idx, s0_at + 1);
    check(at == s0_at + 1, $sformatf("%s: final prediction one cycle after s0", what));
    if (at != s0_at + 1) return;
    check(
        trace[at].s1_pred.btb_hit == hit && trace[at].s1_pred.taken == taken
          && trace[at].s1_pred.taken_slot == taken_slot
          && trace[at].s1_pred.end_off == OFF_W'(end_off) && trace[at].s1_pred.target == target,
        $sformatf(
        "%s: hit %0d taken %0d slot %0d end %0d target %h",
        what,
        hit,
        taken,
        taken_slot,
        end_off,
        target
        ));
    check(trace[at].s1_override == override, $sformatf("%s: override %0d", what, override));
  endtask

  // redirect that restores a captured snapshot with the given predicted slots
  task automatic forced_redirect(snap_t snap, pred_t pred, vaddr_t target, br_kind_e kind,
                                 int unsigned offset, logic taken, logic inclusive);
    force_start = 41'h7000;
    force_snap = snap;
    force_pred = pred;
    repair_force = 1'b1;
    redirect.taken = taken;
    send_redirect(CAUSE_MISPREDICT, target, 6'd40, inclusive, kind, offset, 1'b0);
    redirect.taken = 1'b0;
  endtask

  function automatic logic ghist_bit(logic [GHIST_BUF-1:0] ghist, logic [GHIST_PTR_W-1:0] ptr,
                                     int unsigned age);
    return ghist[GHIST_PTR_W'(ptr-GHIST_PTR_W'(age))];
  endfunction

  // a block at 5000 whose slot 0 is a cond branch ending at parcel 3, predicted taken,
  // with every tagged entry invalid
  function automatic ftq_entry_t cond_block();
    ftq_entry_t entry;
    entry = '0;
    entry.start = 41'h5000;
    entry.pred.btb_hit = 1'b1;
    entry.pred.taken = 1'b1;
    entry.pred.end_off = 4'd3;
    entry.pred.target = 41'h5400;
    entry.pred.slot[0] = slot_of(1'b1, BR_COND, 3, 41'h5400);
    entry.meta.entry = entry_of(41'h5000, 16, entry.pred.slot[0], '0);
    entry.meta.set_valid = 4'b0001;
    entry.meta.bim_ctr[0] = 2'd1;
    for (int t = 0; t < 6; t++) begin
      entry.meta.tage[t].idx = TAGE_IDX_W'(9'h10 + 9'h20 * t);
      entry.meta.tage[t].tag = TAGE_TAG_W'(9'h31 + 9'h11 * t);
    end
    entry.meta.ind.idx = 9'h0c4;
    entry.meta.ind.tag = 9'h1a5;
    return entry;
  endfunction

  function automatic tage_read_t table_read(ftq_entry_t entry, int unsigned t, logic hit,
                                            int unsigned ctr, int unsigned u);
    tage_read_t value;
    value.v   = 1'b1;
    value.tag = hit ? entry.meta.tage[t].tag : ~entry.meta.tage[t].tag;
    value.ctr = TAGE_CTR_W'(ctr);
    value.u   = TAGE_U_W'(u);
    return value;
  endfunction

  function automatic ftq_entry_t named_cond(ftq_entry_t entry, logic taken);
    entry.res.v = 1'b1;
    entry.res.offset = 4'd2;
    entry.res.inclusive = 1'b1;
    entry.res.kind = BR_COND;
    entry.res.taken = taken;
    entry.res.rvc = 1'b0;
    entry.res.br_target = 41'h5400;
    entry.pred.end_off = 4'd3;
    return entry;
  endfunction

  // one training step, then the writes two cycles later against the expected ones
  task automatic expect_train(ftq_entry_t entry, logic [TAGE_MAX_TABLES-1:0][BTB_SLOTS-1:0] we,
                              tage_entry_t [TAGE_MAX_TABLES-1:0][BTB_SLOTS-1:0] data, string what);
    logic ok;
    train_entry = entry;
    train_take  = 1'b1;
    step();
    train_take = 1'b0;
    check(train_out.tage_we == '0, $sformatf("%s: nothing written one cycle after the step", what));
    step();
    ok = train_out.tage_we == we;
    for (int t = 0; t < TAGE_MAX_TABLES; t++) begin
      for (int slot = 0; slot < BTB_SLOTS; slot++) begin
        if (we[t][slot]) begin
          ok &= train_out.tage_entry[t][slot] == data[t][slot]
              && train_out.tage_idx[t] == entry.meta.tage[t].idx;
        end
      end
    end
    check(ok, $sformatf("%s: tagged writes %h", what, train_out.tage_we));
    step();
    check(train_out.tage_we == '0, $sformatf("%s: one write cycle", what));
  endtask

  task automatic tage_training();
    ftq_entry_t entry;
    logic [TAGE_MAX_TABLES-1:0][BTB_SLOTS-1:0] we;
    tage_entry_t [TAGE_MAX_TABLES-1:0][BTB_SLOTS-1:0] data;

    // provider right and the alternate wrong: counter and useful count up
    entry = cond_block();
    entry.meta.tage[3].slot[0] = table_read(entry, 3, 1'b1, 5, 1);
    entry.meta.tage[1].slot[0] = table_read(entry, 1, 1'b1, 2, 0);
    we = '0;
    data = '0;
    we[3][0] = 1'b1;
    data[3][0] = '{tag: entry.meta.tage[3].tag, ctr: 3'd6, u: 2'd2};
    expect_train(entry, we, data, "train provider right");

    // provider wrong: counter and useful count down, allocation in the free table 5
    entry.meta.tage[4].slot[0] = table_read(entry, 4, 1'b0, 6, 2);
    entry = named_cond(entry, 1'b0);
    we = '0;
    data = '0;
    we[3][0] = 1'b1;
    data[3][0] = '{tag: entry.meta.tage[3].tag, ctr: 3'd4, u: 2'd0};
    we[5][0] = 1'b1;
    data[5][0] = '{tag: entry.meta.tage[5].tag, ctr: 3'd3, u: 2'd0};
    expect_train(entry, we, data, "train allocation above the provider");

    // no free table above the provider: useful counts of both candidates drop
    entry.meta.tage[5].slot[0] = table_read(entry, 5, 1'b0, 2, 1);
    we = '0;
    data = '0;
    we[3][0] = 1'b1;
    data[3][0] = '{tag: entry.meta.tage[3].tag, ctr: 3'd4, u: 2'd0};
    we[4][0] = 1'b1;
    data[4][0] = '{tag: ~entry.meta.tage[4].tag, ctr: 3'd6, u: 2'd1};
    we[5][0] = 1'b1;
    data[5][0] = '{tag: ~entry.meta.tage[5].tag, ctr: 3'd2, u: 2'd0};
    expect_train(entry, we, data, "train failed allocation decrements");

    // provider with useful 0 also trains the alternate, same predictions leave u alone
    entry = cond_block();
    entry.meta.tage[2].slot[0] = table_read(entry, 2, 1'b1, 4, 0);
    entry.meta.tage[0].slot[0] = table_read(entry, 0, 1'b1, 4, 3);
    we = '0;
    data = '0;
    we[2][0] = 1'b1;
    data[2][0] = '{tag: entry.meta.tage[2].tag, ctr: 3'd5, u: 2'd0};
    we[0][0] = 1'b1;
    data[0][0] = '{tag: entry.meta.tage[0].tag, ctr: 3'd5, u: 2'd3};
    expect_train(entry, we, data, "train alternate beside a new provider");

    // saturated and right: nothing changes, nothing is written
    entry = cond_block();
    entry.meta.tage[1].slot[0] = table_read(entry, 1, 1'b1, 7, 3);
    entry.meta.bim_ctr[0] = 2'd0;
    we = '0;
    data = '0;
    expect_train(entry, we, data, "train unchanged entry not written");

    // no provider and mispredicted: the lowest free table takes the branch, although the
    // redirect has set the taken bit of the entry
    entry = named_cond(cond_block(), 1'b1);
    entry.meta.tage[0].slot[0] = table_read(entry, 0, 1'b0, 1, 1);
    we = '0;
    data = '0;
    we[1][0] = 1'b1;
    data[1][0] = '{tag: entry.meta.tage[1].tag, ctr: 3'd4, u: 2'd0};
    expect_train(entry, we, data, "train allocation without a provider");

    // indirect: a named ind writes tag and target unless the entry already holds them
    entry = cond_block();
    entry.res.v = 1'b1;
    entry.res.offset = 4'd5;
    entry.res.inclusive = 1'b1;
    entry.res.kind = BR_IND;
    entry.res.taken = 1'b1;
    entry.res.rvc = 1'b1;
    entry.res.br_target = 41'habc0;
    train_entry = entry;
    train_take = 1'b1;
    step();
    train_take = 1'b0;
    step();
    check(train_out.ind_we && train_out.ind_idx == 9'h0c4 && train_out.ind_entry ==
          '{tag: 9'h1a5, target: 41'habc0},
          "train indirect: tag and target written at the recorded index");
    entry.meta.ind.v = 1'b1;
    entry.meta.ind.entry = '{tag: 9'h1a5, target: 41'habc0};
    train_entry = entry;
    train_take = 1'b1;
    step();
    train_take = 1'b0;
    step();
    check(!train_out.ind_we, "train indirect: an entry that holds the target is not written");
  endtask

  task automatic expect_snap(int at, int unsigned ptr, vaddr_t top, string what);
    check(
        at >= 0 && trace[at].s0_snap.ras_ptr == RAS_PTR_W'(ptr) && trace[at].s0_snap.ras_top == top,
        $sformatf("%s: snapshot ptr %0d top %h", what, ptr, top));
  endtask

  initial begin
    int mark;
    int at;
    int first;
    vaddr_t chain[$];
    btb_entry_t jump_1040;
    btb_entry_t call_2000;
    btb_entry_t ret_3000;
    btb_entry_t ft_a000;
    btb_entry_t jump_9040;
    btb_entry_t cond_b000;
    btb_entry_t ind_c000;
    snap_t snap_k;
    pred_t pred_k;
    logic [GHIST_BUF-1:0] ghist_k;
    logic [TAGE_MAX_TABLES-1:0][TAGE_IDX_W-1:0] idx_b000;
    logic [TAGE_MAX_TABLES-1:0][TAGE_TAG_W-1:0] tag_b000;
    logic meta_ok;

    idle_inputs();
    csr.enable = 1'b0;
    csr.boot_addr = 64'h1000;
    csr.satp = '0;
    csr.priv = PRIV_M;
    csr.pmpcfg = '0;
    csr.pmpaddr = '0;
    step(3);
    rst = 1'b0;
    step(2);
    csr.enable = 1'b1;
    step(8);

    // sequential blocks from the boot address
    mark  = 0;
    chain = '{41'h1000, 41'h1020, 41'h1040, 41'h1060, 41'h1080};
    expect_chain(chain, mark, first, "sequential");
    expect_s1(first, 1'b0, 1'b0, 1'b0, 15, 41'h1020, 1'b0, "sequential 1000");
    expect_snap(first, 0, 41'h0, "sequential 1000");
    check(trace[first].s0_pred.end_off == 4'd15 && trace[first].s0_pred.target == 41'h1020,
          "sequential 1000: s0 prediction end 15 target 1020");

    // block limit at a page end
    full_force = 1'b1;
    step(2);
    mark = trace.size();
    send_redirect(CAUSE_EXCEPTION, 41'h1ff8, last_written());
    full_force = 1'b0;
    step(6);
    chain = '{41'h1ff8, 41'h2000, 41'h2020};
    expect_chain(chain, mark, first, "page end");
    expect_s1(first, 1'b0, 1'b0, 1'b0, 3, 41'h2000, 1'b0, "page end 1ff8");
    check(trace[first].s0_pred.end_off == 4'd3, "page end 1ff8: s0 prediction end 3");
    check(first == mark + 1, "redirect: s0 writes the target in the cycle after the redirect");

    // a training set or index without its write enable takes no bank
    train.btb_set = btb_set(41'he040);
    train.ind_idx = IND_IDX_W'(3);
    mark = trace.size();
    send_redirect(CAUSE_MISPREDICT, 41'he000, last_written());
    step(6);
    chain = '{41'he000, 41'he020, 41'he040, 41'he060, 41'he080};
    expect_chain(chain, mark, first, "set and index without write");
    check(first == mark + 1, "set and index without write: e000 written after the redirect");
    idle_inputs();

    // training write, then a taken jump with one override bubble
    jump_1040 = entry_of(41'h1040, 16, '0, slot_of(1'b1, BR_JUMP, 5, 41'h1800));
    train_write(41'h1040, 0, jump_1040, 2'b00, 2'd0, 2'd0);
    mark = trace.size();
    send_redirect(CAUSE_MISPREDICT, 41'h1000, last_written());
    step(10);
    chain = '{41'h1000, 41'h1020, 41'h1040};
    expect_chain(chain, mark, first, "btb jump");
    expect_s1(first + 2, 1'b1, 1'b1, 1'b1, 5, 41'h1800, 1'b1, "btb jump 1040");
    at = find_s0(41'h1800, first + 2);
    check(at == first + 4, "btb jump 1040: one bubble before 1800");
    check(at > 0 && !trace[first+3].s0_wr, "btb jump 1040: override discards the s0 block");
    check(
        trace[first+3].s1_meta.hit_way == 2'd0 && trace[first+3].s1_meta.set_valid == 4'b0001
          && trace[first+3].s1_meta.entry == jump_1040 && trace[first+3].s1_meta.bim_ctr == '0,
        "btb jump 1040: metadata way 0, set valid 0001, entry read, counters 0");
    check(
        trace[first+3].s1_pred.slot[1].v && !trace[first+3].s1_pred.slot[0].v
          && trace[first+3].s1_pred.slot[1].target == 41'h1800,
        "btb jump 1040: slot 1 active, slot 0 reported invalid");

    // micro-btb hit on the next visit, no bubble
    mark = trace.size();
    send_redirect(CAUSE_MISPREDICT, 41'h1000, last_written());
    step(10);
    chain = '{41'h1000, 41'h1020, 41'h1040, 41'h1800, 41'h1820};
    expect_chain(chain, mark, first, "ubtb jump");
    expect_s1(first + 2, 1'b1, 1'b1, 1'b1, 5, 41'h1800, 1'b0, "ubtb jump 1040");
    check(
        trace[first+2].s0_pred.taken && trace[first+2].s0_pred.target == 41'h1800
          && trace[first+2].s0_pred.end_off == 4'd5,
        "ubtb jump 1040: s0 prediction taken to 1800");

    // call and return through the stack, one not-taken cond slot before the call
    call_2000 = entry_of(41'h2000, 16, slot_of(1'b1, BR_COND, 1, 41'h2100),
                         slot_of(1'b1, BR_CALL, 3, 41'h3000));
    ret_3000 = entry_of(41'h3000, 16, '0, slot_of(1'b1, BR_RET, 0, 41'h0));
    train_write(41'h2000, 1, call_2000, 2'b01, 2'd1, 2'd0);
    train_write(41'h3000, 2, ret_3000, 2'b00, 2'd0, 2'd0);
    mark = trace.size();
    send_redirect(CAUSE_MISPREDICT, 41'h2000, last_written());
    step(10);
    chain = '{41'h2000};
    expect_chain(chain, mark, first, "call");
    expect_s1(first, 1'b1, 1'b1, 1'b1, 3, 41'h3000, 1'b1, "call 2000");
    expect_snap(first, 0, 41'h0, "call 2000");
    check(
        trace[first+1].s1_meta.hit_way == 2'd1 && trace[first+1].s1_meta.set_valid == 4'b0010
          && trace[first+1].s1_meta.bim_ctr[0] == 2'd1 && trace[first+1].s1_meta.bim_ctr[1] == 2'd0,
        "call 2000: way 1, set valid 0010, cond counter 1");
    check(trace[first+1].s1_pred.slot[0].v && trace[first+1].s1_pred.slot[1].v,
          "call 2000: both slots active");
    at = find_s0(41'h3000, first);
    check(at == first + 2, "call 2000: target written after one bubble");
    expect_snap(at, 1, 41'h2008, "ret 3000");
    expect_s1(at, 1'b1, 1'b1, 1'b1, 0, 41'h2008, 1'b1, "ret 3000");
    at = find_s0(41'h2008, at);
    check(at == first + 4, "ret 3000: return address written after one bubble");
    expect_snap(at, 0, 41'h0, "after ret");
    expect_s1(at, 1'b0, 1'b0, 1'b0, 15, 41'h2028, 1'b0, "after ret 2008");

    // second visit through the micro-btb, snapshots bypass the s1 update
    mark = trace.size();
    send_redirect(CAUSE_MISPREDICT, 41'h2000, last_written());
    step(10);
    chain = '{41'h2000, 41'h3000, 41'h2008, 41'h2028};
    expect_chain(chain, mark, first, "ubtb call and ret");
    expect_snap(first, 0, 41'h0, "ubtb call 2000");
    expect_snap(first + 1, 1, 41'h2008, "ubtb ret 3000");
    expect_snap(first + 2, 0, 41'h0, "ubtb after ret 2008");
    expect_s1(first, 1'b1, 1'b1, 1'b1, 3, 41'h3000, 1'b0, "ubtb call 2000");
    expect_s1(first + 1, 1'b1, 1'b1, 1'b1, 0, 41'h2008, 1'b0, "ubtb ret 3000");
    check(
        trace[first+1].s1_pred.hist_cnt == 2'd1 && !trace[first+1].s1_pred.hist_taken
          && trace[first+1].s0_snap.hist.ptr == trace[first].s0_snap.hist.ptr + 1'b1
          && !ghist_bit(
        trace[first+1].s0_ghist, trace[first+1].s0_snap.hist.ptr, 0),
        "ubtb call 2000: the not-taken cond slot shifts one 0 through the micro-BTB");

    // not-taken fall-through point inside the block
    ft_a000 = entry_of(41'ha000, 6, '0, '0);
    train_write(41'ha000, 0, ft_a000, 2'b00, 2'd0, 2'd0);
    mark = trace.size();
    send_redirect(CAUSE_MISPREDICT, 41'ha000, last_written());
    step(8);
    chain = '{41'ha000};
    expect_chain(chain, mark, first, "fall-through");
    expect_s1(first, 1'b1, 1'b0, 1'b0, 5, 41'ha00c, 1'b1, "fall-through a000");
    check(find_s0(41'ha00c, first) == first + 2, "fall-through a000: a00c after one bubble");
    expect_s1(first + 2, 1'b0, 1'b0, 1'b0, 15, 41'ha02c, 1'b0, "fall-through a00c");

    // repair: include call pushes, include ret pops, exclude restores only
    force_start = 41'h4000;
    force_snap = snap_of(7, 41'h5550);
    force_snap.hist = trace[trace.size()-1].s0_snap.hist;
    force_pred = '0;
    repair_force = 1'b1;
    mark = trace.size();
    send_redirect(CAUSE_MISPREDICT, 41'h8000, 6'd5, 1'b1, BR_CALL, 2, 1'b0);
    step(3);
    at = find_s0(41'h8000, mark);
    check(at == mark + 1, "repair call: target written in the next cycle");
    expect_snap(at, 8, 41'h4008, "repair call");

    force_start = 41'h4400;
    force_snap = snap_of(2, 41'h6660);
    force_snap.hist = trace[trace.size()-1].s0_snap.hist;
    repair_force = 1'b1;
    mark = trace.size();
    send_redirect(CAUSE_MISPREDICT, 41'h8000, 6'd6, 1'b1, BR_RET, 4, 1'b1);
    step(3);
    at = find_s0(41'h8000, mark);
    expect_snap(at, 1, 41'h2008, "repair ret");

    force_start = 41'h4800;
    force_snap = snap_of(9, 41'h7770);
    force_snap.hist = trace[trace.size()-1].s0_snap.hist;
    repair_force = 1'b1;
    mark = trace.size();
    send_redirect(CAUSE_EXCEPTION, 41'h8000, 6'd7, 1'b0, BR_CALL, 0, 1'b0);
    step(3);
    at = find_s0(41'h8000, mark);
    expect_snap(at, 9, 41'h7770, "repair exclude");

    force_start = 41'h4c00;
    force_snap = snap_of(31, 41'h7700);
    force_snap.hist = trace[trace.size()-1].s0_snap.hist;
    repair_force = 1'b1;
    mark = trace.size();
    send_redirect(CAUSE_MISPREDICT, 41'h8000, 6'd8, 1'b1, BR_ICALL, 15, 1'b1);
    step(3);
    at = find_s0(41'h8000, mark);
    expect_snap(at, 0, 41'h4c20, "repair icall wraps the pointer");

    // bank replay: a write to the lookup bank wins and the lookup sees it next cycle
    jump_9040 = entry_of(41'h9040, 16, '0, slot_of(1'b1, BR_JUMP, 7, 41'h9400));
    mark = trace.size();
    send_redirect(CAUSE_MISPREDICT, 41'h9000, last_written());
    while (ftq.s0_start != 41'h9040) step();
    train.btb_we = 1'b1;
    train.btb_set = btb_set(41'h9040);
    train.btb_way = 2'd1;
    train.btb_entry = jump_9040;
    step();
    train.btb_we = 1'b0;
    while (ftq.s0_start != 41'h9400) step();
    train.bim_we  = 2'b01;
    train.bim_idx = 12'h401;
    train.bim_ctr = '0;
    step();
    train.bim_we = '0;

    // full stalls s0 on the same address
    while (ftq.s0_start != 41'h9480) step();
    full_force = 1'b1;
    step(3);
    full_force = 1'b0;
    step(3);

    at = find_s0(41'h9020, mark);
    check(at > 0 && !trace[at+1].s0_wr && trace[at+2].s0_wr && trace[at+2].s0_start == 41'h9040,
          "bank replay: 9040 stalls one cycle on the conflicting write");
    expect_s1(at + 2, 1'b1, 1'b1, 1'b1, 7, 41'h9400, 1'b1, "bank replay 9040 sees the write");
    at = find_s0(41'h9400, at);
    check(at > 0 && trace[at+1].s0_wr && trace[at+1].s0_start == 41'h9420,
          "bank replay: a write to another bank does not stall");

    at = find_s0(41'h9460, mark);
    check(
        at > 0 && !trace[at+1].s0_wr && !trace[at+3].s0_wr && trace[at+4].s0_wr
          && trace[at+4].s0_start == 41'h9480,
        "full: 9480 waits three cycles");

    // debug halt stops prediction until the next redirect
    mark = trace.size();
    send_redirect(CAUSE_DEBUG_HALT, 41'h0, last_written());
    step(5);
    at = -1;
    for (int i = mark; i < trace.size(); i++) if (trace[i].s0_wr) at = i;
    check(at < 0, "debug halt: no block written");
    mark = trace.size();
    send_redirect(CAUSE_INTERRUPT, 41'hc000, last_written());
    step(3);
    check(find_s0(41'hc000, mark) == mark + 1, "debug halt: next redirect restarts");

    // history repair: two cond slots before the offset, then a taken cond at it
    step(2);
    snap_k = trace[trace.size()-1].s0_snap;
    ghist_k = trace[trace.size()-1].s0_ghist;
    pred_k = '0;
    pred_k.slot[0] = slot_of(1'b1, BR_COND, 1, 41'h0);
    pred_k.slot[1] = slot_of(1'b1, BR_COND, 3, 41'h0);
    mark = trace.size();
    forced_redirect(snap_k, pred_k, 41'hd000, BR_COND, 4, 1'b1, 1'b1);
    step(3);
    at = find_s0(41'hd000, mark);
    check(at == mark + 1 && trace[at].s0_snap.hist.ptr == snap_k.hist.ptr + 9'd3 && ghist_bit(
          trace[at].s0_ghist, trace[at].s0_snap.hist.ptr, 0) && !ghist_bit(
          trace[at].s0_ghist, trace[at].s0_snap.hist.ptr, 1) && !ghist_bit(
          trace[at].s0_ghist, trace[at].s0_snap.hist.ptr, 2) && ghist_bit(
          trace[at].s0_ghist, trace[at].s0_snap.hist.ptr, 3) == ghist_bit(
          ghist_k, snap_k.hist.ptr, 0),
          "repair: two predicted zeros and the taken cond at the offset");

    mark = trace.size();
    forced_redirect(snap_k, pred_k, 41'hd000, BR_COND, 2, 1'b1, 1'b0);
    step(3);
    at = find_s0(41'hd000, mark);
    check(at == mark + 1 && trace[at].s0_snap.hist.ptr == snap_k.hist.ptr + 9'd1 && !ghist_bit(
          trace[at].s0_ghist, trace[at].s0_snap.hist.ptr, 0),
          "repair: an exclusion shifts only the slot before the offset");

    // tagged tables: bimodal without a hit, then the longest hitting table decides
    cond_b000 = entry_of(41'hb000, 16, slot_of(1'b1, BR_COND, 3, 41'hb100), '0);
    train_write(41'hb000, 0, cond_b000, 2'b01, 2'd0, 2'd0);
    for (int t = 0; t < TAGE_MAX_TABLES; t++) begin
      idx_b000[t] = tage_index(41'hb000, snap_k.hist.fold[t].idx);
      tag_b000[t] = tage_tag(41'hb000, snap_k.hist.fold[t]);
    end
    mark = trace.size();
    forced_redirect(snap_k, '0, 41'hb000, BR_NONE, 0, 1'b0, 1'b0);
    step(4);
    at = find_s0(41'hb000, mark);
    check(
        at == mark + 1 && trace[at].s0_snap.hist.ptr == snap_k.hist.ptr
            && trace[at].s0_snap.hist.fold == snap_k.hist.fold,
        "tage: an exclusion at offset 0 restores the snapshot history");
    expect_s1(at, 1'b1, 1'b0, 1'b0, 15, 41'hb020, 1'b1, "tage: bimodal not taken");
    meta_ok = 1'b1;
    for (int t = 0; t < TAGE_MAX_TABLES; t++) begin
      if (t < 6) begin
        meta_ok &= trace[at+1].s1_meta.tage[t].idx == idx_b000[t]
            && trace[at+1].s1_meta.tage[t].tag == tag_b000[t]
            && !trace[at+1].s1_meta.tage[t].slot[0].v;
      end else begin
        meta_ok &= trace[at+1].s1_meta.tage[t] == '0;
      end
    end
    check(meta_ok, "tage: metadata holds every index and tag, tables 6 and 7 zero");
    check(trace[at+1].s1_pred.hist_cnt == 2'd1 && !trace[at+1].s1_pred.hist_taken,
          "tage: a not-taken cond slot reports one 0");

    tage_write(2, idx_b000[2], tag_b000[2], 7);
    mark = trace.size();
    forced_redirect(snap_k, '0, 41'hb000, BR_NONE, 0, 1'b0, 1'b0);
    step(4);
    at = find_s0(41'hb000, mark);
    expect_s1(at, 1'b1, 1'b1, 1'b0, 3, 41'hb100, 1'b1, "tage: table 2 provides taken");
    check(trace[at+1].s1_meta.tage[2].slot[0] ==
          '{v: 1'b1, tag: tag_b000[2], ctr: 3'd7, u: 2'd0}
          && trace[at+1].s1_pred.hist_cnt == 2'd1 && trace[at+1].s1_pred.hist_taken,
          "tage: metadata of the provider and a taken history bit");

    tage_write(4, idx_b000[4], tag_b000[4], 0);
    mark = trace.size();
    forced_redirect(snap_k, '0, 41'hb000, BR_NONE, 0, 1'b0, 1'b0);
    step(4);
    at = find_s0(41'hb000, mark);
    expect_s1(at, 1'b1, 1'b0, 1'b0, 15, 41'hb020, 1'b1, "tage: table 4 overrules table 2");

    // bimodal and tagged writes beside the launch of b000 neither stall it nor reach it
    mark = trace.size();
    forced_redirect(snap_k, '0, 41'hb000, BR_NONE, 0, 1'b0, 1'b0);
    train.bim_we = 2'b01;
    train.bim_idx = bim_index(41'hb000);
    train.bim_ctr[0] = 2'd3;
    train.tage_we[4][0] = 1'b1;
    train.tage_idx[4] = idx_b000[4];
    train.tage_entry[4][0] = '{tag: tag_b000[4], ctr: 3'd7, u: 2'd0};
    step();
    idle_inputs();
    step(3);
    at = find_s0(41'hb000, mark);
    check(at == mark + 1, "same-cycle write: b000 written without a replay");
    expect_s1(at, 1'b1, 1'b0, 1'b0, 15, 41'hb020, 1'b0, "same-cycle write: old table 4 entry");
    check(trace[at+1].s1_meta.bim_ctr[0] == 2'd0 && trace[at+1].s1_meta.tage[4].slot[0].ctr == 3'd0,
          "same-cycle write: metadata holds the counters from before the write");

    mark = trace.size();
    forced_redirect(snap_k, '0, 41'hb000, BR_NONE, 0, 1'b0, 1'b0);
    step(4);
    at = find_s0(41'hb000, mark);
    expect_s1(at, 1'b1, 1'b1, 1'b0, 3, 41'hb100, 1'b1, "same-cycle write: seen by the next lookup");
    check(trace[at+1].s1_meta.bim_ctr[0] == 2'd3 && trace[at+1].s1_meta.tage[4].slot[0].ctr == 3'd7,
          "same-cycle write: next metadata holds the new counters");

    // indirect table: the slot target until the table hits
    ind_c000 = entry_of(41'hc000, 16, '0, slot_of(1'b1, BR_IND, 5, 41'hc100));
    train_write(41'hc000, 0, ind_c000, 2'b00, 2'd0, 2'd0);
    mark = trace.size();
    forced_redirect(snap_k, '0, 41'hc000, BR_NONE, 0, 1'b0, 1'b0);
    step(4);
    at = find_s0(41'hc000, mark);
    expect_s1(at, 1'b1, 1'b1, 1'b1, 5, 41'hc100, 1'b1, "indirect: miss uses the slot target");
    check(trace[at+1].s1_meta.ind.idx == tage_index(41'hc000, snap_k.hist.ind_fold
          ) && trace[at+1].s1_meta.ind.tag == ind_tag(41'hc000) && !trace[at+1].s1_meta.ind.v,
          "indirect: metadata index and tag");

    full_force = 1'b1;
    train.ind_we = 1'b1;
    train.ind_idx = tage_index(41'hc000, snap_k.hist.ind_fold);
    train.ind_entry = '{tag: ind_tag(41'hc000), target: 41'hc800};
    train.bim_idx = BIM_IDX_W'(train.ind_idx[1:0]);
    step();
    train.ind_we = 1'b0;
    full_force = 1'b0;
    mark = trace.size();
    forced_redirect(snap_k, '0, 41'hc000, BR_NONE, 0, 1'b0, 1'b0);
    step(4);
    at = find_s0(41'hc000, mark);
    expect_s1(at, 1'b1, 1'b1, 1'b1, 5, 41'hc800, 1'b1, "indirect: hit gives the table target");

    tage_training();

    // reset in mid-traffic clears the valid bits of both BTBs and the stack pointer
    step(3);
    rst = 1'b1;
    step(2);
    rst  = 1'b0;
    mark = trace.size();
    step(12);
    check(!trace[mark].s0_wr && !trace[mark].s1_wr,
          "reset: nothing written in the first cycle after reset");
    chain = '{41'h1000, 41'h1020, 41'h1040, 41'h1060};
    expect_chain(chain, mark, first, "after reset");
    expect_s1(first + 2, 1'b0, 1'b0, 1'b0, 15, 41'h1060, 1'b0, "after reset 1040 misses");
    expect_snap(first, 0, 41'h0, "after reset");
    check(trace[first].s0_snap.hist == '0 && trace[first].s0_ghist == '0,
          "after reset: history, pointer and folds cleared");

    $display("%0d errors", errors);
    if (errors != 0) $fatal(1, "nfe_bpu_tb failed");
    $display("nfe_bpu_tb passed");
    $finish;
  end

endmodule
