module tb_succ;
  import nfe_pkg::*;

  localparam int unsigned POOL = 12;

  // what a lookup or the held entry should show
  typedef struct {
    bit valid;
    bit lost;
    int unsigned block;
    vaddr_t succ;
    logic [OFF_W-1:0] end_off;
    logic taken;
    vaddr_t target;
    logic [HIST_CNT_W-1:0] hist_cnt;
    logic hist_taken;
  } ref_entry_t;

  typedef enum int {
    SPREAD,
    ONE_BANK,
    ONE_SET
  } layout_e;

  logic   clk = 1'b0;
  logic   rst = 1'b1;

  logic   lookup;
  vaddr_t s0_start;
  logic   s0_wr;
  logic   s1_valid;
  vaddr_t s1_start;
  logic   flush;
  logic   hit;
  pred_t  pred;
  logic   override;
  pred_t  override_pred;

  nfe_succ dut (
      .clk_i(clk),
      .rst_i(rst),
      .lookup_i(lookup),
      .s0_start_i(s0_start),
      .s0_wr_i(s0_wr),
      .s1_valid_i(s1_valid),
      .s1_start_i(s1_start),
      .flush_i(flush),
      .hit_o(hit),
      .pred_o(pred),
      .override_i(override),
      .override_pred_i(override_pred)
  );

  always #5 clk = ~clk;

  int unsigned seed = 1;
  int unsigned cycles = 20000;
  int unsigned errors = 0;
  int unsigned checks = 0;

  // coverage counts
  int unsigned hits_fresh = 0;
  int unsigned hits_held_override = 0;
  int unsigned hits_held_stall = 0;
  int unsigned hits_buffered = 0;
  int unsigned pushes = 0;
  int unsigned lost_hits = 0;
  int unsigned full_cycles = 0;
  int unsigned reset_checks = 0;

  // program: block addresses and the true prediction of each
  vaddr_t pool[POOL];
  int unsigned next_of[POOL];
  logic [OFF_W-1:0] end_of[POOL];
  logic taken_of[POOL];
  logic [HIST_CNT_W-1:0] hist_cnt_of[POOL];
  logic hist_taken_of[POOL];

  // reference table keyed by pool index, in the order writes were made
  ref_entry_t table_ref[POOL];
  bit written[longint];
  bit exact;

  // pipeline state of the driver, as nfe_bpu keeps it
  bit s0_valid_q;
  int unsigned s0_q;
  bit s1_valid_q;
  int unsigned s1_q;
  ref_entry_t s1_snap_q;
  bit prev_valid_q;
  int unsigned prev_q;
  ref_entry_t held_q;
  bit after_override_q;

  function automatic vaddr_t address(layout_e layout, int unsigned n);
    logic [ 8:0] set;
    logic [11:0] tag;
    case (layout)
      SPREAD: begin
        set = 9'(n % 4 + 16 * (n / 4));
        tag = 12'(n);
      end
      ONE_BANK: begin
        set = 9'(4 * (n % 3));
        tag = 12'(n + 1);
      end
      default: begin
        set = 9'd5;
        tag = 12'(3 * n + 1);
      end
    endcase
    return vaddr_t'(64'h8000_0000 | (64'(tag) << 14) | (64'(set) << 5));
  endfunction

  function automatic int unsigned index_of(vaddr_t start);
    for (int unsigned n = 0; n < POOL; n++) begin
      if (pool[n] == start) return n;
    end
    return POOL;
  endfunction

  // a ring through the pool, with a few blocks sent elsewhere
  task automatic new_program(layout_e layout);
    for (int unsigned n = 0; n < POOL; n++) begin
      pool[n] = address(layout, n);
      next_of[n] = (n + 5) % POOL;
      end_of[n] = OFF_W'($urandom);
      taken_of[n] = ($urandom % 8) != 0;
      new_hist(n);
    end
  endtask

  // up to two history bits, the last one set only when it exists
  task automatic new_hist(int unsigned n);
    hist_cnt_of[n]   = HIST_CNT_W'($urandom % 3);
    hist_taken_of[n] = (hist_cnt_of[n] != 0) && ($urandom % 2 != 0);
  endtask

  task automatic change_program();
    int unsigned n;
    n = $urandom % POOL;
    next_of[n] = $urandom % POOL;
    end_of[n] = OFF_W'($urandom);
    new_hist(n);
  endtask

  function automatic longint key(int unsigned block, vaddr_t succ, logic [OFF_W-1:0] end_off,
                                 logic taken, vaddr_t target, logic [HIST_CNT_W-1:0] hist_cnt,
                                 logic hist_taken);
    return (((longint'(block) * POOL + index_of(succ)) * (POOL + 1) + index_of(target)) * 32 +
            longint'(end_off) * 2 + longint'(taken)) * 8 + longint'(hist_cnt) * 2 +
        longint'(hist_taken);
  endfunction

  task automatic clear_reference();
    for (int unsigned n = 0; n < POOL; n++) begin
      table_ref[n].valid = 1'b0;
    end
    written.delete();
    s0_valid_q = 1'b0;
    s1_valid_q = 1'b0;
    prev_valid_q = 1'b0;
    held_q.valid = 1'b0;
    after_override_q = 1'b0;
  endtask

  task automatic fail(string what);
    errors++;
    if (errors <= 10) begin
      $display("FAIL tb_succ: %s at time %0t (s0 %h, s1 %0b %h)", what, $time, s0_start, s1_valid,
               s1_start);
    end
  endtask

  task automatic apply_reset(int unsigned length);
    rst = 1'b1;
    lookup = 1'b0;
    s0_wr = 1'b0;
    s1_valid = 1'b0;
    flush = 1'b0;
    override = 1'b0;
    repeat (length) @(negedge clk);
    rst = 1'b0;
    clear_reference();
  endtask

  // one cycle of the driver: present, check the hint, advance
  task automatic step(bit redirect, bit stall, bit replay, bit guess_right);
    ref_entry_t expected;
    bit expect_hit;
    bit expect_known;
    bit wr;
    bit over;
    int unsigned next;
    ref_entry_t snap;

    lookup = s0_valid_q && !replay;
    s0_start = pool[s0_q];
    s1_valid = s1_valid_q;
    s1_start = pool[s1_q];
    flush = redirect;
    over = s1_valid_q && !redirect && (next_of[s1_q] != s0_q);
    override = over;
    override_pred = '0;
    override_pred.end_off = end_of[s1_q];
    override_pred.taken = taken_of[s1_q];
    override_pred.target = pool[next_of[s1_q]];
    override_pred.btb_hit = 1'b1;
    override_pred.hist_cnt = hist_cnt_of[s1_q];
    override_pred.hist_taken = hist_taken_of[s1_q];
    wr = s0_valid_q && !stall && !replay && !over && !redirect;
    s0_wr = wr;
    #1;

    // expected hint from the entry read with the s1 block, else from the held one
    expected = s1_valid_q ? s1_snap_q : held_q;
    expect_hit = s0_valid_q && expected.valid && (expected.succ == pool[s0_q]);
    expect_known = s1_valid_q || held_q.valid;
    if (s0_valid_q && !redirect && !over && (expect_known || hit)) begin
      checks++;
      if (exact) begin
        if (hit && !expect_hit) begin
          fail("hint without a matching entry");
        end else if (hit && ((pred.end_off != expected.end_off) || (pred.taken != expected.taken)
                   || (pred.target != expected.target) || (pred.hist_cnt != expected.hist_cnt)
                   || (pred.hist_taken != expected.hist_taken))) begin
          fail("hint differs from the last write");
        end else if (!hit && expect_hit) begin
          if (expected.lost) lost_hits++;
          else fail("missed hint");
        end
      end else begin
        // replacement and lost reads may leave an older entry of the block, never an unwritten one
        if (hit && !expect_known) begin
          fail("hint without an entry read");
        end else if (hit && !written.exists(
                key(
                    expected.block,
                    pool[s0_q],
                    pred.end_off,
                    pred.taken,
                    pred.target,
                    pred.hist_cnt,
                    pred.hist_taken)
            )) begin
          fail("hint that was never written for this pair");
        end else if (!hit && expect_hit) begin
          lost_hits++;
        end
      end
      if (hit && s1_valid_q) hits_fresh++;
      if (hit && !s1_valid_q && after_override_q) hits_held_override++;
      if (hit && !s1_valid_q && !after_override_q) hits_held_stall++;
      if (hit && s1_valid_q && (dut.buf_hit_q != '0)) hits_buffered++;
    end
    if (dut.wbuf_full) full_cycles++;

    // the lookup reads the table as it is before this cycle's write; a full buffer may take the read
    snap = table_ref[s0_q];
    if (!snap.valid) snap.succ = '0;
    snap.block = s0_q;
    snap.lost  = lookup && !dut.read;

    // next s0 block
    if (redirect) begin
      next = $urandom % POOL;
    end else if (over) begin
      next = next_of[s1_q];
    end else if (wr) begin
      if (guess_right) next = next_of[s0_q];
      else if (hit) next = index_of(pred.target);
      else next = $urandom % POOL;
    end else begin
      next = s0_q;
    end
    if (next >= POOL) begin
      fail("hint target outside the program");
      next = 0;
    end

    @(posedge clk);
    #1;

    // reference table, predecessor and held entry
    if (over && prev_valid_q) begin
      pushes++;
      table_ref[prev_q] = '{
          valid: 1'b1,
          lost: 1'b0,
          block: prev_q,
          succ: pool[s1_q],
          end_off: end_of[s1_q],
          taken: taken_of[s1_q],
          target: pool[next_of[s1_q]],
          hist_cnt: hist_cnt_of[s1_q],
          hist_taken: hist_taken_of[s1_q]
      };
      written[key(
          prev_q,
          pool[s1_q],
          end_of[s1_q],
          taken_of[s1_q],
          pool[next_of[s1_q]],
          hist_cnt_of[s1_q],
          hist_taken_of[s1_q]
      )] = 1'b1;
    end
    if (redirect) begin
      held_q.valid = 1'b0;
      prev_valid_q = 1'b0;
    end else if (s1_valid_q) begin
      held_q = s1_snap_q;
      held_q.valid = s1_snap_q.valid && !wr;
      prev_valid_q = 1'b1;
      prev_q = s1_q;
    end else if (wr) begin
      held_q.valid = 1'b0;
    end
    after_override_q = over || (after_override_q && !wr && !redirect && !s1_valid_q);

    s1_valid_q = wr;
    s1_q = s0_q;
    s1_snap_q = snap;
    s0_valid_q = 1'b1;
    s0_q = next;
    @(negedge clk);
  endtask

  task automatic run(int unsigned count, int unsigned stall_pct, int unsigned replay_pct,
                     int unsigned right_pct);
    for (int unsigned c = 0; c < count; c++) begin
      bit redirect;
      redirect = !s0_valid_q || (($urandom % 200) == 0);
      if (($urandom % 400) == 0) change_program();
      step(redirect, ($urandom % 100) < stall_pct, ($urandom % 100) < replay_pct,
           ($urandom % 100) < right_pct);
    end
  endtask

  // fill the table, reset, then every valid bit must read clear although the arrays keep their data
  task automatic reset_test();
    apply_reset(2);
    new_program(SPREAD);
    exact = 1'b1;
    run(2000, 5, 0, 20);
    apply_reset(3);
    for (int unsigned c = 0; c < 300; c++) begin
      step(!s0_valid_q, 1'b0, 1'b0, 1'b1);
      reset_checks++;
    end
  endtask

  // a reset in the middle of traffic, with a lookup in the first cycle after it
  task automatic reset_in_traffic();
    run(500, 10, 5, 30);
    apply_reset(1);
    s0_valid_q = 1'b1;
    s0_q = 0;
    for (int unsigned c = 0; c < 4; c++) begin
      step(1'b0, 1'b0, 1'b0, 1'b0);
      reset_checks++;
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($urandom(seed));
    apply_reset(4);
    @(negedge clk);

    // exact: every set has room and the buffer never fills, so every write is seen
    new_program(SPREAD);
    exact = 1'b1;
    run(cycles, 10, 5, 25);
    run(cycles / 4, 40, 0, 10);
    reset_in_traffic();

    // one bank: lookups hold the bank, so writes wait in the buffer or force their way in
    apply_reset(2);
    new_program(ONE_BANK);
    exact = 1'b0;
    run(cycles, 2, 0, 10);

    // one set with more blocks than ways: replacement, hints may only be right or absent
    apply_reset(2);
    new_program(ONE_SET);
    exact = 1'b0;
    run(cycles, 10, 5, 20);

    reset_test();

    $display(
        "tb_succ: %0d checks, hints fresh %0d, held after override %0d, held through stall %0d, from the buffer %0d",
        checks, hits_fresh, hits_held_override, hits_held_stall, hits_buffered);
    $display(
        "tb_succ: %0d writes, %0d cycles with the buffer full, %0d hints lost to replacement or a full buffer, %0d reset checks",
        pushes, full_cycles, lost_hits, reset_checks);
    if (hits_fresh == 0 || hits_held_override == 0 || hits_held_stall == 0 || hits_buffered == 0
        || full_cycles == 0) begin
      fail("a case was not reached");
    end
    if (errors == 0) $display("PASS tb_succ seed %0d", seed);
    else $display("FAIL tb_succ seed %0d: %0d errors", seed, errors);
    $finish;
  end

endmodule
