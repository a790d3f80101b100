module nfe_ftq_smoke_tb;
  import nfe_pkg::*;

  parameter int unsigned DEPTH = 16;

  logic clk_i = 1'b0;
  logic rst_i;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk_i = ~clk_i;
  always @(posedge clk_i) cycle <= cycle + 1;

  nfe_redirect_if u_redirect_if ();
  nfe_correction_if u_correction_if ();
  nfe_bpu_ftq_if u_bpu_ftq_if ();
  nfe_ftq_fetch_if u_ftq_fetch_if ();
  nfe_ftq_rd_if u_rd_icache_if ();
  nfe_ftq_rd_if u_rd_align_if ();
  nfe_ftq_ctrl_if u_ftq_ctrl_if ();
  nfe_train_if u_train_if ();

  logic redirect_valid;
  logic [2:0] redirect_cause;
  logic [FTQ_IDX_W-1:0] redirect_ftq_idx;
  logic [OFF_W-1:0] redirect_offset;
  logic [PC_W-1:0] redirect_target;
  logic [2:0] redirect_kind;
  logic redirect_taken;
  logic redirect_rvc;
  logic [PC_W-1:0] redirect_br_target;
  logic [COMMIT_W-1:0] commit_valid;
  logic [COMMIT_W-1:0][FTQ_IDX_W-1:0] commit_ftq_idx;
  logic [COMMIT_W-1:0] commit_last;
  logic uop_delivered;
  logic ev_full;
  logic [NUM_EVENTS-1:0] events;

  nfe_ftq #(
      .FTQ_DEPTH(DEPTH)
  ) u_ftq (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(u_redirect_if.unit),
      .bpu(u_bpu_ftq_if.ftq),
      .fetch(u_ftq_fetch_if.ftq),
      .rd_icache(u_rd_icache_if.ftq),
      .rd_align(u_rd_align_if.ftq),
      .ctrl(u_ftq_ctrl_if.ftq),
      .ev_full_o(ev_full)
  );

  nfe_ctrl #(
      .FTQ_DEPTH(DEPTH)
  ) u_ctrl (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect_valid_i(redirect_valid),
      .redirect_cause_i(redirect_cause),
      .redirect_ftq_idx_i(redirect_ftq_idx),
      .redirect_offset_i(redirect_offset),
      .redirect_target_i(redirect_target),
      .redirect_kind_i(redirect_kind),
      .redirect_taken_i(redirect_taken),
      .redirect_rvc_i(redirect_rvc),
      .redirect_br_target_i(redirect_br_target),
      .sfence_vaddr_i('0),
      .sfence_asid_i('0),
      .sfence_rs1_zero_i(1'b0),
      .sfence_rs2_zero_i(1'b0),
      .commit_valid_i(commit_valid),
      .commit_ftq_idx_i(commit_ftq_idx),
      .commit_last_i(commit_last),
      .correction(u_correction_if.ctrl),
      .redirect(u_redirect_if.ctrl),
      .ftq(u_ftq_ctrl_if.ctrl),
      .train(u_train_if.ctrl),
      .ev_override_i(1'b0),
      .ev_ftq_full_i(ev_full),
      .ev_itlb_miss_i(1'b0),
      .ev_icache_miss_i(1'b0),
      .ev_uoc_miss_i(1'b0),
      .ev_uopq_full_i(1'b0),
      .ev_delivery_bubble_i(1'b0),
      .uop_delivered_i(uop_delivered),
      .event_o(events)
  );

  // expected starts by index
  vaddr_t written_start[DEPTH];

  // training log
  typedef struct {
    int unsigned cycle;
    logic btb_we;
    logic [BTB_SET_W-1:0] btb_set;
    logic [1:0] btb_way;
    btb_entry_t btb_entry;
    logic [BTB_SLOTS-1:0] bim_we;
    logic [BIM_IDX_W-1:0] bim_idx;
    logic [BTB_SLOTS-1:0][1:0] bim_ctr;
  } write_t;

  write_t writes[$];
  int unsigned take_cycles[$];
  ftq_idx_t take_order[$];

  always @(posedge clk_i) begin
    if (!rst_i && u_ftq_ctrl_if.tr_take && u_ftq_ctrl_if.tr_valid) begin
      take_cycles.push_back(cycle);
      take_order.push_back(u_ftq_ctrl_if.tr_idx);
    end
    if (!rst_i && (u_train_if.btb_we || u_train_if.bim_we != '0)) begin
      writes.push_back('{cycle, u_train_if.btb_we, u_train_if.btb_set, u_train_if.btb_way,
                       u_train_if.btb_entry, u_train_if.bim_we, u_train_if.bim_idx,
                       u_train_if.bim_ctr});
      if (!(cycle - TRAIN_LATENCY inside {take_cycles})) begin
        $error("training write in cycle %0d without a step %0d cycles before", cycle,
               TRAIN_LATENCY);
        errors++;
      end
    end
  end

  task automatic check(input logic ok, input string what);
    if (!ok) begin
      $error("%s", what);
      errors++;
    end
  endtask

  task automatic idle_inputs();
    u_bpu_ftq_if.s0_wr = 1'b0;
    u_bpu_ftq_if.s0_start = '0;
    u_bpu_ftq_if.s0_pred = '0;
    u_bpu_ftq_if.s0_snap = '0;
    u_bpu_ftq_if.s1_wr = 1'b0;
    u_bpu_ftq_if.s1_idx = '0;
    u_bpu_ftq_if.s1_pred = '0;
    u_bpu_ftq_if.s1_meta = '0;
    u_bpu_ftq_if.s1_override = 1'b0;
    u_ftq_fetch_if.f_take = 1'b0;
    u_ftq_fetch_if.pf_take = 1'b0;
    u_rd_icache_if.idx = '0;
    u_rd_align_if.idx = '0;
    u_correction_if.valid = 1'b0;
    u_correction_if.ftq_idx = '0;
    u_correction_if.offset = '0;
    u_correction_if.target = '0;
    u_correction_if.kind = BR_NONE;
    u_correction_if.taken = 1'b0;
    u_correction_if.rvc = 1'b0;
    u_correction_if.br_target = '0;
    redirect_valid = 1'b0;
    redirect_cause = '0;
    redirect_ftq_idx = '0;
    redirect_offset = '0;
    redirect_target = '0;
    redirect_kind = '0;
    redirect_taken = 1'b0;
    redirect_rvc = 1'b0;
    redirect_br_target = '0;
    commit_valid = '0;
    commit_ftq_idx = '0;
    commit_last = '0;
    uop_delivered = 1'b0;
  endtask

  task automatic step();
    @(posedge clk_i);
    #1;
  endtask

  // s0 write with the fetch side taking it through the bypass, s1 rewrite next cycle
  task automatic put_block(input vaddr_t start, input pred_t pred, input meta_t meta,
                           output ftq_idx_t idx);
    while (u_bpu_ftq_if.full) step();
    idx = u_bpu_ftq_if.s0_idx;
    u_bpu_ftq_if.s0_wr = 1'b1;
    u_bpu_ftq_if.s0_start = start;
    u_bpu_ftq_if.s0_pred = '0;
    u_bpu_ftq_if.s0_snap = '{hist: '0, ras_ptr: 5'(idx), ras_top: start};
    u_ftq_fetch_if.f_take = 1'b1;
    #1;
    check(u_ftq_fetch_if.f_valid && u_ftq_fetch_if.f_idx == idx && u_ftq_fetch_if.f_start == start,
          "fetch bypass");
    written_start[idx] = start;
    step();
    u_bpu_ftq_if.s0_wr = 1'b0;
    u_ftq_fetch_if.f_take = 1'b0;
    u_bpu_ftq_if.s1_wr = 1'b1;
    u_bpu_ftq_if.s1_idx = idx;
    u_bpu_ftq_if.s1_pred = pred;
    u_bpu_ftq_if.s1_meta = meta;
    step();
    u_bpu_ftq_if.s1_wr = 1'b0;
  endtask

  task automatic backend_redirect(input redirect_cause_e cause, input ftq_idx_t idx,
                                  input logic [OFF_W-1:0] offset, input br_kind_e kind,
                                  input logic taken, input logic rvc, input vaddr_t br_target);
    redirect_valid = 1'b1;
    redirect_cause = cause;
    redirect_ftq_idx = idx;
    redirect_offset = offset;
    redirect_target = pc_of(br_target);
    redirect_kind = kind;
    redirect_taken = taken;
    redirect_rvc = rvc;
    redirect_br_target = pc_of(br_target);
    step();
    redirect_valid = 1'b0;
    #1;
    check(u_redirect_if.valid && u_redirect_if.ftq_idx == idx, "registered redirect");
    step();
    check(u_bpu_ftq_if.s0_idx == ftq_idx_t'((idx + 1) % DEPTH), "bpu pointer after redirect");
  endtask

  task automatic commit_block(input ftq_idx_t idx);
    commit_valid = 6'b000010;
    commit_ftq_idx[1] = idx;
    commit_last = 6'b000010;
    step();
    commit_valid = '0;
    commit_last  = '0;
  endtask

  task automatic drain(output write_t got[$]);
    repeat (6) step();
    got = writes;
    writes = {};
  endtask

  function automatic btb_slot_t slot_of(br_kind_e kind, int unsigned end_off, vaddr_t target);
    return '{v: 1'b1, kind: kind, end_off: OFF_W'(end_off), target: target};
  endfunction

  // one training case: block, optional redirect, commit, expected writes
  task automatic train_case(
      input string name, input vaddr_t start, input pred_t pred, input meta_t meta,
      input logic with_redirect, input redirect_cause_e cause, input logic [OFF_W-1:0] offset,
      input br_kind_e kind, input logic taken, input logic rvc, input vaddr_t br_target,
      input logic expect_btb, input logic [1:0] expect_way, input btb_entry_t expect_entry,
      input logic [BTB_SLOTS-1:0] expect_bim_we, input logic [BTB_SLOTS-1:0][1:0] expect_ctr);
    ftq_idx_t idx;
    write_t   got [$];
    put_block(start, pred, meta, idx);
    step();
    if (with_redirect) backend_redirect(cause, idx, offset, kind, taken, rvc, br_target);
    if (!(with_redirect && cause inside {CAUSE_EXCEPTION, CAUSE_INTERRUPT, CAUSE_DEBUG_HALT}))
      commit_block(idx);
    drain(got);
    if (!expect_btb && expect_bim_we == '0) begin
      check(got.size() == 0, $sformatf("%s: unexpected write", name));
      return;
    end
    if (got.size() != 1) begin
      check(1'b0, $sformatf("%s: %0d writes", name, got.size()));
      return;
    end
    check(got[0].btb_we == expect_btb, $sformatf("%s: btb_we %0b", name, got[0].btb_we));
    if (expect_btb) begin
      check(got[0].btb_set == btb_set(start), $sformatf("%s: set", name));
      check(got[0].btb_way == expect_way, $sformatf("%s: way %0d", name, got[0].btb_way));
      check(got[0].btb_entry == expect_entry, $sformatf(
            "%s: entry %h expected %h", name, got[0].btb_entry, expect_entry));
    end
    check(got[0].bim_we == expect_bim_we, $sformatf("%s: bim_we %b", name, got[0].bim_we));
    check(got[0].bim_idx == bim_index(start), $sformatf("%s: bim index", name));
    for (int slot = 0; slot < BTB_SLOTS; slot++) begin
      if (expect_bim_we[slot]) begin
        check(got[0].bim_ctr[slot] == expect_ctr[slot], $sformatf(
              "%s: counter %0d is %0d", name, slot, got[0].bim_ctr[slot]));
      end
    end
  endtask

  // random traffic: legal commits and redirects chosen from the live range
  function automatic int unsigned live_count(logic [FTQ_IDX_W:0] older,
                                             logic [FTQ_IDX_W:0] younger);
    if (older[FTQ_IDX_W] == younger[FTQ_IDX_W])
      return younger[FTQ_IDX_W-1:0] - older[FTQ_IDX_W-1:0];
    return DEPTH + younger[FTQ_IDX_W-1:0] - older[FTQ_IDX_W-1:0];
  endfunction

  function automatic ftq_idx_t idx_add(ftq_idx_t base, int unsigned offset);
    return ftq_idx_t'((base + offset) % DEPTH);
  endfunction

  task automatic random_traffic(input int unsigned cycles);
    int unsigned next_start = 0;
    ftq_idx_t last_trained;
    logic trained_any = 1'b0;
    int unsigned steps = 0;
    int unsigned redirects = 0;
    int unsigned commit_lag = 0;
    logic [FTQ_IDX_W:0] commit_at;
    logic [FTQ_IDX_W:0] fetch_at;
    logic s1_pending = 1'b0;
    ftq_idx_t s1_pending_idx = '0;
    for (int unsigned count = 0; count < cycles; count++) begin
      int unsigned uncommitted;
      idle_inputs();

      // prediction side, s1 a cycle after each accepted s0 write unless a redirect meets it
      u_bpu_ftq_if.s1_wr  = s1_pending && !u_redirect_if.valid;
      u_bpu_ftq_if.s1_idx = s1_pending_idx;
      if ($urandom_range(9) < 7) begin
        u_bpu_ftq_if.s0_wr = !u_bpu_ftq_if.full;
        u_bpu_ftq_if.s0_start = 41'(next_start);
      end
      u_ftq_fetch_if.f_take  = $urandom_range(9) < 6;
      u_ftq_fetch_if.pf_take = $urandom_range(9) < 4;
      #1;
      // the fetch side takes nothing under a redirect, so the port is checked only outside one
      if (u_ftq_fetch_if.f_valid && !u_redirect_if.valid) begin
        if (u_bpu_ftq_if.s0_wr && u_ftq_fetch_if.f_idx == u_bpu_ftq_if.s0_idx) begin
          check(u_ftq_fetch_if.f_start == u_bpu_ftq_if.s0_start, "random: bypassed start");
        end else begin
          check(u_ftq_fetch_if.f_start == written_start[u_ftq_fetch_if.f_idx],
                "random: fetch start");
        end
      end
      s1_pending = u_bpu_ftq_if.s0_wr && !u_bpu_ftq_if.full && !u_redirect_if.valid;
      s1_pending_idx = u_bpu_ftq_if.s0_idx;
      if (s1_pending) begin
        written_start[u_bpu_ftq_if.s0_idx] = u_bpu_ftq_if.s0_start;
        next_start++;
      end

      // back end, from the entries fetched but not committed
      commit_at = u_ftq.commit_q;
      fetch_at = u_ftq.fetch_q;
      uncommitted = live_count(commit_at, fetch_at);
      if (!u_redirect_if.valid && !redirect_valid && u_ctrl.ftq.cm_valid == '0 && uncommitted > 0) begin
        if ($urandom_range(19) == 0) begin
          redirect_valid   = 1'b1;
          redirect_cause   = $urandom_range(1) ? CAUSE_MISPREDICT : CAUSE_EXCEPTION;
          redirect_ftq_idx = idx_add(commit_at[FTQ_IDX_W-1:0], $urandom_range(uncommitted - 1));
          redirect_offset  = 4'($urandom_range(15));
          redirect_target  = 64'h8000;
          redirects++;
        end else if ($urandom_range(3) == 0) begin
          int unsigned entry = 0;
          for (int slot = 0; slot < COMMIT_W; slot++) begin
            if ($urandom_range(1) && entry < uncommitted) begin
              commit_valid[slot] = 1'b1;
              commit_ftq_idx[slot] = idx_add(commit_at[FTQ_IDX_W-1:0], entry);
              commit_last[slot] = $urandom_range(2) == 0;
              if (commit_last[slot]) entry++;
            end
          end
        end
      end

      @(posedge clk_i);
      if (u_ftq_ctrl_if.tr_take && u_ftq_ctrl_if.tr_valid) begin
        if (trained_any)
          check(u_ftq_ctrl_if.tr_idx == idx_add(last_trained, 1), "random: training order");
        check(u_ftq_ctrl_if.tr_entry.start == written_start[u_ftq_ctrl_if.tr_idx],
              "random: trained start");
        last_trained = u_ftq_ctrl_if.tr_idx;
        trained_any  = 1'b1;
        steps++;
      end
      #1;
    end

    // release everything fetched and let training drain
    idle_inputs();
    repeat (4) step();
    if (u_ftq.commit_q != u_ftq.fetch_q) begin
      commit_valid[0] = 1'b1;
      commit_ftq_idx[0] = idx_add(u_ftq.fetch_q[FTQ_IDX_W-1:0], DEPTH - 1);
      commit_last[0] = 1'b1;
      step();
      idle_inputs();
    end
    repeat (DEPTH + 4) step();
    check(!u_ftq_ctrl_if.tr_valid, "random: training drained");
    $display("random traffic: %0d cycles, %0d training steps, %0d redirects", cycles, steps,
             redirects);
  endtask

  initial begin
    ftq_idx_t idx;
    pred_t pred;
    meta_t meta;
    btb_entry_t entry;
    btb_entry_t expect_entry;
    vaddr_t start;
    int unsigned blocks;
    write_t got[$];

    idle_inputs();
    rst_i = 1'b1;
    repeat (3) step();
    rst_i = 1'b0;
    #1;
    check(!u_ftq_fetch_if.f_valid && !u_ftq_ctrl_if.tr_valid && !u_bpu_ftq_if.full,
          "idle after reset");
    step();

    // fill to full with misses, then commit and train everything
    blocks = 0;
    while (!u_bpu_ftq_if.full) begin
      put_block(41'h1000 + 41'(blocks * 32), '0, '0, idx);
      blocks++;
    end
    check(blocks == DEPTH, $sformatf("full after %0d blocks", blocks));
    check(ev_full, "full event");
    for (int block = 0; block < DEPTH; block++) begin
      u_rd_align_if.idx = ftq_idx_t'(block);
      #1;
      check(u_rd_align_if.start == written_start[block], "read port start");
    end
    commit_valid = '1;
    commit_last  = '0;
    for (int slot = 0; slot < COMMIT_W; slot++) commit_ftq_idx[slot] = ftq_idx_t'(slot);
    commit_last[COMMIT_W-1] = 1'b1;
    step();
    commit_valid = '0;
    commit_last  = '0;
    step();
    check(u_ftq_ctrl_if.tr_valid, "training after commit");
    repeat (10) step();
    check(!u_ftq_ctrl_if.tr_valid && !u_bpu_ftq_if.full, "six entries trained and freed");
    check(take_order.size() == COMMIT_W, $sformatf("%0d training steps", take_order.size()));
    for (int step_idx = 0; step_idx < take_order.size(); step_idx++) begin
      check(take_order[step_idx] == ftq_idx_t'(step_idx), "training order");
    end

    // release the rest through younger commits, wrapping the ring
    commit_valid = 6'b000001;
    commit_ftq_idx[0] = ftq_idx_t'(DEPTH - 1);
    commit_last = 6'b000001;
    step();
    commit_valid = '0;
    commit_last  = '0;
    repeat (DEPTH + 2) step();
    check(!u_ftq_ctrl_if.tr_valid && u_ftq_ctrl_if.empty,
          "queue empty after commit of the last entry");
    check(take_order.size() == DEPTH, $sformatf("%0d training steps in all", take_order.size()));
    drain(got);
    check(got.size() == 0, "misses without redirect write nothing");
    take_order = {};

    // hit, slot 0 cond predicted taken at 3: counter 2 to 3
    start = 41'h2_0040;
    entry = '{tag: btb_tag(start), ft: 5'd16, slot: '{'0, slot_of(BR_COND, 3, 41'h3000)}};
    pred = '{
        end_off: 4'd3,
        taken: 1'b1,
        taken_slot: 1'b0,
        target: 41'h3000,
        btb_hit: 1'b1,
        slot: entry.slot,
        hist_cnt: '0,
        hist_taken: 1'b0
    };
    meta = '{
        hit_way: 2'd2,
        set_valid: 4'b0100,
        entry: entry,
        bim_ctr: '{2'd0, 2'd2},
        tage: '0,
        ind: '0
    };
    train_case("taken cond", start, pred, meta, 1'b0, CAUSE_MISPREDICT, '0, BR_NONE, 1'b0, 1'b0, '0,
               1'b0, 2'd0, '0, 2'b01, '{2'd0, 2'd3});

    // miss, mispredict of a taken cond at offset 5, 32 bits
    start = 41'h4_0100;
    pred = '{
        end_off: 4'd15,
        taken: 1'b0,
        taken_slot: 1'b0,
        target: 41'h4_0120,
        btb_hit: 1'b0,
        slot: '0,
        hist_cnt: '0,
        hist_taken: 1'b0
    };
    meta = '{hit_way: 2'd0, set_valid: 4'b0011, entry: '0, bim_ctr: '0, tage: '0, ind: '0};
    expect_entry = '{tag: btb_tag(start), ft: 5'd16, slot: '{'0, slot_of(BR_COND, 6, 41'h5000)}};
    train_case("miss insert cond", start, pred, meta, 1'b1, CAUSE_MISPREDICT, 4'd5, BR_COND, 1'b1,
               1'b0, 41'h5000, 1'b1, 2'd2, expect_entry, 2'b01, '{2'd0, 2'd2});

    // hit, cond at 2 and jump at 9, taken cond found at 4: jump dropped
    start = 41'h6_0200;
    entry = '{
        tag: btb_tag(start),
        ft: 5'd16,
        slot: '{slot_of(BR_JUMP, 9, 41'h7000), slot_of(BR_COND, 2, 41'h7100)}
    };
    pred = '{
        end_off: 4'd9,
        taken: 1'b1,
        taken_slot: 1'b1,
        target: 41'h7000,
        btb_hit: 1'b1,
        slot: entry.slot,
        hist_cnt: '0,
        hist_taken: 1'b0
    };
    meta = '{
        hit_way: 2'd1,
        set_valid: 4'b1111,
        entry: entry,
        bim_ctr: '{2'd3, 2'd1},
        tage: '0,
        ind: '0
    };
    expect_entry = '{
        tag: btb_tag(start),
        ft: 5'd16,
        slot: '{slot_of(BR_COND, 5, 41'h7200), slot_of(BR_COND, 2, 41'h7100)}
    };
    train_case("insert drops jump", start, pred, meta, 1'b1, CAUSE_MISPREDICT, 4'd4, BR_COND, 1'b1,
               1'b0, 41'h7200, 1'b1, 2'd1, expect_entry, 2'b11, '{2'd2, 2'd0});

    // exception at offset 0: nothing executed, nothing written
    start = 41'h8_0300;
    entry = '{tag: btb_tag(start), ft: 5'd16, slot: '{'0, slot_of(BR_COND, 4, 41'h9000)}};
    pred = '{
        end_off: 4'd4,
        taken: 1'b1,
        taken_slot: 1'b0,
        target: 41'h9000,
        btb_hit: 1'b1,
        slot: entry.slot,
        hist_cnt: '0,
        hist_taken: 1'b0
    };
    meta = '{
        hit_way: 2'd0,
        set_valid: 4'b0001,
        entry: entry,
        bim_ctr: '{2'd0, 2'd2},
        tage: '0,
        ind: '0
    };
    train_case("exception at 0", start, pred, meta, 1'b1, CAUSE_EXCEPTION, 4'd0, BR_NONE, 1'b0,
               1'b0, '0, 1'b0, 2'd0, '0, 2'b00, '0);
    repeat (4) step();
    check(u_ftq_ctrl_if.tr_valid == 1'b0, "exception released its entry");

    // jump cut by the block limit at 15: fall through moves to 15
    start = 41'ha_0400;
    entry = '{tag: btb_tag(start), ft: 5'd16, slot: '{'0, slot_of(BR_COND, 3, 41'hb000)}};
    pred = '{
        end_off: 4'd15,
        taken: 1'b0,
        taken_slot: 1'b0,
        target: 41'ha_0420,
        btb_hit: 1'b1,
        slot: entry.slot,
        hist_cnt: '0,
        hist_taken: 1'b0
    };
    meta = '{
        hit_way: 2'd3,
        set_valid: 4'b1000,
        entry: entry,
        bim_ctr: '{2'd0, 2'd1},
        tage: '0,
        ind: '0
    };
    expect_entry = entry;
    expect_entry.ft = 5'd15;
    train_case("block limit", start, pred, meta, 1'b1, CAUSE_MISPREDICT, 4'd15, BR_JUMP, 1'b1, 1'b0,
               41'hc000, 1'b1, 2'd3, expect_entry, 2'b01, '{2'd0, 2'd0});

    // not a branch: the jump slot at 7 is removed
    start = 41'hd_0500;
    entry = '{tag: btb_tag(start), ft: 5'd16, slot: '{slot_of(BR_JUMP, 7, 41'he000), '0}};
    pred = '{
        end_off: 4'd7,
        taken: 1'b1,
        taken_slot: 1'b1,
        target: 41'he000,
        btb_hit: 1'b1,
        slot: entry.slot,
        hist_cnt: '0,
        hist_taken: 1'b0
    };
    meta = '{hit_way: 2'd0, set_valid: 4'b0001, entry: entry, bim_ctr: '0, tage: '0, ind: '0};
    expect_entry = entry;
    expect_entry.slot[1] = '0;
    train_case("kind none clears", start, pred, meta, 1'b1, CAUSE_MISPREDICT, 4'd6, BR_NONE, 1'b0,
               1'b0, 41'hd_0510, 1'b1, 2'd0, expect_entry, 2'b00, '0);

    // debug halt holds until the next redirect and blocks corrections
    put_block(41'hf_0000, '0, '0, idx);
    backend_redirect(CAUSE_DEBUG_HALT, idx, 4'd2, BR_NONE, 1'b0, 1'b0, 41'hf_1000);
    check(u_redirect_if.halted, "halted after debug halt");
    u_correction_if.valid   = 1'b1;
    u_correction_if.ftq_idx = idx;
    step();
    u_correction_if.valid = 1'b0;
    #1;
    check(!u_redirect_if.valid, "correction dropped while halted");
    put_block(41'hf_2000, '0, '0, idx);
    backend_redirect(CAUSE_INTERRUPT, idx, 4'd0, BR_NONE, 1'b0, 1'b0, 41'hf_3000);
    check(!u_redirect_if.halted, "halt cleared by the next redirect");
    repeat (4) step();

    // back-end redirect beats a correction in the same cycle
    put_block(41'h10_0000, '0, '0, idx);
    redirect_valid = 1'b1;
    redirect_cause = CAUSE_MISPREDICT;
    redirect_ftq_idx = idx;
    redirect_offset = 4'd1;
    u_correction_if.valid = 1'b1;
    u_correction_if.ftq_idx = idx;
    u_correction_if.offset = 4'd3;
    step();
    redirect_valid = 1'b0;
    u_correction_if.valid = 1'b0;
    #1;
    check(u_redirect_if.valid && u_redirect_if.cause == CAUSE_MISPREDICT && u_redirect_if.flush_all,
          "back end wins");
    step();
    check(!u_redirect_if.valid, "correction not applied later");
    commit_block(idx);
    drain(got);

    // predecode correction, applied with flush_all low
    put_block(41'h11_0000, '0, '0, idx);
    u_correction_if.valid = 1'b1;
    u_correction_if.ftq_idx = idx;
    u_correction_if.offset = 4'd2;
    u_correction_if.kind = BR_JUMP;
    u_correction_if.taken = 1'b1;
    u_correction_if.br_target = 41'h12_0000;
    u_correction_if.target = 41'h12_0000;
    step();
    u_correction_if.valid = 1'b0;
    #1;
    check(
        u_redirect_if.valid && u_redirect_if.cause == CAUSE_PREDECODE && !u_redirect_if.flush_all
          && u_redirect_if.inclusive,
        "correction applied");
    u_rd_align_if.idx = idx;
    step();
    check(
        u_rd_align_if.pred.end_off == 4'd3 && u_rd_align_if.pred.taken && u_rd_align_if.pred.target == 41'h12_0000,
        "entry cut after the corrected jump");
    check(events[EV_PREDECODE_CORRECTION], "correction event");
    commit_block(idx);
    drain(got);
    expect_entry = '{
        tag: btb_tag(41'h11_0000),
        ft: 5'd16,
        slot: '{slot_of(BR_JUMP, 3, 41'h12_0000), '0}
    };
    check(
        got.size() == 1 && got[0].btb_we && got[0].btb_way == 2'd0 && got[0].btb_entry == expect_entry
          && got[0].bim_we == '0,
        "corrected jump inserted into slot 1");

    random_traffic(5000);

    if (errors == 0) $display("PASS nfe_ftq_smoke_tb");
    else $display("FAIL nfe_ftq_smoke_tb: %0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL nfe_ftq_smoke_tb: timeout");
    $finish;
  end

endmodule
