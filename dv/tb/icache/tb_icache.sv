module tb_icache
  import nfe_pkg::*;
();

  localparam int unsigned FTQ_ENTRIES = 48;
  localparam int unsigned FTQ_WINDOW = 40;
  localparam longint unsigned MAIN_BASE = 64'h8000_0000;
  localparam longint unsigned POISON_BASE = 64'h9000_0000;
  localparam longint unsigned DENY_BASE = 64'ha000_0000;
  localparam longint unsigned DENY_SIZE = 64'h4000;
  localparam longint unsigned POISON_SIZE = 64'h4000;

  logic clk;
  logic rst;
  logic ev_miss;

  nfe_csr_if csr_if ();
  nfe_redirect_if redirect_if ();
  nfe_ftq_fetch_if fetch_if ();
  nfe_ftq_rd_if rd_if ();
  nfe_itlb_if itlb_fetch_if ();
  nfe_itlb_if itlb_prefetch_if ();
  nfe_axi_rd_if axi_if ();
  nfe_fetch_block_if blk_if ();
  nfe_inval_if inval_if ();
  nfe_uoc_lookup_if uoc_lookup_if ();

  nfe_icache dut (
      .clk_i(clk),
      .rst_i(rst),
      .csr(csr_if.unit),
      .redirect(redirect_if.unit),
      .ftq(fetch_if.fetch),
      .ftq_rd(rd_if.reader),
      .itlb_fetch(itlb_fetch_if.fetch),
      .itlb_prefetch(itlb_prefetch_if.fetch),
      .axi(axi_if.master),
      .blk(blk_if.icache),
      .inval(inval_if.icache),
      .uoc_lookup(uoc_lookup_if.icache),
      .ev_miss_o(ev_miss)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // bare machine mode
  assign csr_if.enable = 1'b1;
  assign csr_if.boot_addr = MAIN_BASE;
  assign csr_if.satp = '0;
  assign csr_if.priv = PRIV_M;
  assign csr_if.pmpcfg = '0;
  assign csr_if.pmpaddr = '0;

  // random source
  longint unsigned rng;
  int unsigned seed;
  longint unsigned cycle;
  int unsigned errors;
  string scenario;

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

  function automatic longint unsigned mix(longint unsigned x);
    longint unsigned z;
    z = x + 64'h9e37_79b9_7f4a_7c15;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  task automatic fail(string what, logic [255:0] expected, logic [255:0] seen);
    errors++;
    if (errors <= 5) begin
      $display("FAIL tb_icache seed=%0d cycle=%0d scenario=%s %s expected=%0h seen=%0h", seed,
               cycle, scenario, what, expected, seen);
    end
  endtask

  // memory image from a hash of address and line version
  int unsigned line_version[longint unsigned];

  function automatic int unsigned version_of(longint unsigned line);
    return line_version.exists(line) ? line_version[line] : 0;
  endfunction

  function automatic logic [15:0] mem_parcel_v(longint unsigned pa, int unsigned version);
    longint unsigned word;
    word = mix((pa >> 3) ^ (longint'(version) << 44));
    return word[16*((pa>>1)&3)+:16];
  endfunction

  function automatic logic [15:0] mem_parcel(longint unsigned pa);
    return mem_parcel_v(pa, version_of(pa >> 6));
  endfunction

  function automatic bit poisoned(longint unsigned line);
    longint unsigned pa;
    pa = line << 6;
    return pa >= POISON_BASE && pa < POISON_BASE + POISON_SIZE && mix(line) % 4 == 0;
  endfunction

  // pages that the itlb denies like the pmp does, never read on AXI
  function automatic bit denied(longint unsigned pa);
    return pa >= DENY_BASE && pa < DENY_BASE + DENY_SIZE;
  endfunction

  // axi slave, one read per id
  bit slave_busy[8];
  longint unsigned slave_line[8];
  int unsigned slave_beat[8];
  longint unsigned slave_ready_at[8];
  logic [1:0] slave_resp[8][4];
  logic [127:0] slave_data[8][4];
  bit beat_shown;
  int unsigned beat_id;
  int unsigned prev_beat_id;
  bit prev_burst_open;
  int unsigned arready_percent;
  int unsigned rgap_percent;
  int unsigned latency_min;
  int unsigned latency_span;
  int unsigned read_count[longint unsigned];
  longint unsigned read_cycle[longint unsigned];
  int unsigned outstanding;
  int unsigned max_outstanding;
  bit ar_pending;
  logic [PA_W-1:0] ar_pending_addr;
  logic [AXI_ID_W-1:0] ar_pending_id;
  longint unsigned trigger_line;
  bit trigger_armed;
  bit trigger_fired;

  // itlb stub with walk delays
  longint unsigned tlb_vpn[16];
  bit tlb_v[16];
  longint unsigned tlb_ready_at[16];
  int unsigned tlb_next;
  bit tlb_walks;
  vaddr_t tlb_answer_vaddr;

  function automatic bit tlb_hit(vaddr_t va);
    for (int i = 0; i < 16; i++) begin
      if (tlb_v[i] && tlb_vpn[i] == longint'(va[VA_W-1:12]) && cycle >= tlb_ready_at[i]) return 1;
    end
    return !tlb_walks;
  endfunction

  function automatic bit tlb_walking(vaddr_t va);
    for (int i = 0; i < 16; i++) begin
      if (tlb_v[i] && tlb_vpn[i] == longint'(va[VA_W-1:12])) return 1;
    end
    return 0;
  endfunction

  // the itlb answers in the cycle after the lookup
  always @(posedge clk) begin
    tlb_answer_vaddr <= itlb_fetch_if.vaddr;
    itlb_fetch_if.hit <= tlb_hit(itlb_fetch_if.vaddr);
    itlb_fetch_if.ppn <= itlb_fetch_if.vaddr[PA_W-1:12];
    itlb_fetch_if.fault <= tlb_hit(
        itlb_fetch_if.vaddr
    ) && (itlb_fetch_if.vaddr[VA_W-1] || denied(
        longint'(itlb_fetch_if.vaddr[PA_W-1:0])
    ));
    itlb_fetch_if.cause <= EXC_INSTR_ACCESS_FAULT;
    itlb_fetch_if.level <= 2'd0;
    itlb_fetch_if.global_page <= 1'b0;
    itlb_prefetch_if.hit <= tlb_hit(itlb_prefetch_if.vaddr);
    itlb_prefetch_if.ppn <= itlb_prefetch_if.vaddr[PA_W-1:12];
    itlb_prefetch_if.fault <= tlb_hit(
        itlb_prefetch_if.vaddr
    ) && (itlb_prefetch_if.vaddr[VA_W-1] || denied(
        longint'(itlb_prefetch_if.vaddr[PA_W-1:0])
    ));
    itlb_prefetch_if.cause <= EXC_INSTR_ACCESS_FAULT;
    itlb_prefetch_if.level <= 2'd0;
    itlb_prefetch_if.global_page <= 1'b0;
  end

  // bit flips in the arrays, made at a clock edge while the cache is idle
  int unsigned flip_serial;
  int unsigned flip_done;
  bit flip_tag;
  int unsigned flip_set;
  int unsigned flip_way;
  int unsigned flip_half;
  int unsigned flip_bit;

  always @(posedge clk) begin
    if (flip_serial != flip_done && flip_tag) begin
      if (flip_bit == PPN_W)
        dut.u_tags.parity_q[flip_set][flip_way] = !dut.u_tags.parity_q[flip_set][flip_way];
      else
        dut.u_tags.tag_q[flip_set][flip_way][flip_bit] = !dut.u_tags.tag_q[flip_set][flip_way][flip_bit];
      flip_done = flip_serial;
    end
  end

  for (genvar way = 0; way < IC_WAYS; way++) begin : g_flip_way
    for (genvar half = 0; half < 2; half++) begin : g_flip_half
      always @(posedge clk) begin
        if (flip_serial != flip_done && !flip_tag && flip_way == way && flip_half == half) begin
          if (flip_bit < 256)
            dut.g_way[way].g_half[half].u_data.g_flops.mem[flip_set][flip_bit] =
                !dut.g_way[way].g_half[half].u_data.g_flops.mem[flip_set][flip_bit];
          else
            dut.g_way[way].g_half[half].u_check.g_flops.mem[flip_set][flip_bit-256] =
                !dut.g_way[way].g_half[half].u_check.g_flops.mem[flip_set][flip_bit-256];
          flip_done = flip_serial;
        end
      end
    end
  end

  // launches beside an install of another way, and reads held back behind a discarded one
  int unsigned cov_install_launch;
  int unsigned cov_behind_discard;
  int unsigned cov_two_misses;
  int unsigned cov_install_held;
  int unsigned cov_held_launch;

  always @(posedge clk) begin
    if (!rst) begin
      if (dut.launch && dut.install_ways != '0) cov_install_launch++;
      if (dut.install_valid && !dut.install_take) cov_install_held++;
      if (dut.install_valid && !dut.install_take && dut.launch) cov_held_launch++;
      if (dut.u_fill.behind_discard != '0) cov_behind_discard++;
      if (dut.demand_alloc == 2'b11) cov_two_misses++;
    end
  end

  // ftq stub, entry index is the block sequence modulo 48
  vaddr_t entry_start[FTQ_ENTRIES];
  logic [OFF_W-1:0] entry_s0_end[FTQ_ENTRIES];
  logic [OFF_W-1:0] entry_end[FTQ_ENTRIES];
  longint unsigned entry_final_at[FTQ_ENTRIES];
  longint unsigned bpu_seq;
  longint unsigned prefetch_seq;
  longint unsigned fetch_seq;
  longint unsigned taken_q[$];
  longint unsigned taken_cycle[$];
  vaddr_t next_pc;
  bit halted;

  typedef struct {
    vaddr_t start;
    int unsigned s0_end;
    int unsigned final_end;
  } script_t;
  script_t script_q[$];
  bit random_mode;

  // address generator knobs
  longint unsigned region_base;
  longint unsigned region_size;
  int unsigned jump_percent;
  int unsigned short_percent;
  int unsigned end_change_percent;
  int unsigned write_percent;
  int unsigned lookahead;
  int unsigned ready_percent;
  int unsigned redirect_percent;
  int unsigned itlb_fault_percent;
  int unsigned poison_percent;
  int unsigned deny_percent;
  bit conflict_mode;

  function automatic int unsigned index_of(longint unsigned s);
    return int'(s % FTQ_ENTRIES);
  endfunction

  function automatic pred_t entry_pred(int unsigned i);
    pred_t p;
    p = '0;
    p.end_off = (cycle >= entry_final_at[i]) ? entry_end[i] : entry_s0_end[i];
    p.taken = 1'b0;
    p.target = entry_start[i] + vaddr_t'(2 * (int'(p.end_off) + 1));
    return p;
  endfunction

  always_comb begin
    if (int'(rd_if.idx) < FTQ_ENTRIES) begin
      rd_if.start = entry_start[rd_if.idx];
      rd_if.pred  = entry_pred(int'(rd_if.idx));
    end else begin
      rd_if.start = '0;
      rd_if.pred  = '0;
    end
  end

  // fence and flush bookkeeping
  longint unsigned flush_cycle;
  bit store_window;
  bit fence_armed;
  longint unsigned fence_at;
  bit inval_all_due;
  longint unsigned inval_all_deadline;
  bit fault_redirect_due;
  longint unsigned fault_redirect_at;
  bit halt_release_due;
  longint unsigned halt_release_at;
  bit blk_stall;
  logic [FTQ_IDX_W-1:0] blk_stall_idx;
  vaddr_t blk_stall_start;
  bit first_after_reset;

  // scripted redirect request
  bit req_redirect;
  redirect_cause_e req_cause;
  vaddr_t req_target;
  logic [PC_W-VA_W-1:0] req_high;

  // first block after a redirect whose target bits 63 to 41 are not a sign extension
  bit wide_armed;
  longint unsigned wide_seq;
  logic [PC_W-VA_W-1:0] wide_high;
  int unsigned cov_wide;
  int unsigned cov_denied;

  // per-cycle decisions
  bit do_redirect;
  redirect_cause_e cur_cause;

  // cache shadow from delivered blocks
  longint unsigned shadow_line[IC_SETS][IC_WAYS];
  bit shadow_valid[IC_SETS][IC_WAYS];
  longint unsigned shadow_taken[IC_SETS][IC_WAYS];
  longint unsigned shadow_report[IC_SETS][IC_WAYS];

  bit trace;

  // coverage
  int unsigned cov_blocks;
  int unsigned cov_cross;
  int unsigned cov_cross_lengthened;
  int unsigned cov_axi_fault;
  int unsigned cov_tlb_fault;
  int unsigned cov_fence;
  int unsigned cov_inval;
  int unsigned cov_interleave;
  int unsigned cov_redirect;
  int unsigned cov_stall;
  int unsigned cov_resets;

  task automatic shadow_clear();
    for (int s = 0; s < IC_SETS; s++) begin
      for (int w = 0; w < IC_WAYS; w++) begin
        shadow_valid[s][w]  = 0;
        shadow_report[s][w] = 0;
      end
    end
  endtask

  task automatic slave_reset();
    for (int i = 0; i < 8; i++) slave_busy[i] = 0;
    beat_shown = 0;
    prev_burst_open = 0;
    outstanding = 0;
    ar_pending = 0;
  endtask

  task automatic stub_reset();
    wide_armed = 0;
    wide_seq = '1;
    bpu_seq = 0;
    prefetch_seq = 0;
    fetch_seq = 0;
    taken_q.delete();
    taken_cycle.delete();
    halted = 0;
    fault_redirect_due = 0;
    halt_release_due = 0;
    blk_stall = 0;
    req_redirect = 0;
    fence_armed = 0;
    store_window = 0;
    inval_all_due = 0;
    for (int i = 0; i < 16; i++) tlb_v[i] = 0;
    for (int i = 0; i < FTQ_ENTRIES; i++) begin
      entry_start[i] = '0;
      entry_s0_end[i] = '0;
      entry_end[i] = '0;
      entry_final_at[i] = 0;
    end
  endtask

  task automatic drive_idle();
    redirect_if.valid = 1'b0;
    redirect_if.cause = CAUSE_MISPREDICT;
    redirect_if.ftq_idx = '0;
    redirect_if.offset = '0;
    redirect_if.target = '0;
    redirect_if.target_wide = 1'b0;
    redirect_if.target_high = '0;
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
    fetch_if.f_valid = 1'b0;
    fetch_if.f_idx = '0;
    fetch_if.f_start = '0;
    fetch_if.pf_valid = 1'b0;
    fetch_if.pf_idx = '0;
    fetch_if.pf_start = '0;
    fetch_if.pf_pred = '0;
    axi_if.arready = 1'b0;
    axi_if.rvalid = 1'b0;
    axi_if.rdata = '0;
    axi_if.rid = '0;
    axi_if.rresp = '0;
    axi_if.rlast = 1'b0;
    blk_if.ready = 1'b0;
    do_redirect = 0;
  endtask

  // next block of the random program path
  function automatic script_t random_block();
    script_t b;
    int unsigned limit;
    vaddr_t start;
    if (chance(jump_percent)) begin
      start = vaddr_t'(region_base + (rnd() % region_size));
      if (conflict_mode)
        start = vaddr_t'(region_base + 'h1000 * below(16) + 'h40 * below(4) + 2 * below(32));
      if (chance(poison_percent)) start = vaddr_t'(POISON_BASE + (rnd() % POISON_SIZE));
      if (chance(itlb_fault_percent)) start[VA_W-1] = 1'b1;
      if (chance(deny_percent)) start = vaddr_t'(DENY_BASE + (rnd() % DENY_SIZE));
    end else begin
      start = next_pc;
    end
    start[0] = 1'b0;
    limit = int'(block_limit(start));
    b.start = start;
    b.final_end = chance(short_percent) ? below(limit) : limit - 1;
    b.s0_end = chance(end_change_percent) ? below(limit) : b.final_end;
    return b;
  endfunction

  task automatic stub_write_block();
    script_t b;
    int unsigned i;
    longint unsigned oldest;
    if (halted) return;
    oldest = taken_q.size() > 0 ? taken_q[0] : fetch_seq;
    if (bpu_seq - oldest >= FTQ_WINDOW || bpu_seq - fetch_seq >= longint'(lookahead)) return;
    if (script_q.size() > 0) begin
      b = script_q.pop_front();
    end else if (random_mode && chance(write_percent)) begin
      b = random_block();
    end else begin
      return;
    end
    i = index_of(bpu_seq);
    entry_start[i] = b.start;
    entry_s0_end[i] = (OFF_W)'(b.s0_end);
    entry_end[i] = (OFF_W)'(b.final_end);
    entry_final_at[i] = cycle + 1;
    next_pc = b.start + vaddr_t'(2 * (b.final_end + 1));
    bpu_seq++;
  endtask

  // expected outcome of a block from its start and final end
  task automatic expect_block(input vaddr_t start, input int unsigned last, output bit fault,
                              output int unsigned fault_off, output bit tlb_fault);
    longint unsigned line0;
    longint unsigned line1;
    longint unsigned pa;
    pa = longint'(start[PA_W-1:0]);
    line0 = pa >> 6;
    line1 = (pa + 2 * last) >> 6;
    fault = 0;
    fault_off = 0;
    tlb_fault = start[VA_W-1] || denied(longint'(start[PA_W-1:0]));
    if (tlb_fault || poisoned(line0)) begin
      fault = 1;
    end else if (line1 != line0 && poisoned(line1)) begin
      fault = 1;
      fault_off = int'(((line1 << 6) - pa) >> 1);
    end
  endtask

  // a line read by a block taken at cycle t can only have been replaced after t, so the report of
  // that replacement is searched from t on and not from the delivery, which may come later
  task automatic shadow_use(longint unsigned line, logic [IC_SET_W-1:0] set,
                            logic [IC_WAY_W-1:0] way, longint unsigned taken_at);
    int unsigned s;
    int unsigned w;
    s = int'(line % IC_SETS);
    w = int'(way);
    if (set !== IC_SET_W'(s)) begin
      fail("line_set", s, set);
      return;
    end
    for (int other = 0; other < IC_WAYS; other++) begin
      if (other != w && shadow_valid[s][other] && shadow_line[s][other] == line
          && shadow_report[s][other] < shadow_taken[s][other])
        fail($sformatf("line %0h in ways %0d and %0d of set %0d", line << 6, other, w, s), other,
             w);
    end
    if (shadow_valid[s][w] && shadow_line[s][w] != line && shadow_report[s][w] < shadow_taken[s][w])
      fail($sformatf("way %0d of set %0d replaced without inval", w, s), shadow_line[s][w] << 6,
           line << 6);
    shadow_valid[s][w] = 1;
    shadow_line[s][w]  = line;
    shadow_taken[s][w] = taken_at;
  endtask

  task automatic check_block();
    longint unsigned seq;
    longint unsigned taken_at;
    int unsigned i;
    int unsigned last;
    bit fault;
    bit tlb_fault;
    int unsigned fault_off;
    int unsigned good;
    longint unsigned pa;
    longint unsigned line0;
    longint unsigned line1;

    if (taken_q.size() == 0) begin
      fail("block delivered that fetch never took or a redirect flushed", 0, {
           blk_if.ftq_idx, blk_if.start});
      return;
    end
    seq = taken_q.pop_front();
    taken_at = taken_cycle.pop_front();
    i = index_of(seq);
    last = int'(entry_end[i]);
    cov_blocks++;
    if (blk_if.ftq_idx !== FTQ_IDX_W'(i)) fail("blk.ftq_idx", i, blk_if.ftq_idx);
    if (blk_if.start !== entry_start[i]) fail("blk.start", entry_start[i], blk_if.start);

    expect_block(entry_start[i], last, fault, fault_off, tlb_fault);
    if (denied(longint'(entry_start[i][PA_W-1:0])) && !entry_start[i][VA_W-1]) cov_denied++;
    if (seq == wide_seq) begin
      fault = 1;
      fault_off = 0;
      tlb_fault = 1;
      cov_wide++;
      if (blk_if.fault_tval !== {wide_high, entry_start[i]})
        fail("blk.fault_tval of a wide target", {wide_high, entry_start[i]}, blk_if.fault_tval);
    end else if (fault && blk_if.fault === 1'b1 && blk_if.fault_tval !== pc_of(
            entry_start[i] + vaddr_t'(2 * fault_off)
        )) begin
      fail("blk.fault_tval", pc_of(entry_start[i] + vaddr_t'(2 * fault_off)), blk_if.fault_tval);
    end
    if (blk_if.fault !== fault)
      fail($sformatf("blk.fault start=%0h end=%0d", entry_start[i], last), fault, blk_if.fault);
    if (fault && blk_if.fault === 1'b1) begin
      if (blk_if.cause !== EXC_INSTR_ACCESS_FAULT)
        fail("blk.cause", EXC_INSTR_ACCESS_FAULT, blk_if.cause);
      if (blk_if.fault_off !== OFF_W'(fault_off))
        fail("blk.fault_off", fault_off, blk_if.fault_off);
      if (tlb_fault) cov_tlb_fault++;
      else cov_axi_fault++;
      if (!fault_redirect_due && !halted) begin
        fault_redirect_due = 1;
        fault_redirect_at  = cycle + 1 + below(6);
      end
    end
    if (tlb_fault) return;

    good = fault ? fault_off : last + 1;
    pa = longint'(entry_start[i][PA_W-1:0]);
    line0 = pa >> 6;
    line1 = (pa + 2 * last) >> 6;
    if (line1 != line0 && good > 0 && ((pa + 2 * (good - 1)) >> 6) == line1) begin
      cov_cross++;
      if (entry_s0_end[i] != entry_end[i] && ((pa + 2 * entry_s0_end[i]) >> 6) == line0)
        cov_cross_lengthened++;
    end

    // bytes are checked unless a store before a pending FENCE.I may have changed them
    if (!store_window) begin
      for (int p = 0; p < int'(good); p++) begin
        logic [15:0] expected;
        expected = mem_parcel(pa + 2 * p);
        if (blk_if.data[16*p+:16] !== expected) begin
          fail($sformatf("blk.data parcel %0d start=%0h end=%0d", p, entry_start[i], last),
               expected, blk_if.data[16*p+:16]);
          break;
        end
      end
    end

    // lines used after a flush must have been read after it
    for (int l = 0; l < 2; l++) begin
      longint unsigned line;
      line = (l == 0) ? line0 : line1;
      if (l == 1 && line1 == line0) break;
      if (good == 0 || (l == 1 && ((pa + 2 * (good - 1)) >> 6) != line1)) break;
      if (!store_window && (!read_cycle.exists(line) || read_cycle[line] < flush_cycle))
        fail($sformatf("line %0h used without a read since the last flush", line << 6), flush_cycle,
             read_cycle.exists(line) ? read_cycle[line] : 0);
      shadow_use(line, blk_if.line_set[l], blk_if.line_way[l], taken_at);
    end
  endtask

  // read data beat of this cycle
  task automatic slave_drive();
    int unsigned eligible[$];
    axi_if.arready = chance(arready_percent);
    if (!beat_shown) begin
      for (int id = 0; id < 8; id++) begin
        if (slave_busy[id] && cycle >= slave_ready_at[id]) eligible.push_back(id);
      end
      if (eligible.size() > 0 && !chance(rgap_percent)) begin
        beat_id = eligible[below(eligible.size())];
        beat_shown = 1;
      end
    end
    if (beat_shown) begin
      axi_if.rvalid = 1'b1;
      axi_if.rid = AXI_ID_W'(beat_id);
      axi_if.rdata = slave_data[beat_id][slave_beat[beat_id]];
      axi_if.rresp = slave_resp[beat_id][slave_beat[beat_id]];
      axi_if.rlast = slave_beat[beat_id] == 3;
    end
  endtask

  // slave handshakes at the end of the cycle
  task automatic slave_sample();
    if (ar_pending && !(axi_if.arvalid === 1'b1 && axi_if.araddr === ar_pending_addr && axi_if.arid === ar_pending_id))
      fail("arvalid dropped or changed before arready", {ar_pending_id, ar_pending_addr}, {
           axi_if.arvalid, axi_if.arid, axi_if.araddr});
    ar_pending = 0;

    if (axi_if.arvalid === 1'b1 && axi_if.arready === 1'b1) begin
      int unsigned id;
      longint unsigned line;
      id   = int'(axi_if.arid);
      line = longint'(axi_if.araddr) >> 6;
      if (axi_if.araddr[5:0] !== 6'd0) fail("araddr alignment", 0, axi_if.araddr);
      if (axi_if.arlen !== 8'd3) fail("arlen", 3, axi_if.arlen);
      if (axi_if.arsize !== 3'd4) fail("arsize", 4, axi_if.arsize);
      if (axi_if.arburst !== 2'd1) fail("arburst", 1, axi_if.arburst);
      if (axi_if.arcache !== 4'b1111) fail("arcache", 4'b1111, axi_if.arcache);
      if (axi_if.arprot !== 3'b111) fail("arprot", 3'b111, axi_if.arprot);
      if (slave_busy[id]) fail("arid reused before rlast", 0, id);
      if (denied(line << 6)) fail("read of a page that the itlb denies", 0, axi_if.araddr);
      for (int other = 0; other < 8; other++) begin
        if (slave_busy[other] && slave_line[other] == line)
          fail("two reads of one line in flight", 0, axi_if.araddr);
      end
      slave_busy[id] = 1;
      slave_line[id] = line;
      slave_beat[id] = 0;
      slave_ready_at[id] = cycle + latency_min + below(latency_span + 1);
      for (int beat = 0; beat < 4; beat++) begin
        for (int p = 0; p < 8; p++)
        slave_data[id][beat][16*p+:16] = mem_parcel((line << 6) + 16 * beat + 2 * p);
        slave_resp[id][beat] = 2'd0;
      end
      if (poisoned(line)) begin
        int unsigned bad;
        bad = below(4);
        slave_resp[id][bad] = chance(50) ? 2'd2 : 2'd3;
        if (chance(30)) for (int beat = 0; beat < 4; beat++) slave_resp[id][beat] = 2'd2;
      end
      read_count[line] = read_count.exists(line) ? read_count[line] + 1 : 1;
      read_cycle[line] = cycle;
      outstanding++;
      if (outstanding > max_outstanding) max_outstanding = outstanding;
      if (outstanding > IC_FILL_BUFS)
        fail("more than eight reads outstanding", IC_FILL_BUFS, outstanding);
    end else if (axi_if.arvalid === 1'b1) begin
      ar_pending = 1;
      ar_pending_addr = axi_if.araddr;
      ar_pending_id = axi_if.arid;
    end

    if (axi_if.rready !== 1'b1) fail("rready low out of reset", 1, axi_if.rready);
    if (beat_shown && axi_if.rready === 1'b1) begin
      if (prev_burst_open && beat_id != prev_beat_id && slave_busy[prev_beat_id]) cov_interleave++;
      prev_beat_id = beat_id;
      prev_burst_open = slave_beat[beat_id] != 3;
      slave_beat[beat_id]++;
      beat_shown = 0;
      if (slave_beat[beat_id] == 4) begin
        slave_busy[beat_id] = 0;
        outstanding--;
      end
    end
  endtask

  // fetch and prefetch view of the stub ftq
  task automatic stub_drive();
    if (do_redirect) return;
    stub_write_block();
    if (fetch_seq < bpu_seq) begin
      fetch_if.f_valid = 1'b1;
      fetch_if.f_idx   = FTQ_IDX_W'(index_of(fetch_seq));
      fetch_if.f_start = entry_start[index_of(fetch_seq)];
    end
    if (prefetch_seq < bpu_seq) begin
      fetch_if.pf_valid = 1'b1;
      fetch_if.pf_idx   = FTQ_IDX_W'(index_of(prefetch_seq));
      fetch_if.pf_start = entry_start[index_of(prefetch_seq)];
      fetch_if.pf_pred  = entry_pred(index_of(prefetch_seq));
    end
  endtask

  task automatic plan_redirect();
    redirect_cause_e cause;
    vaddr_t target;
    bit go;
    logic [PC_W-VA_W-1:0] high;
    go = 0;
    target = vaddr_t'(region_base + (rnd() % region_size));
    cause = CAUSE_MISPREDICT;
    high = '0;
    if (trigger_armed && beat_shown && slave_line[beat_id] == trigger_line && slave_beat[beat_id] == 3) begin
      go = 1;
      trigger_armed = 0;
      trigger_fired = 1;
    end else if (req_redirect) begin
      go = 1;
      cause = req_cause;
      target = req_target;
      high = req_high;
      req_redirect = 0;
    end else if (fence_armed && cycle >= fence_at) begin
      go = 1;
      cause = CAUSE_FENCE_I;
      fence_armed = 0;
    end else if (halt_release_due && cycle >= halt_release_at) begin
      go = 1;
      cause = CAUSE_INTERRUPT;
      halt_release_due = 0;
    end else if (fault_redirect_due && cycle >= fault_redirect_at) begin
      go = 1;
      cause = CAUSE_EXCEPTION;
    end else if (random_mode && !halted && chance(redirect_percent)) begin
      go = 1;
      cause = redirect_cause_e'(below(8));
    end
    if (!go) return;
    target[0] = 1'b0;
    do_redirect = 1;
    cur_cause = cause;
    redirect_if.valid = 1'b1;
    redirect_if.cause = cause;
    redirect_if.ftq_idx = FTQ_IDX_W'(index_of(fetch_seq + FTQ_ENTRIES - 1));
    redirect_if.offset = OFF_W'(below(16));
    if (random_mode && chance(3)) high = (PC_W - VA_W)'(1 + below(1000));
    if (high == '0) high = {(PC_W - VA_W) {target[VA_W-1]}};
    redirect_if.target = target;
    redirect_if.target_high = high;
    redirect_if.target_wide = high != {(PC_W - VA_W) {target[VA_W-1]}};
    wide_armed = redirect_if.target_wide;
    wide_high = high;
    redirect_if.flush_all = cause != CAUSE_PREDECODE;
    redirect_if.inclusive = !(cause inside {CAUSE_EXCEPTION, CAUSE_INTERRUPT, CAUSE_DEBUG_HALT});
    redirect_if.rvc = chance(50);
    next_pc = target;
  endtask

  // a redirect drops every block not yet delivered
  task automatic apply_redirect();
    wide_seq = wide_armed ? fetch_seq : '1;
    wide_armed = 0;
    bpu_seq = fetch_seq;
    prefetch_seq = fetch_seq;
    taken_q.delete();
    taken_cycle.delete();
    blk_stall = 0;
    fault_redirect_due = 0;
    cov_redirect++;
    halted = cur_cause == CAUSE_DEBUG_HALT;
    if (halted) begin
      halt_release_due = 1;
      halt_release_at  = cycle + 5 + below(20);
    end
    if (cur_cause == CAUSE_FENCE_I) begin
      cov_fence++;
      store_window = 0;
      flush_cycle  = cycle;
    end
  endtask

  // stores before a FENCE.I change the lines with reads in flight and a few others
  task automatic start_fence(int unsigned delay);
    for (int id = 0; id < 8; id++) begin
      if (slave_busy[id]) line_version[slave_line[id]] = version_of(slave_line[id]) + 1;
    end
    for (int n = 0; n < 4; n++) begin
      longint unsigned line;
      line = (region_base + (rnd() % region_size)) >> 6;
      line_version[line] = version_of(line) + 1;
    end
    store_window = 1;
    fence_armed = 1;
    fence_at = cycle + delay;
  endtask

  task automatic sample_outputs();
    // fetch side takes
    if (!do_redirect) begin
      if (fetch_if.f_valid && fetch_if.f_take === 1'b1) begin
        taken_q.push_back(fetch_seq);
        taken_cycle.push_back(cycle);
        fetch_seq++;
      end
      if (fetch_if.pf_valid && fetch_if.pf_take === 1'b1) prefetch_seq++;
      if (prefetch_seq < fetch_seq) prefetch_seq = fetch_seq;
    end

    // tlb walks start on fetch-port misses, req comes with the answer
    if (tlb_walks && itlb_fetch_if.req === 1'b1 && !tlb_walking(tlb_answer_vaddr)) begin
      tlb_vpn[tlb_next] = longint'(tlb_answer_vaddr[VA_W-1:12]);
      tlb_v[tlb_next] = 1;
      tlb_ready_at[tlb_next] = cycle + 3 + below(10);
      tlb_next = (tlb_next + 1) % 16;
    end

    slave_sample();

    // inclusion reports, FENCE.I may report in its own cycle
    if (do_redirect && cur_cause == CAUSE_FENCE_I) begin
      inval_all_due = 1;
      inval_all_deadline = cycle + 4;
    end
    if (trace && (inval_if.valid !== 1'b0 || inval_if.all !== 1'b0 || do_redirect))
      $display(
          "trace cycle=%0d redirect=%0d cause=%0d inval valid=%b all=%b set=%0d way=%0d",
          cycle,
          do_redirect,
          cur_cause,
          inval_if.valid,
          inval_if.all,
          inval_if.set,
          inval_if.way
      );
    if (inval_if.valid === 1'b1) begin
      if (inval_if.all === 1'b1) begin
        shadow_clear();
        inval_all_due = 0;
      end else begin
        shadow_report[inval_if.set][inval_if.way] = cycle;
        cov_inval++;
      end
    end
    if (inval_all_due && cycle >= inval_all_deadline) begin
      fail("no inval.all within 4 cycles of FENCE.I", 1, 0);
      inval_all_due = 0;
    end

    // blocks to align
    if (!do_redirect) begin
      if (blk_stall) begin
        if (blk_if.valid !== 1'b1 || blk_if.ftq_idx !== blk_stall_idx || blk_if.start !== blk_stall_start)
          fail("blk changed while ready was low", {blk_stall_idx, blk_stall_start}, {
               blk_if.valid, blk_if.ftq_idx, blk_if.start});
      end
      blk_stall = 0;
      if (blk_if.valid === 1'b1 && blk_if.ready) check_block();
      else if (blk_if.valid === 1'b1) begin
        blk_stall = 1;
        blk_stall_idx = blk_if.ftq_idx;
        blk_stall_start = blk_if.start;
        cov_stall++;
      end
    end

    if (do_redirect) apply_redirect();
  endtask

  // one clock cycle of every model
  task automatic step();
    @(negedge clk);
    cycle++;
    drive_idle();
    if (rst) begin
      if (cycle == 1) return;
      if (axi_if.arvalid !== 1'b0) fail("arvalid in reset", 0, axi_if.arvalid);
      if (axi_if.rready !== 1'b0) fail("rready in reset", 0, axi_if.rready);
      return;
    end
    if (first_after_reset) begin
      first_after_reset = 0;
      #1;
      if (axi_if.arvalid !== 1'b0) fail("arvalid in first cycle after reset", 0, axi_if.arvalid);
      if (axi_if.rready !== 1'b0) fail("rready in first cycle after reset", 0, axi_if.rready);
      return;
    end
    slave_drive();
    plan_redirect();
    stub_drive();
    blk_if.ready = chance(ready_percent);
    #4;
    sample_outputs();
  endtask

  task automatic do_reset(int unsigned length);
    rst = 1'b1;
    for (int c = 0; c < int'(length); c++) step();
    @(posedge clk);
    #1;
    rst = 1'b0;
    slave_reset();
    stub_reset();
    shadow_clear();
    flush_cycle = cycle + 1;
    first_after_reset = 1;
    cov_resets++;
  endtask

  task automatic default_knobs();
    random_mode = 0;
    region_base = MAIN_BASE;
    region_size = 64'h4000;
    jump_percent = 20;
    short_percent = 20;
    end_change_percent = 15;
    write_percent = 90;
    lookahead = 16;
    ready_percent = 100;
    redirect_percent = 0;
    itlb_fault_percent = 0;
    poison_percent = 0;
    deny_percent = 0;
    arready_percent = 100;
    rgap_percent = 0;
    latency_min = 20;
    latency_span = 40;
    tlb_walks = 0;
    conflict_mode = 0;
    trigger_armed = 0;
  endtask

  function automatic bit idle();
    return script_q.size() == 0 && taken_q.size() == 0 && fetch_seq == bpu_seq && outstanding == 0 && !req_redirect &&
        !fence_armed && !fault_redirect_due && !halted;
  endfunction

  task automatic wait_idle(int unsigned limit);
    int unsigned n;
    n = 0;
    while (!idle()) begin
      step();
      n++;
      if (n > limit) begin
        fail($sformatf(
             "no progress: %0d blocks queued, %0d taken, %0d reads outstanding",
             script_q.size(),
             taken_q.size(),
             outstanding
             ), 0, n);
        return;
      end
    end
  endtask

  task automatic add_block(longint unsigned start, int unsigned final_end, int unsigned s0_end);
    script_t b;
    b.start = vaddr_t'(start);
    b.final_end = final_end;
    b.s0_end = s0_end;
    script_q.push_back(b);
  endtask

  function automatic int unsigned reads_of(longint unsigned addr);
    longint unsigned line;
    line = addr >> 6;
    return read_count.exists(line) ? read_count[line] : 0;
  endfunction

  task automatic begin_scenario(string name);
    scenario = name;
    default_knobs();
    do_reset(2);
    read_count.delete();
  endtask

  task automatic expect_reads(longint unsigned addr, int unsigned count);
    if (reads_of(addr) != count)
      fail($sformatf("reads of line %0h", addr & ~64'h3f), count, reads_of(addr));
  endtask

  initial begin
    int unsigned cycles;
    longint unsigned base;
    int unsigned reads_before[6];
    int unsigned fences_before;
    int unsigned crossing_before;
    int unsigned blocks_before;
    longint unsigned rate_start;
    real hit_rate;
    bit pass;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    trace = $test$plusargs("trace");
    rng   = 64'h2545_f491_4f6c_dd1d ^ (longint'(seed) * 64'h9e37_79b9_7f4a_7c15);
    if (rng == 0) rng = 1;
    errors = 0;
    cycle = 0;
    tlb_next = 0;
    max_outstanding = 0;
    flip_serial = 0;
    flip_done = 0;
    wide_armed = 0;
    wide_seq = '1;
    req_high = '0;
    default_knobs();
    drive_idle();
    rst = 1'b1;

    // hit after miss
    begin_scenario("hit_after_miss");
    add_block(MAIN_BASE + 'h100, 15, 15);
    wait_idle(400);
    add_block(MAIN_BASE + 'h100, 15, 15);
    add_block(MAIN_BASE + 'h104, 7, 7);
    wait_idle(400);
    expect_reads(MAIN_BASE + 'h100, 1);

    // eight fill buffers busy
    begin_scenario("fill_buffers_busy");
    max_outstanding = 0;
    latency_min = 60;
    latency_span = 0;
    for (int n = 0; n < 24; n++) add_block(MAIN_BASE + 'h1000 + 64 * n, 15, 15);
    wait_idle(2000);
    if (max_outstanding != IC_FILL_BUFS)
      fail("most reads outstanding at once", IC_FILL_BUFS, max_outstanding);
    for (int n = 0; n < 24; n++) expect_reads(MAIN_BASE + 'h1000 + 64 * n, 1);

    // prefetch and demand fetch of one line
    begin_scenario("prefetch_and_demand");
    latency_min  = 60;
    latency_span = 0;
    add_block(MAIN_BASE + 'h2000, 15, 15);
    add_block(MAIN_BASE + 'h2040, 15, 15);
    add_block(MAIN_BASE + 'h2060, 15, 15);
    add_block(MAIN_BASE + 'h2080, 15, 15);
    wait_idle(1000);
    expect_reads(MAIN_BASE + 'h2000, 1);
    expect_reads(MAIN_BASE + 'h2040, 1);
    expect_reads(MAIN_BASE + 'h2080, 1);

    // FENCE.I with fills in flight
    begin_scenario("fence_i_fills_in_flight");
    latency_min  = 60;
    latency_span = 0;
    for (int n = 0; n < 6; n++) add_block(MAIN_BASE + 'h3000 + 64 * n, 15, 15);
    for (int n = 0; n < 100 && outstanding < 6; n++) step();
    if (outstanding == 0) fail("no reads in flight before FENCE.I", 6, 0);
    arready_percent = 0;
    step();
    for (int n = 0; n < 6; n++) reads_before[n] = reads_of(MAIN_BASE + 'h3000 + 64 * n);
    fences_before = cov_fence;
    start_fence(3);
    for (int n = 0; n < 20 && cov_fence == fences_before; n++) step();
    arready_percent = 100;
    wait_idle(1000);
    for (int n = 0; n < 6; n++) add_block(MAIN_BASE + 'h3000 + 64 * n, 15, 15);
    wait_idle(1000);
    for (int n = 0; n < 6; n++) expect_reads(MAIN_BASE + 'h3000 + 64 * n, reads_before[n] + 1);

    // redirect in the cycle the fill of a flushed block returns
    begin_scenario("redirect_on_fill_return");
    latency_min   = 30;
    latency_span  = 0;
    trigger_line  = (MAIN_BASE + 'h4000) >> 6;
    trigger_armed = 1;
    trigger_fired = 0;
    add_block(MAIN_BASE + 'h4000, 15, 15);
    for (int n = 0; n < 200 && !trigger_fired; n++) step();
    if (!trigger_fired) fail("fill of the flushed block never returned", 1, 0);
    wait_idle(400);
    add_block(MAIN_BASE + 'h4000, 15, 15);
    wait_idle(400);
    expect_reads(MAIN_BASE + 'h4000, 1);

    // error responses
    begin_scenario("error_response");
    base = POISON_BASE;
    while (!poisoned(base >> 6) || poisoned((base >> 6) - 1)) base += 64;
    add_block(base + 'h10, 7, 7);
    wait_idle(400);
    add_block(base - 'h10, 15, 15);
    wait_idle(400);
    add_block(base + 'h10, 7, 7);
    wait_idle(400);
    if (reads_of(base) < 3) fail("reads of a line that returned an error", 3, reads_of(base));
    if (cov_axi_fault < 3) fail("access faults delivered", 3, cov_axi_fault);

    // line-crossing blocks, some lengthened by the final prediction
    begin_scenario("line_crossing");
    crossing_before = cov_cross;
    for (int n = 0; n < 16; n++)
    add_block(MAIN_BASE + 'h5000 + 128 * n + 'h30, 15, (n % 2) ? 7 : 15);
    wait_idle(2000);
    if (cov_cross - crossing_before != 16)
      fail("line-crossing blocks delivered", 16, cov_cross - crossing_before);

    // replacement of valid lines in one set
    begin_scenario("replacement");
    for (int round = 0; round < 3; round++) begin
      for (int n = 0; n < 12; n++) add_block(MAIN_BASE + 'h7000 + 'h1000 * n + 8 * round, 7, 7);
    end
    wait_idle(4000);
    if (cov_inval == 0) fail("replacement reports after 36 blocks over 12 lines of one set", 1, 0);

    // delivery rate on hits, reported and not checked
    begin_scenario("hit_rate");
    for (int n = 0; n < 8; n++) add_block(MAIN_BASE + 'h8000 + 64 * n, 15, 15);
    wait_idle(1000);
    blocks_before = cov_blocks;
    rate_start = cycle;
    for (int n = 0; n < 128; n++)
    add_block(MAIN_BASE + 'h8000 + 64 * (n % 8) + 32 * ((n / 8) % 2), 15, 15);
    wait_idle(2000);
    hit_rate = real'(cov_blocks - blocks_before) / real'(cycle - rate_start);
    expect_reads(MAIN_BASE + 'h8000, 1);

    // backpressure from align
    begin_scenario("align_backpressure");
    ready_percent = 25;
    for (int n = 0; n < 64; n++) add_block(MAIN_BASE + 'h6000 + 38 * n, 15, 15);
    wait_idle(4000);

    // parity errors in data, check bits and tags: the line is dropped, reported and read again
    for (int kind = 0; kind < 4; kind++) begin
      longint unsigned addr;
      int unsigned way;
      int unsigned inval_before;
      begin_scenario($sformatf("parity_%0d", kind));
      addr = MAIN_BASE + 'h9000 + 'h1000 * kind + 'h80;
      add_block(addr, 15, 15);
      wait_idle(400);
      way = IC_WAYS;
      for (int w = 0; w < IC_WAYS; w++) begin
        if (shadow_valid[(addr>>6)%IC_SETS][w] && shadow_line[(addr>>6)%IC_SETS][w] == addr >> 6)
          way = w;
      end
      if (way == IC_WAYS) begin
        fail("line not found after its fill", 1, 0);
        continue;
      end
      flip_tag = kind >= 2;
      flip_set = int'((addr >> 6) % IC_SETS);
      flip_way = way;
      flip_half = below(2);
      flip_bit = (kind == 0) ?
          below(256) : (kind == 1) ? 256 + below(8) : (kind == 2) ? below(PPN_W) : PPN_W;
      if (kind < 2) flip_half = 0;
      flip_serial++;
      step();
      step();
      inval_before = cov_inval;
      add_block(addr, 15, 15);
      wait_idle(400);
      expect_reads(addr, 2);
      if (cov_inval == inval_before) fail("no invalidation reported for a parity error", 1, 0);
    end

    // both lines of a crossing block miss and are requested together
    begin_scenario("two_misses");
    latency_min   = 60;
    latency_span  = 0;
    blocks_before = cov_two_misses;
    add_block(MAIN_BASE + 'ha030, 15, 15);
    wait_idle(600);
    expect_reads(MAIN_BASE + 'ha000, 1);
    expect_reads(MAIN_BASE + 'ha040, 1);
    if (read_cycle[(MAIN_BASE+'ha040)>>6] > read_cycle[(MAIN_BASE+'ha000)>>6] + 4)
      fail("second line of a two-line miss read after the first returned",
           read_cycle[(MAIN_BASE+'ha000)>>6], read_cycle[(MAIN_BASE+'ha040)>>6]);
    if (cov_two_misses == blocks_before) fail("cover two demand fills in one cycle", 1, 0);

    // fills installed while hits go on in other ways
    begin_scenario("install_beside_hits");
    latency_min  = 4;
    latency_span = 2;
    for (int n = 0; n < 4; n++) add_block(MAIN_BASE + 'hb000 + 64 * n, 15, 15);
    wait_idle(1000);
    blocks_before = cov_install_launch;
    for (int n = 0; n < 64; n++) begin
      add_block(MAIN_BASE + 'hb000 + 64 * (n % 4), 15, 15);
      if (n % 8 == 0) add_block(MAIN_BASE + 'hc000 + 64 * n, 15, 15);
    end
    wait_idle(4000);
    if (cov_install_launch == blocks_before) fail("cover a launch beside an install", 1, 0);

    // a line whose fill FENCE.I discarded is read again behind the discarded read
    begin_scenario("fence_i_discard_reread");
    latency_min  = 80;
    latency_span = 0;
    add_block(MAIN_BASE + 'hd000, 15, 15);
    for (int n = 0; n < 100 && outstanding == 0; n++) step();
    for (int n = 0; n < 10; n++) step();
    start_fence(1);
    for (int n = 0; n < 10 && fence_armed; n++) step();
    step();
    blocks_before = cov_behind_discard;
    add_block(MAIN_BASE + 'hd000, 15, 15);
    wait_idle(1000);
    expect_reads(MAIN_BASE + 'hd000, 2);
    if (cov_behind_discard == blocks_before) fail("cover a read held behind a discarded one", 1, 0);

    // a walk up to a denied page prefetches nothing from it
    begin_scenario("denied_page");
    for (int n = 0; n < 4; n++) add_block(DENY_BASE - 'h80 + 32 * n, 15, 15);
    add_block(DENY_BASE + 'h20, 15, 15);
    wait_idle(1000);
    if (cov_denied == 0) fail("cover a denied page", 1, 0);

    // random traffic
    begin_scenario("random");
    random_mode = 1;
    for (int c = 0; c < int'(cycles) && errors < 20; c++) begin
      if (c % 1000 == 0) begin
        case (below(
            4
        ))
          0: region_size = 64'h2000;
          1: region_size = 64'h6000;
          2: region_size = 64'h10000;
          default: region_size = 64'h40000;
        endcase
        region_base = MAIN_BASE + (longint'(below(4)) << 20);
        conflict_mode = chance(30);
        jump_percent = 5 + below(40);
        short_percent = below(40);
        end_change_percent = below(30);
        write_percent = 40 + below(61);
        lookahead = 1 + below(20);
        ready_percent = chance(30) ? 20 + below(60) : 100;
        redirect_percent = below(3);
        itlb_fault_percent = chance(20) ? 3 : 0;
        poison_percent = chance(20) ? 5 : 0;
        deny_percent = chance(20) ? 5 : 0;
        arready_percent = 30 + below(71);
        rgap_percent = below(40);
        tlb_walks = chance(50);
      end
      if (c % 2000 == 1500 && !fence_armed && !store_window) start_fence(1 + below(8));
      if (c % 25000 == 24000) begin
        do_reset(1 + below(3));
        continue;
      end
      step();
    end
    random_mode = 0;
    wait_idle(4000);

    // every case reached
    if (cov_cross == 0) fail("cover line-crossing block", 1, 0);
    if (cov_cross_lengthened == 0) fail("cover block lengthened across a line", 1, 0);
    if (cov_axi_fault == 0) fail("cover access fault from AXI", 1, 0);
    if (cov_tlb_fault == 0) fail("cover access fault from translation", 1, 0);
    if (cov_fence == 0) fail("cover FENCE.I", 1, 0);
    if (cov_inval == 0) fail("cover replacement report", 1, 0);
    if (cov_interleave == 0) fail("cover interleaved read data", 1, 0);
    if (cov_stall == 0) fail("cover align backpressure", 1, 0);
    if (cov_install_launch == 0) fail("cover launch beside an install", 1, 0);
    if (cov_install_held == 0) fail("cover an install held after a redirect", 1, 0);
    if (cov_held_launch == 0) fail("cover a launch beside a held install", 1, 0);
    if (cov_wide == 0) fail("cover a redirect target beyond 41 bits", 1, 0);

    pass = errors == 0;
    $display(
        "%s tb_icache seed=%0d cycles=%0d blocks=%0d crossing=%0d faults=%0d fences=%0d redirects=%0d replaced=%0d hit_blocks_per_cycle=%.2f errors=%0d",
        pass ? "PASS" : "FAIL", seed, cycle, cov_blocks, cov_cross, cov_axi_fault + cov_tlb_fault,
        cov_fence, cov_redirect, cov_inval, hit_rate, errors);
    if (!pass) $fatal(1, "tb_icache failed");
    $finish;
  end

endmodule
