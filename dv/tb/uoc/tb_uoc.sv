module tb_uoc
  import nfe_pkg::*;
#(
    parameter int unsigned UOC_SETS = 64
) ();

  localparam longint unsigned REGION_LO = 64'h1f00;
  localparam longint unsigned REGION_HI = 64'h2100;
  localparam int unsigned RING = 48;
  localparam int unsigned MAX_UOPS = 16;

  logic clk;
  logic rst;
  logic ev_miss;

  nfe_csr_if csr_if ();
  nfe_redirect_if redirect_if ();
  nfe_inval_if inval_if ();
  nfe_uoc_lookup_if lookup_if ();
  nfe_uoc_align_if align_if ();
  nfe_uop_wr_if build_if ();
  nfe_uopq_wr_if stream_if ();

  nfe_uoc #(
      .UOC_SETS(UOC_SETS)
  ) dut (
      .clk_i(clk),
      .rst_i(rst),
      .csr(csr_if.unit),
      .redirect(redirect_if.unit),
      .inval(inval_if.uoc),
      .lookup(lookup_if.uoc),
      .align(align_if.uoc),
      .build(build_if.monitor),
      .stream(stream_if.producer),
      .ev_miss_o(ev_miss)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  assign csr_if.enable = 1'b1;
  assign csr_if.boot_addr = '0;
  assign csr_if.satp = '0;
  assign csr_if.priv = PRIV_S;
  assign csr_if.pmpcfg = '0;
  assign csr_if.pmpaddr = '0;

  // random source
  longint unsigned rng;
  int unsigned seed;
  longint unsigned cycle;
  int unsigned errors;
  string mode;

  function automatic longint unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng;
  endfunction

  function automatic int unsigned below(int unsigned n);
    return (n == 0) ? 0 : int'(rnd() % longint'(n));
  endfunction

  function automatic bit chance(int unsigned per_mille);
    return below(1000) < per_mille;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 8) $display("FAIL tb_uoc seed=%0d cycle=%0d mode=%s %s", seed, cycle, mode, what);
  endtask

  // memory: physical parcels, generated a line at a time as a little program
  logic [15:0] mem[longint unsigned];
  int unsigned line_gen[longint unsigned];

  function automatic logic [31:0] pick_instr(int unsigned kind, int unsigned salt);
    logic [31:0] bits;
    bits = 32'(rnd());
    case (kind)
      0: bits[6:0] = 7'b0110011;
      1: bits[6:0] = 7'b1100011;
      2: begin
        bits[6:0]  = 7'b1101111;
        bits[11:7] = (salt % 2 == 0) ? 5'd0 : 5'd1;
      end
      3: begin
        bits[6:0]   = 7'b1100111;
        bits[14:12] = 3'b000;
        case (salt % 3)
          0: begin
            bits[11:7]  = 5'd0;
            bits[19:15] = 5'd1;
          end
          1: bits[11:7] = 5'd1;
          default: begin
            bits[11:7]  = 5'd0;
            bits[19:15] = 5'd6;
          end
        endcase
      end
      default: bits[6:0] = 7'b0000011;
    endcase
    return bits;
  endfunction

  function automatic void gen_line(longint unsigned line);
    int unsigned p;
    longint unsigned base;
    base = line << 5;
    p = 0;
    line_gen[line] = line_gen.exists(line) ? line_gen[line] + 1 : 1;
    while (p < 32) begin
      int unsigned choice;
      choice = below(100);
      if (choice < 35) begin
        logic [15:0] c;
        c = 16'(rnd());
        if (c[1:0] == 2'b11) c[1:0] = 2'b10;
        if (c[1:0] == 2'b01 && c[15:13] >= 3'b101) c[15:13] = 3'b010;
        mem[base+p] = c;
        p++;
      end else if (choice < 40) begin
        logic [15:0] c;
        c = 16'(rnd());
        c[1:0] = 2'b01;
        c[15:13] = (below(2) == 0) ? 3'b110 : 3'b101;
        mem[base+p] = c;
        p++;
      end else if (choice < 52 && p + 4 <= 32) begin
        logic [31:0] upper;
        logic [31:0] addi;
        logic [ 4:0] rd;
        rd = 5'(5 + below(20));
        upper = {20'(rnd()), rd, (below(2) == 0) ? 7'b0110111 : 7'b0010111};
        addi = {12'(rnd()), rd, 3'b000, rd, 7'b0010011};
        mem[base+p] = upper[15:0];
        mem[base+p+1] = upper[31:16];
        mem[base+p+2] = addi[15:0];
        mem[base+p+3] = addi[31:16];
        p += 4;
      end else begin
        logic [31:0] bits;
        int unsigned kind;
        kind = (choice < 70) ? 0 : (choice < 80) ? 1 : (choice < 86) ? 2 : (choice < 90) ? 3 : 4;
        bits = pick_instr(kind, below(6));
        mem[base+p] = bits[15:0];
        if (p + 1 < 32) mem[base+p+1] = bits[31:16];
        p += 2;
      end
    end
  endfunction

  function automatic logic [15:0] parcel_at(longint unsigned pa);
    longint unsigned index;
    index = pa >> 1;
    if (!mem.exists(index)) gen_line(pa >> 6);
    return mem[index];
  endfunction

  // translation: asid 1 and 2, two virtual pages, global mappings shared
  int unsigned asid_now;
  longint unsigned map_pa[3][2];
  bit map_global[2];
  longint unsigned next_pa_page;

  function automatic int unsigned vpage_index(longint unsigned va);
    return (va >= 64'h2000) ? 1 : 0;
  endfunction

  function automatic longint unsigned translate(longint unsigned va);
    int unsigned v;
    v = vpage_index(va);
    return (map_pa[asid_now][v] << 12) | (va & 64'hfff);
  endfunction

  task automatic remap(int unsigned asid, int unsigned v);
    next_pa_page++;
    map_pa[asid][v] = next_pa_page;
  endtask

  // decoder model
  function automatic br_kind_e kind_of(logic [31:0] bits, bit rvc);
    if (rvc) begin
      if (bits[1:0] == 2'b01 && bits[15:13] == 3'b101) return BR_JUMP;
      if (bits[1:0] == 2'b01 && bits[15:14] == 2'b11) return BR_COND;
      return BR_NONE;
    end
    case (bits[6:0])
      7'b1100011: return BR_COND;
      7'b1101111: return (bits[11:7] == 5'd1 || bits[11:7] == 5'd5) ? BR_CALL : BR_JUMP;
      7'b1100111: begin
        if (bits[11:7] == 5'd1 || bits[11:7] == 5'd5) return BR_ICALL;
        if (bits[19:15] == 5'd1 || bits[19:15] == 5'd5) return BR_RET;
        return BR_IND;
      end
      default: return BR_NONE;
    endcase
  endfunction

  typedef struct {
    longint unsigned va;
    int unsigned len;
    logic [31:0] bits;
    bit rvc;
  } instr_t;

  function automatic instr_t instr_at(longint unsigned va);
    instr_t instr;
    logic [15:0] low;
    instr.va = va;
    low = parcel_at(translate(va));
    instr.rvc = (low[1:0] != 2'b11);
    instr.len = instr.rvc ? 1 : 2;
    instr.bits = instr.rvc ? {16'h0, low} : {parcel_at(translate(va + 2)), low};
    return instr;
  endfunction

  function automatic bit is_upper(instr_t instr);
    return !instr.rvc && (instr.bits[6:0] == 7'b0110111 || instr.bits[6:0] == 7'b0010111) &&
        (instr.bits[11:7] != 0);
  endfunction

  function automatic bit fuses(instr_t upper, instr_t addi);
    return is_upper(upper) && !addi.rvc && addi.bits[6:0] == 7'b0010011 && addi.bits[14:12] ==
        3'b000 && addi.bits[11:7] == upper.bits[11:7] && addi.bits[19:15] == upper.bits[11:7];
  endfunction

  function automatic uop_t uop_of(instr_t instr);
    uop_t uop;
    uop = '0;
    uop.pc = VA_W'(instr.va);
    uop.instr = instr.bits;
    uop.einstr = instr.rvc ? (instr.bits ^ 32'h5a5a_0000) : instr.bits;
    uop.rvc = instr.rvc;
    uop.fu = fu_e'(instr.bits[5:2]);
    uop.br = kind_of(instr.bits, instr.rvc);
    uop.rd = instr.bits[11:7];
    uop.rd_v = instr.bits[7];
    uop.rs1 = instr.bits[19:15];
    uop.rs1_v = instr.bits[15];
    uop.rs2 = instr.bits[24:20];
    uop.rs2_fp = instr.bits[20];
    uop.rs3 = instr.bits[31:27];
    uop.imm = {instr.bits, ~instr.bits};
    return uop;
  endfunction

  // one fetch block with what the rules want of it
  typedef struct {
    int unsigned idx;
    longint unsigned start;
    int unsigned end_off;
    bit taken;
    br_kind_e kind;
    longint unsigned target;
    bit fault;
    longint unsigned first;
    int unsigned count;
    uop_t uops[MAX_UOPS];
    bit straddle;
    longint unsigned next_first;
    bit branch_ok;
    bit fall_through;
    bit correct;
    bit redirect_after;
    int unsigned want;
  } block_t;

  function automatic block_t make_block(int unsigned idx, longint unsigned start,
                                        int unsigned end_off, bit taken, br_kind_e kind,
                                        longint unsigned target, bit fault, longint unsigned first);
    block_t b;
    longint unsigned last;
    longint unsigned va;
    b.idx = idx;
    b.start = start;
    b.end_off = end_off;
    b.taken = taken;
    b.kind = kind;
    b.target = target;
    b.fault = fault;
    b.first = first;
    b.count = 0;
    b.straddle = 0;
    b.branch_ok = 0;
    b.fall_through = !taken;
    b.correct = 0;
    b.redirect_after = 0;
    b.want = 0;
    last = start + 2 * end_off;
    va = first;
    b.next_first = start + 2 * (end_off + 1);
    while (va <= last) begin
      instr_t instr;
      uop_t uop;
      int unsigned span;
      instr = instr_at(va);
      uop   = uop_of(instr);
      span  = instr.len;
      if (is_upper(instr) && va + 4 <= last) begin
        instr_t addi;
        addi = instr_at(va + 4);
        if (fuses(instr, addi)) begin
          uop.fused = 1'b1;
          uop.instr2 = addi.bits;
          uop.imm = uop.imm + {32'h0, addi.bits};
          span = 4;
        end
      end
      uop.offset  = OFF_W'((va - start) / 2);
      uop.ftq_idx = ftq_idx_t'(idx);
      if (uop.br != BR_NONE && va + 2 * span - 2 == last && uop.br == kind) b.branch_ok = 1;
      b.uops[b.count] = uop;
      b.count++;
      va += 2 * span;
    end
    if (va > last + 2) begin
      b.straddle   = 1;
      b.next_first = va;
    end
    if (b.count > 0) begin
      b.uops[b.count-1].last = 1'b1;
      b.uops[b.count-1].pred_taken = taken;
      b.uops[b.count-1].pred_target = VA_W'(taken ? target : start + 2 * (end_off + 1));
    end
    return b;
  endfunction

  // I-cache model, per physical line
  bit line_here[longint unsigned];
  int unsigned line_way[longint unsigned];
  longint unsigned way_owner[64][8];
  bit way_used[64][8];

  // one report per cycle
  bit rep_valid;
  bit rep_all;
  int unsigned rep_set;
  int unsigned rep_way;

  function automatic void evict(longint unsigned line);
    int unsigned set;
    set = int'(line & 63);
    rep_valid = 1;
    rep_all = 0;
    rep_set = set;
    rep_way = line_way[line];
    way_used[set][line_way[line]] = 0;
    line_here[line] = 0;
  endfunction

  // fill one missing line; false when it used the report slot
  function automatic bit ensure_line(longint unsigned line);
    int unsigned set;
    int unsigned way;
    if (line_here.exists(line) && line_here[line]) return 1;
    if (rep_valid) return 0;
    set = int'(line & 63);
    way = 8;
    for (int w = 0; w < 8; w++) if (!way_used[set][w] && way == 8) way = w;
    if (way == 8) begin
      way = below(8);
      evict(way_owner[set][way]);
    end
    way_used[set][way] = 1;
    way_owner[set][way] = line;
    line_here[line] = 1;
    line_way[line] = way;
    return 0;
  endfunction

  task automatic icache_clear();
    foreach (line_here[l]) line_here[l] = 0;
    for (int s = 0; s < 64; s++) for (int w = 0; w < 8; w++) way_used[s][w] = 0;
  endtask

  // the program order of popped blocks decides the predecessor rules
  block_t last_popped;
  bit last_popped_valid;
  bit last_popped_hit;

  function automatic bit last_order_valid();
    return last_popped_valid;
  endfunction

  function automatic bit prev_taken();
    return last_popped.taken;
  endfunction

  function automatic bit prev_was_hit();
    return last_popped_hit;
  endfunction

  function automatic bit prev_straddled();
    return last_popped.straddle;
  endfunction

  // blocks in flight
  function automatic int unsigned decoded_backlog();
    int unsigned n;
    n = 0;
    foreach (order_hit[i]) if (!order_hit[i]) n++;
    return n;
  endfunction

  block_t issued[$];
  block_t order[$];
  bit order_hit[$];
  int unsigned order_pos;
  int unsigned dec_pos;
  int unsigned dec_stall;
  bit have_prev;
  block_t prev;
  bit prev_hit;
  bit issue_stop;
  int unsigned idx_next;
  longint unsigned pc_next;
  bit pc_is_target;
  int unsigned correction_wait;
  int unsigned correction_idx;
  longint unsigned correction_pc;
  int unsigned redirect_wait;
  bit last_pop_valid;
  int unsigned last_pop_idx;

  // statistics
  longint unsigned pops;
  longint unsigned hits;
  longint unsigned streamed_uops;
  longint unsigned resets;
  longint unsigned fences;
  longint unsigned sfences;
  longint unsigned corrections;
  longint unsigned flips;
  longint unsigned s5_hits;
  longint unsigned must_miss_seen;

  // knobs
  int unsigned p_lookup;
  int unsigned p_pop;
  int unsigned p_ready;
  int unsigned p_evict;
  int unsigned p_stray;
  int unsigned p_redirect;
  int unsigned p_fence;
  int unsigned p_sfence;
  int unsigned p_context;
  int unsigned p_reset;
  int unsigned p_flip;
  int unsigned p_fault;
  int unsigned p_stale;

  task automatic model_flush();
    last_popped_valid = 0;
    launched_valid = 0;
    fix_set = 0;
    fixing = 0;
    issued.delete();
    order.delete();
    order_hit.delete();
    order_pos = 0;
    dec_pos = 0;
    have_prev = 0;
    issue_stop = 0;
    correction_wait = 0;
    redirect_wait = 0;
  endtask

  longint unsigned loop_target[8];
  int unsigned loop_next;

  function automatic longint unsigned random_target();
    if (mode == "loop") begin
      loop_next = (loop_next + 1) % 8;
      return loop_target[loop_next];
    end
    return REGION_LO + 2 * longint'(below(int'((REGION_HI - REGION_LO) / 2) - 8));
  endfunction

  // next block of the program, as the predictor would send it
  task automatic next_block(output block_t b);
    longint unsigned start;
    int unsigned limit;
    int unsigned page_left;
    int unsigned end_off;
    bit taken;
    br_kind_e kind;
    longint unsigned target;
    longint unsigned first;
    block_t probe;
    start = pc_next;
    page_left = int'((64'h1000 - (start & 64'hfff)) / 2);
    limit = (page_left < 16) ? page_left : 16;
    first = (have_prev && prev.fall_through && !pc_is_target) ? prev.next_first : start;
    if (first < start) first = start;
    end_off = (below(10) < 7 || mode == "loop") ? limit - 1 : below(limit);
    taken = 0;
    kind = BR_NONE;
    target = 0;
    probe = make_block(idx_next, start, limit - 1, 0, BR_NONE, 0, 0, first);
    if (below(100) < ((mode == "loop") ? 100 : 40)) begin
      for (int i = 0; i < int'(probe.count); i++) begin
        if (probe.uops[i].br != BR_NONE && !taken) begin
          int unsigned span;
          span = probe.uops[i].rvc ? 1 : 2;
          if (probe.uops[i].offset + span - 1 < limit) begin
            taken = 1;
            kind = probe.uops[i].br;
            end_off = probe.uops[i].offset + span - 1;
          end
        end
      end
      if (taken && below(1000) < p_stale) kind = br_kind_e'((kind % 6) + 1);
    end
    if (taken) target = random_target();
    b = make_block(idx_next, start, end_off, taken, kind, target, chance(p_fault), first);
    if (!taken && below(1000) < p_stale && b.count > 0 && !b.straddle) begin
      b.taken = 1;
      b.kind = BR_JUMP;
      b.target = random_target();
      b.branch_ok = (b.uops[b.count-1].br == BR_JUMP) && !b.uops[b.count-1].fused &&
          (b.uops[b.count-1].offset + (b.uops[b.count-1].rvc ? 1 : 2) - 1 == b.end_off);
      b.correct = !b.branch_ok;
      b.uops[b.count-1].pred_taken = 1'b1;
      b.uops[b.count-1].pred_target = VA_W'(b.target);
    end
    if (!b.taken && start + 2 * (b.end_off + 1) + 32 >= REGION_HI) b.redirect_after = 1;
    idx_next = (idx_next + 1) % RING;
    pc_is_target = b.taken;
    pc_next = b.taken ? b.target : start + 2 * (b.end_off + 1);
    prev = b;
    have_prev = 1;
  endtask

  // driven inputs
  logic lk_valid;
  ftq_idx_t lk_idx;
  vaddr_t lk_start;
  pred_t lk_pred;
  logic lk_fault;
  logic lk_cross;
  logic [1:0][IC_SET_W-1:0] lk_set;
  logic [1:0][IC_WAY_W-1:0] lk_way;
  logic lk_global;

  logic lk_read;
  vaddr_t lk_read_start;
  logic [ASID_W-1:0] lk_read_asid;

  assign lookup_if.read = lk_read;
  assign lookup_if.read_start = lk_read_start;
  assign lookup_if.valid = lk_valid;
  assign lookup_if.ftq_idx = lk_idx;
  assign lookup_if.start = lk_start;
  assign lookup_if.pred = lk_pred;
  assign lookup_if.fault = lk_fault;
  assign lookup_if.translated = 1'b1;
  assign lookup_if.asid = lk_read_asid;
  assign lookup_if.level = 2'd0;
  assign lookup_if.global_page = lk_global;
  assign lookup_if.line_cross = lk_cross;
  assign lookup_if.line_set = lk_set;
  assign lookup_if.line_way = lk_way;

  logic r_valid;
  redirect_cause_e r_cause;
  ftq_idx_t r_idx;
  logic r_flush_all;
  logic [PC_W-1:0] r_vaddr;
  logic [ASID_W-1:0] r_asid;
  logic r_rs1_zero;
  logic r_rs2_zero;

  assign redirect_if.valid = r_valid;
  assign redirect_if.cause = r_cause;
  assign redirect_if.ftq_idx = r_idx;
  assign redirect_if.offset = '0;
  assign redirect_if.target = '0;
  assign redirect_if.flush_all = r_flush_all;
  assign redirect_if.inclusive = 1'b1;
  assign redirect_if.kind = BR_NONE;
  assign redirect_if.taken = 1'b0;
  assign redirect_if.rvc = 1'b0;
  assign redirect_if.br_target = '0;
  assign redirect_if.sfence_vaddr = r_vaddr;
  assign redirect_if.sfence_asid = r_asid;
  assign redirect_if.sfence_rs1_zero = r_rs1_zero;
  assign redirect_if.sfence_rs2_zero = r_rs2_zero;
  assign redirect_if.halted = 1'b0;

  assign inval_if.valid = rep_valid;
  assign inval_if.all = rep_all;
  assign inval_if.set = IC_SET_W'(rep_set);
  assign inval_if.way = IC_WAY_W'(rep_way);

  logic pop;
  logic fixing;
  bit fix_set;
  logic s_valid;
  logic s_straddle;
  ftq_idx_t s_idx;

  localparam int unsigned FREE_W = $clog2(UOPQ_IN_W + 1);

  logic queue_open;
  ftq_idx_t queue_expect;
  logic [FREE_W-1:0] queue_free;
  logic b_valid;
  logic [UOPQ_IN_W-1:0] b_v;
  uop_t [UOPQ_IN_W-1:0] b_uop;
  ftq_idx_t b_idx;
  logic b_end;

  assign align_if.dec_pop = pop;
  assign align_if.dec_fix = fixing;
  assign align_if.str_valid = s_valid;
  assign align_if.str_ftq_idx = s_idx;
  assign align_if.str_straddle = s_straddle;
  assign stream_if.open = queue_open;
  assign stream_if.expect_idx = queue_expect;
  assign stream_if.free = queue_free;
  assign build_if.valid = b_valid;
  assign build_if.ready = 1'b1;
  assign build_if.uop_v = b_v;
  assign build_if.uop = b_uop;
  assign build_if.ftq_idx = b_idx;
  assign build_if.block_end = b_end;

  // the tag compare and data read take the launch; the rest of the lookup follows a cycle later
  block_t launched;
  bit launched_valid;

  task automatic launch_lookup(block_t b);
    lk_read = 1;
    lk_read_start = VA_W'(b.start);
    lk_read_asid = ASID_W'(asid_now);
    launched = b;
    launched_valid = 1;
  endtask

  // lookup of one block
  task automatic drive_lookup(block_t b);
    longint unsigned pa;
    longint unsigned line0;
    int unsigned s;
    pa = translate(b.start);
    line0 = pa >> 6;
    s = int'((b.start >> 1) & 15);
    lk_valid = 1;
    lk_idx = ftq_idx_t'(b.idx);
    lk_start = VA_W'(b.start);
    lk_pred = '0;
    lk_pred.end_off = OFF_W'(b.end_off);
    lk_pred.taken = b.taken;
    lk_pred.taken_slot = 1'b1;
    lk_pred.slot[1].v = b.taken;
    lk_pred.slot[1].kind = b.kind;
    lk_pred.slot[1].end_off = OFF_W'(b.end_off);
    lk_pred.target = VA_W'(b.taken ? b.target : b.start + 2 * (b.end_off + 1));
    lk_fault = b.fault;
    lk_cross = b.start[5] && ((line0 & 63) != 63) && (s + b.end_off >= 16);
    lk_set[0] = IC_SET_W'(line0);
    lk_way[0] = IC_WAY_W'(line_way[line0]);
    lk_set[1] = lk_cross ? IC_SET_W'(line0 + 1) : IC_SET_W'(line0);
    lk_way[1] = lk_cross ? IC_WAY_W'(line_way[line0+1]) : IC_WAY_W'(line_way[line0]);
    lk_global = map_global[vpage_index(b.start)];
  endtask

  function automatic bit lines_ready(block_t b);
    longint unsigned line0;
    int unsigned s;
    bit ok;
    line0 = translate(b.start) >> 6;
    s = int'((b.start >> 1) & 15);
    ok = ensure_line(line0);
    if (ok && b.start[5] && ((line0 & 63) != 63) && (s + b.end_off >= 16))
      ok = ensure_line(line0 + 1);
    return ok;
  endfunction

  block_t pending;
  bit pending_valid;

  // one cycle of stimulus and checks; inputs change on the falling edge
  task automatic step();
    block_t head;
    lk_valid = 0;
    lk_read = 0;
    if (fix_set) fixing = 1;
    fix_set = 0;
    r_valid = 0;
    r_flush_all = 0;
    r_cause = CAUSE_MISPREDICT;
    r_idx = '0;
    r_vaddr = '0;
    r_asid = '0;
    r_rs1_zero = 1;
    r_rs2_zero = 1;
    rep_valid = 0;
    rep_all = 0;
    pop = 0;
    s_valid = 0;
    queue_open = 0;
    queue_expect = '0;
    queue_free = '0;
    b_valid = 0;
    b_v = '0;
    b_uop = '0;
    b_end = 0;

    // reset in mid-traffic, and a lookup in the first cycle after it
    if (!rst && chance(p_reset)) begin
      rst = 1;
      resets++;
    end else if (rst) begin
      rst = 0;
      model_flush();
      icache_clear();
      pc_next = random_target();
      pc_is_target = 1;
      pending_valid = 0;
    end

    // events timed to the read or the rewrite of a filled line
    if ((fill_event != 0) && ((fill_event == 1) ? dut.u_build.fill_read : dut.u_build.fill_rd_q)) begin
      if (fill_event == 3) begin
        force_fence = 1;
      end else begin
        force_evict = 1;
        force_evict_line = translate(64'h1f00) >> 6;
      end
      fill_event = 0;
      fill_events++;
    end

    // forced events of the directed scenarios
    if (force_evict) begin
      force_evict = 0;
      if (line_here.exists(force_evict_line) && line_here[force_evict_line])
        evict(force_evict_line);
    end
    if (force_redirect || force_fence || force_sfence) begin
      r_valid = 1;
      r_flush_all = 1;
      r_idx = ftq_idx_t'(last_pop_valid ? last_pop_idx : 0);
      if (force_fence) begin
        r_cause   = CAUSE_FENCE_I;
        rep_valid = 1;
        rep_all   = 1;
        fences++;
      end else if (force_sfence) begin
        r_cause = CAUSE_SFENCE_VMA;
        r_rs1_zero = 0;
        r_rs2_zero = 1;
        r_vaddr = force_sfence_va;
        remap(asid_now, vpage_index(force_sfence_va));
        if (map_global[vpage_index(force_sfence_va)]) begin
          map_pa[3-asid_now][vpage_index(force_sfence_va)] =
              map_pa[asid_now][vpage_index(force_sfence_va)];
        end
        if (force_sfence_va < 64'h2000) fill_plain(64'h1f00, 64'h2000);
        else fill_plain(64'h2000, 64'h2100);
        sfences++;
      end
      force_redirect = 0;
      force_fence = 0;
      force_sfence = 0;
    end

    // redirects
    if (!rst && r_valid) begin
    end else if (!rst && correction_wait != 0) begin
      correction_wait--;
      if (correction_wait == 0) begin
        r_valid = 1;
        r_cause = CAUSE_PREDECODE;
        r_idx   = ftq_idx_t'(correction_idx);
        corrections++;
      end
    end else if (!rst && redirect_wait != 0) begin
      redirect_wait--;
      if (redirect_wait == 0) begin
        r_valid = 1;
        r_flush_all = 1;
        r_idx = ftq_idx_t'(last_pop_valid ? last_pop_idx : 0);
      end
    end else if (!rst && chance(p_redirect + p_fence + p_sfence + p_context)) begin
      int unsigned pick;
      r_valid = 1;
      r_flush_all = 1;
      r_idx = ftq_idx_t'(last_pop_valid ? last_pop_idx : 0);
      pick = below(p_redirect + p_fence + p_sfence + p_context);
      if (pick < p_redirect) begin
        r_cause = CAUSE_MISPREDICT;
      end else if (pick < p_redirect + p_fence) begin
        r_cause   = CAUSE_FENCE_I;
        rep_valid = 1;
        rep_all   = 1;
        fences++;
      end else if (pick < p_redirect + p_fence + p_sfence) begin
        int unsigned v;
        int unsigned a;
        r_cause = CAUSE_SFENCE_VMA;
        r_rs1_zero = below(2) == 0;
        r_rs2_zero = below(2) == 0;
        v = below(2);
        a = 1 + below(2);
        r_vaddr = (v == 0) ? 64'h1f40 : 64'h2080;
        r_asid = ASID_W'(a);
        sfences++;
        for (int asid = 1; asid <= 2; asid++) begin
          for (int vp = 0; vp < 2; vp++) begin
            bit hit_addr;
            bit hit_asid;
            hit_addr = r_rs1_zero || (vp == v);
            hit_asid = r_rs2_zero || (!map_global[vp] && asid == a);
            if (hit_addr && hit_asid) begin
              if (map_global[vp]) begin
                remap(1, vp);
                map_pa[2][vp] = map_pa[1][vp];
              end else begin
                remap(asid, vp);
              end
            end
          end
        end
      end else begin
        r_cause  = CAUSE_CONTEXT;
        asid_now = 3 - asid_now;
      end
    end

    if (r_valid && r_flush_all) begin
      model_flush();
      dec_wait = 0;
      idx_next = (int'(r_idx) + 1) % RING;
      pc_next = random_target();
      pc_is_target = 1;
      pending_valid = 0;
      if (r_cause == CAUSE_FENCE_I) begin
        icache_clear();
        if (below(2) == 0) begin
          longint unsigned line;
          line = translate(random_target()) >> 6;
          gen_line(line);
        end
      end
    end else if (r_valid) begin
      // predecode correction: everything after the named block goes
      while (issued.size() > 0) void'(issued.pop_back());
      while (order.size() > 0 && order[order.size()-1].idx != correction_idx) begin
        void'(order.pop_back());
        void'(order_hit.pop_back());
      end
      launched_valid = 0;
      idx_next = (correction_idx + 1) % RING;
      pc_next = correction_pc;
      pc_is_target = 1;
      have_prev = 0;
      issue_stop = 0;
      pending_valid = 0;
      last_popped_valid = 0;
    end

    // I-cache replacement and stray reports
    if (!rst && !rep_valid && chance(p_evict)) begin
      longint unsigned lines[$];
      foreach (line_here[l]) if (line_here[l]) lines.push_back(l);
      if (lines.size() > 0) begin
        longint unsigned victim;
        longint unsigned pending_line;
        victim = lines[below(lines.size())];
        evict(victim);

        // the micro-ops of a block waiting for its lookup were taken from memory already, so a
        // line that it reads keeps its bytes
        pending_line = translate(pending.start) >> 6;
        if (below(2) == 0 &&
            !(pending_valid && (victim == pending_line || victim == pending_line + 1)))
          gen_line(victim);
      end
    end
    if (!rst && !rep_valid && chance(p_stray)) begin
      rep_valid = 1;
      rep_set   = below(64);
      rep_way   = below(8);
      if (way_used[rep_set][rep_way]) rep_valid = 0;
    end

    // parity flip in a stored tag or line
    if (!rst && chance(p_flip)) flip_one();

    // tag stage of the block launched in the cycle before, dropped by a redirect
    if (launched_valid) begin
      if (!rst && !r_valid) begin
        drive_lookup(launched);
        issued.push_back(launched);
        if (report_with_lookup && !rep_valid) begin
          evict(translate(launched.start) >> 6);
          report_with_lookup = 0;
        end
      end
      launched_valid = 0;
    end
    if (r_valid) fixing = 0;

    // launch
    if (!rst && !r_valid && !issue_stop && issued.size() < 3 && chance(p_lookup)) begin
      if (!pending_valid && directed) begin
        if (script.size() > 0) begin
          script_block(pending);
          pending_valid = 1;
        end
      end else if (!pending_valid) begin
        next_block(pending);
        pending_valid = 1;
      end
      if (pending_valid && lookup_with_write && !(dut.wr_valid && (dut.wr_set == write_set_of(pending)))) begin
        // held for a line write of its own set
      end else if (pending_valid && lines_ready(pending)) begin
        if (lookup_with_write) lookup_at_write = 1;
        lookup_with_write = 0;
        launch_lookup(pending);
        pending_valid = 0;
        if (pending.fault || pending.correct || pending.redirect_after) issue_stop = 1;
      end
    end

    #1;

    // the held lookup must still meet the write once the inputs have settled
    if (lookup_at_write) begin
      lookup_at_write = 0;
      if (dut.wr_valid && (dut.wr_set == dut.lk_set[0])) write_meetings++;
    end

    // decisions
    if (!rst && !r_valid && align_if.dec_valid) begin
      head = issued[0];
      if (issued.size() == 0) begin
        fail("decision without a looked-up block");
      end else if (align_if.dec_ftq_idx != ftq_idx_t'(head.idx)) begin
        fail($sformatf("decision for %0d, expected %0d", align_if.dec_ftq_idx, head.idx));
      end else if (chance(p_pop) && correction_wait == 0 && decoded_backlog() < 4) begin
        bit must_miss;
        bit after_decoded;
        bit skip;
        after_decoded = last_order_valid() && head.first == head.start && !prev_taken() &&
            !prev_was_hit() && !prev_straddled();
        must_miss = head.fault || (head.count == 0) || (head.taken && !head.branch_ok) ||
            after_decoded;
        skip = last_order_valid() && prev_was_hit() && head.first != head.start;
        if (must_miss) must_miss_seen++;
        pop = 1;
        pops++;
        last_pop_valid = 1;
        last_pop_idx   = head.idx;
        if (head.want == 1 && !align_if.dec_hit)
          fail($sformatf("block %0d at %0h missed, expected a hit", head.idx, head.start));
        if (head.want == 2 && align_if.dec_hit)
          fail($sformatf("block %0d at %0h hit, expected a miss", head.idx, head.start));
        if (head.want != 0) checks++;
        if (align_if.dec_hit) begin
          hits++;
          if (must_miss)
            fail($sformatf("block %0d at %0h hit but must miss", head.idx, head.start));
          if (last_order_valid() && !prev_was_hit() && prev_straddled()) s5_hits++;
        end else begin
          if (align_if.dec_skip != skip) begin
            fail($sformatf("block %0d dec_skip %0d expected %0d", head.idx, align_if.dec_skip, skip
                 ));
          end
          s_valid = 1;
          s_idx = ftq_idx_t'(head.idx);
          s_straddle = head.straddle;
          if (head.correct) begin
            fix_set = 1;
            correction_wait = 2;
            correction_idx  = head.idx;
            correction_pc   = head.start + 2 * (head.end_off + 1);
          end
        end
        if (head.fault || head.redirect_after) redirect_wait = 3;
        order.push_back(head);
        order_hit.push_back(align_if.dec_hit);
        // align and the two decode stages put at least two cycles between the pop and the
        // first decoded micro-op
        if (!align_if.dec_hit && decoded_backlog() == 1) dec_wait = 2 + dec_delay;
        last_popped = head;
        last_popped_valid = 1;
        last_popped_hit = align_if.dec_hit;
        void'(issued.pop_front());
      end
    end

    #1;

    // micro-op queue: the oldest block goes first, from either path
    if (!rst && order.size() > 0 && !(r_valid && r_flush_all)) begin
      if (order_hit[0]) begin
        queue_open = 1;
        queue_expect = ftq_idx_t'(order[0].idx);
        queue_free = chance(p_ready) ? FREE_W'(UOPQ_IN_W) : '0;
      end else if (dec_stall > 0 || dec_wait > 0) begin
        if (dec_wait > 0) dec_wait--;
        if (dec_stall > 0) dec_stall--;
      end else begin
        int unsigned n;
        n = 1 + below(6);
        b_valid = 1;
        b_idx = ftq_idx_t'(order[0].idx);
        for (int lane = 0; lane < 6; lane++) begin
          if (lane < int'(n) && dec_pos < order[0].count) begin
            b_v[lane]   = 1'b1;
            b_uop[lane] = order[0].uops[dec_pos];
            dec_pos++;
          end
        end
        if (dec_pos >= order[0].count) begin
          b_end   = 1;
          dec_pos = 0;
          void'(order.pop_front());
          void'(order_hit.pop_front());
        end
        dec_stall = directed ? dec_delay : below(3);
      end
    end

    if (stream_if.held) begin
      bit known;
      known = 0;
      foreach (order[i])
      if (order_hit[i] && ftq_idx_t'(order[i].idx) == stream_if.ftq_idx) known = 1;
      foreach (issued[i]) if (ftq_idx_t'(issued[i].idx) == stream_if.ftq_idx) known = 1;
      if (!known && !r_valid)
        fail($sformatf("stream write of block %0d without a hit", stream_if.ftq_idx));
    end

    #1;

    if (stream_if.valid) begin
      for (int lane = 0; lane < UOPQ_IN_W; lane++) begin
        if (stream_if.uop_v[lane]) begin
          if (order_pos >= order[0].count) begin
            fail($sformatf("block %0d streams more than %0d micro-ops", order[0].idx, order[0].count
                 ));
          end else if (stream_if.uop[lane] !== order[0].uops[order_pos]) begin
            fail($sformatf(
                 "block %0d micro-op %0d at %0h: got pc %0h instr %0h fused %0d off %0d last %0d pt %0d tg %0h, expected pc %0h instr %0h fused %0d off %0d last %0d pt %0d tg %0h",
                 order[0].idx,
                 order_pos,
                 order[0].start,
                 stream_if.uop[lane].pc,
                 stream_if.uop[lane].instr,
                 stream_if.uop[lane].fused,
                 stream_if.uop[lane].offset,
                 stream_if.uop[lane].last,
                 stream_if.uop[lane].pred_taken,
                 stream_if.uop[lane].pred_target,
                 order[0].uops[order_pos].pc,
                 order[0].uops[order_pos].instr,
                 order[0].uops[order_pos].fused,
                 order[0].uops[order_pos].offset,
                 order[0].uops[order_pos].last,
                 order[0].uops[order_pos].pred_taken,
                 order[0].uops[order_pos].pred_target
                 ));
          end
          order_pos++;
          streamed_uops++;
        end
      end
      if (stream_if.block_end) begin
        if (order_pos != order[0].count) begin
          fail($sformatf(
               "block %0d ends after %0d of %0d micro-ops", order[0].idx, order_pos, order[0].count
               ));
        end
        order_pos = 0;
        void'(order.pop_front());
        void'(order_hit.pop_front());
      end
    end
  endtask

  // parity flips through the arrays of the design
  task automatic flip_one();
    int unsigned s;
    int unsigned w;
    s = below(UOC_SETS);
    w = below(6);
    if (!dut.u_tags.valid_q[s][w]) return;
    flips++;
    if (below(4) == 0) begin
      int unsigned bit_index;
      bit_index = below($bits(nfe_uoc_pkg::uoc_tag_t));
      dut.u_tags.tag_q[s][w][bit_index] = !dut.u_tags.tag_q[s][w][bit_index];
    end else if (below(3) == 0) begin
      flip_meta(s, w, below($bits(nfe_uoc_pkg::uoc_meta_t)));
    end else begin
      int unsigned bit_index;
      bit_index = below(nfe_uoc_pkg::LINE_BITS);
      flip_data(s, w, bit_index);
    end
  endtask

  task automatic flip_meta(int unsigned s, int unsigned w, int unsigned bit_index);
    int unsigned row;
    row = s / 2;
    if (s % 2 == 0) begin
      case (w)
        0: dut.u_tags.g_meta_bank[0].g_way[0].u_meta.g_flops.mem[row][bit_index] ^= 1'b1;
        1: dut.u_tags.g_meta_bank[0].g_way[1].u_meta.g_flops.mem[row][bit_index] ^= 1'b1;
        2: dut.u_tags.g_meta_bank[0].g_way[2].u_meta.g_flops.mem[row][bit_index] ^= 1'b1;
        3: dut.u_tags.g_meta_bank[0].g_way[3].u_meta.g_flops.mem[row][bit_index] ^= 1'b1;
        4: dut.u_tags.g_meta_bank[0].g_way[4].u_meta.g_flops.mem[row][bit_index] ^= 1'b1;
        default: dut.u_tags.g_meta_bank[0].g_way[5].u_meta.g_flops.mem[row][bit_index] ^= 1'b1;
      endcase
    end else begin
      case (w)
        0: dut.u_tags.g_meta_bank[1].g_way[0].u_meta.g_flops.mem[row][bit_index] ^= 1'b1;
        1: dut.u_tags.g_meta_bank[1].g_way[1].u_meta.g_flops.mem[row][bit_index] ^= 1'b1;
        2: dut.u_tags.g_meta_bank[1].g_way[2].u_meta.g_flops.mem[row][bit_index] ^= 1'b1;
        3: dut.u_tags.g_meta_bank[1].g_way[3].u_meta.g_flops.mem[row][bit_index] ^= 1'b1;
        4: dut.u_tags.g_meta_bank[1].g_way[4].u_meta.g_flops.mem[row][bit_index] ^= 1'b1;
        default: dut.u_tags.g_meta_bank[1].g_way[5].u_meta.g_flops.mem[row][bit_index] ^= 1'b1;
      endcase
    end
  endtask

  task automatic flip_data(int unsigned s, int unsigned w, int unsigned bit_index);
    int unsigned row;
    row = s / 2;
    if (s % 2 == 0) begin
      case (w)
        0: dut.g_bank[0].g_way[0].u_data.g_flops.mem[row][bit_index] ^= 1'b1;
        1: dut.g_bank[0].g_way[1].u_data.g_flops.mem[row][bit_index] ^= 1'b1;
        2: dut.g_bank[0].g_way[2].u_data.g_flops.mem[row][bit_index] ^= 1'b1;
        3: dut.g_bank[0].g_way[3].u_data.g_flops.mem[row][bit_index] ^= 1'b1;
        4: dut.g_bank[0].g_way[4].u_data.g_flops.mem[row][bit_index] ^= 1'b1;
        default: dut.g_bank[0].g_way[5].u_data.g_flops.mem[row][bit_index] ^= 1'b1;
      endcase
    end else begin
      case (w)
        0: dut.g_bank[1].g_way[0].u_data.g_flops.mem[row][bit_index] ^= 1'b1;
        1: dut.g_bank[1].g_way[1].u_data.g_flops.mem[row][bit_index] ^= 1'b1;
        2: dut.g_bank[1].g_way[2].u_data.g_flops.mem[row][bit_index] ^= 1'b1;
        3: dut.g_bank[1].g_way[3].u_data.g_flops.mem[row][bit_index] ^= 1'b1;
        4: dut.g_bank[1].g_way[4].u_data.g_flops.mem[row][bit_index] ^= 1'b1;
        default: dut.g_bank[1].g_way[5].u_data.g_flops.mem[row][bit_index] ^= 1'b1;
      endcase
    end
  endtask

  bit trace;
  int unsigned min_hit;

  // directed scenarios: scripted blocks, forced events and expected outcomes
  typedef struct {
    longint unsigned start;
    int unsigned end_off;
    int unsigned want;
  } step_t;

  bit directed;
  bit scenario_done;
  step_t script[$];
  bit report_with_lookup;
  bit lookup_with_write;
  bit lookup_at_write;
  int unsigned write_meetings;

  function automatic logic [$clog2(UOC_SETS)-1:0] write_set_of(block_t b);
    return ($clog2(UOC_SETS))'(b.start >> 5);
  endfunction

  // appends that filled the chain's last line, and the valid lines of one set
  int unsigned fills;
  int unsigned fill_event;
  int unsigned fill_events;

  always @(posedge clk) begin
    if (!rst && dut.u_build.fill) fills++;
  end

  function automatic int unsigned lines_in_set(longint unsigned va);
    int unsigned count;
    count = 0;
    for (int w = 0; w < UOC_WAYS; w++) count += dut.u_tags.valid_q[(va>>5)%UOC_SETS][w];
    return count;
  endfunction
  int unsigned dec_delay;
  int unsigned dec_wait;
  longint unsigned checks;

  task automatic script_block(output block_t b);
    step_t next;
    next = script.pop_front();
    b = make_block(idx_next, next.start, next.end_off, 0, BR_NONE, 0, 0, next.start);
    b.want = next.want;
    idx_next = (idx_next + 1) % RING;
  endtask

  // the main loop steps every cycle; a scenario waits and sets flags between the steps
  task automatic tick(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // a redirect before every scripted block makes each one a redirect target
  task automatic run_block(longint unsigned start, int unsigned end_off, int unsigned want);
    step_t next;
    force_redirect = 1;
    tick(1);
    next.start = start;
    next.end_off = end_off;
    next.want = want;
    script.push_back(next);
    tick(40);

    // the decoder model may take longer than that over a block of small groups, and the
    // next block's redirect would drop the build
    for (int i = 0, quiet = 0; i < 200 && quiet < 3; i++) begin
      tick(1);
      if (script.size() > 0 || order.size() > 0 || dut.u_build.busy_q || dut.u_build.pend_q)
        quiet = 0;
      else quiet++;
    end
  endtask

  task automatic put32(longint unsigned va, logic [31:0] bits);
    mem[translate(va)>>1] = bits[15:0];
    mem[(translate(va)>>1)+1] = bits[31:16];
  endtask

  task automatic put16(longint unsigned va, logic [15:0] bits);
    mem[translate(va)>>1] = bits;
  endtask

  // plain instructions over a range: RVC adds and 32-bit ALU operations
  task automatic fill_plain(longint unsigned from, longint unsigned upto);
    void'(parcel_at(translate(from)));
    void'(parcel_at(translate(upto)));
    for (longint unsigned va = from; va < upto; va += 2) put16(va, 16'h0505);
  endtask

  task automatic evict_va(longint unsigned va);
    force_evict = 1;
    force_evict_line = translate(va) >> 6;
    tick(1);
  endtask

  // replacement order
  // windows 4 KiB apart fall in micro-op cache set 0 at every size and alias one plain physical
  // line, so a block of six RVC parcels from a window start fills exactly one line
  localparam int unsigned UOC_WAYS = 6;

  function automatic longint unsigned replace_va(int unsigned window);
    return 64'h2000 + 64'h1000 * longint'(window);
  endfunction

  task automatic replace_block(int unsigned window, int unsigned want);
    run_block(replace_va(window), 5, want);
  endtask

  // fence.i clears every valid bit. The fence may regenerate a line of the region, so the plain
  // fill is written again once the fence has been stepped.
  task automatic replace_clear();
    force_fence = 1;
    tick(3);
    fill_plain(64'h1f00, 64'h2100);
  endtask

  // old windows 0 to 5 take the invalid ways, then new windows 6 to 11 are built once each and
  // never streamed, so new window 6 + i takes the i-th way in turn after the pointer
  task automatic replace_fill_twice();
    for (int i = 0; i < UOC_WAYS; i++) replace_block(i, 2);
    for (int i = 0; i < UOC_WAYS; i++) replace_block(UOC_WAYS + i, 2);
  endtask

  bit force_redirect;
  bit force_evict;
  longint unsigned force_evict_line;
  bit force_fence;
  bit force_sfence;
  longint unsigned force_sfence_va;

  task automatic scenario(string name);
    directed = 1;
    fill_plain(64'h1f00, 64'h2100);
    case (name)
      "uoc_incl_cross_line_evict", "uoc_build_tail_way_in_decode",
      "uoc_incl_cross_line_build_drop": begin
        // block 1f70..1f8e reads lines 1f40 and 1f80, its 32-bit instruction at 1f7e ends in 1f80
        put32(64'h1f7e, 32'h0031_8133);
        if (name == "uoc_incl_cross_line_evict") begin
          run_block(64'h1f70, 15, 2);
          run_block(64'h1f70, 15, 1);
          evict_va(64'h1f80);
          run_block(64'h1f70, 15, 2);
        end else begin
          dec_delay = 6;
          force_redirect = 1;
          tick(1);
          script.push_back('{64'h1f70, 15, 2});
          tick(4);
          evict_va(64'h1f80);
          tick(40);
          run_block(64'h1f70, 15, 2);
        end
      end
      "uoc_build_report_in_read_cycle": begin
        run_block(64'h1f00, 15, 2);
        report_with_lookup = 1;
        run_block(64'h1f20, 15, 2);
        run_block(64'h1f20, 15, 2);
        run_block(64'h1f20, 15, 1);
        run_block(64'h1f00, 15, 0);
      end
      "uoc_incl_build_parity_drop", "uoc_build_report_while_tail_waits": begin
        dec_delay = 6;
        force_redirect = 1;
        tick(1);
        script.push_back('{64'h1f00, 15, 2});
        tick(3);
        evict_va(64'h1f00);
        tick(40);
        run_block(64'h1f00, 15, 2);
        run_block(64'h1f00, 15, 1);
      end
      "uoc_incl_fence_i_during_build", "uoc_incl_sfence_during_build",
      "uoc_fence_drops_build_buffer": begin
        dec_delay = (name == "uoc_fence_drops_build_buffer") ? 0 : 6;
        force_redirect = 1;
        tick(1);
        script.push_back('{64'h1f00, 15, 2});
        if (name == "uoc_fence_drops_build_buffer") begin
          // the first of the block's two line writes, then the fence
          for (int i = 0; i < 30 && !dut.wr_valid; i++) tick(1);
        end else begin
          tick(3);
        end
        if (name == "uoc_incl_sfence_during_build") force_sfence = 1;
        else force_fence = 1;
        force_sfence_va = 64'h1f00;
        tick(40);
        run_block(64'h1f00, 15, 2);
        run_block(64'h1f00, 15, 1);
      end
      "uoc_incl_sfence_page_other_line": begin
        run_block(64'h1f00, 15, 2);
        run_block(64'h1f00, 15, 1);
        force_sfence = 1;
        force_sfence_va = 64'h1fc0;
        tick(1);
        run_block(64'h1f00, 15, 2);
      end
      "uoc_incl_page_cross_window": begin
        put32(64'h1ffe, 32'h0031_8133);
        run_block(64'h1fe0, 15, 2);
        run_block(64'h1fe0, 15, 2);
        force_sfence = 1;
        force_sfence_va = 64'h2000;
        tick(1);
        run_block(64'h1fe0, 15, 2);
      end
      "uoc_fused_pair_block_end": begin
        put32(64'h1f40, 32'h1234_52b7);
        put32(64'h1f44, 32'h0012_8293);
        run_block(64'h1f40, 7, 2);
        run_block(64'h1f40, 7, 1);
        run_block(64'h1f40, 1, 2);
        run_block(64'h1f40, 3, 0);
      end
      "uoc_build_report_meets_write": begin
        force_redirect = 1;
        tick(1);
        script.push_back('{64'h1f00, 15, 2});
        for (int i = 0; i < 30 && !dut.wr_valid; i++) tick(1);
        force_evict = 1;
        force_evict_line = translate(64'h1f00) >> 6;
        tick(40);
        run_block(64'h1f00, 15, 2);
      end
      "uoc_meta_write_meets_lookup": begin
        // a chain of 1f10 is replaced by the chain of 1f00, and a lookup of 1f10 reads the
        // metadata rows of set 1f00 in the cycle of the first replacing write
        run_block(64'h1f10, 7, 2);
        run_block(64'h1f10, 7, 1);
        force_redirect = 1;
        tick(1);
        script.push_back('{64'h1f00, 15, 2});
        for (int i = 0; i < 20 && (script.size() > 0 || pending_valid); i++) tick(1);
        lookup_with_write = 1;
        script.push_back('{64'h1f10, 7, 0});
        tick(60);
        if (write_meetings != 1) fail("the lookup of 1f10 did not meet a line write of its set");
        run_block(64'h1f10, 7, 1);
        run_block(64'h1f00, 15, 1);
        run_block(64'h1f08, 3, 1);
      end
      "uoc_append_fills_last_line": begin
        // 1f00 leaves four micro-ops in one line, and 1f08 fills its two free slots before it
        // takes a second line
        run_block(64'h1f00, 3, 2);
        run_block(64'h1f00, 3, 1);
        run_block(64'h1f08, 3, 2);
        if (fills != 1) fail($sformatf("%0d line fills, 1 expected", fills));
        if (lines_in_set(64'h1f00) != 2) begin
          fail($sformatf("window 1f00 holds %0d lines, 2 expected", lines_in_set(64'h1f00)));
        end
        run_block(64'h1f08, 3, 1);
        run_block(64'h1f00, 7, 1);
        run_block(64'h1f04, 3, 1);
        run_block(64'h1f0c, 1, 1);

        // two appends after one redirect fill a line each
        force_fence = 1;
        tick(3);
        fill_plain(64'h1f00, 64'h2100);
        fills = 0;
        run_block(64'h1f00, 3, 2);
        force_redirect = 1;
        tick(1);
        script.push_back('{64'h1f08, 3, 2});
        script.push_back('{64'h1f10, 3, 2});
        tick(80);
        if (fills != 2) fail($sformatf("%0d line fills after one redirect, 2 expected", fills));
        if (lines_in_set(64'h1f00) != 2) begin
          fail($sformatf("window 1f00 holds %0d lines, 2 expected", lines_in_set(64'h1f00)));
        end
        run_block(64'h1f00, 11, 1);
      end
      "uoc_append_fill_then_new_lines": begin
        // 1f00 fills one line and 1f0c starts a second with two micro-ops, then 1f10 fills that
        // line and still takes the third way that the chain allows
        run_block(64'h1f00, 5, 2);
        run_block(64'h1f00, 5, 1);
        run_block(64'h1f0c, 1, 2);
        run_block(64'h1f0c, 1, 1);
        run_block(64'h1f10, 7, 2);
        if (fills != 1) fail($sformatf("%0d line fills, 1 expected", fills));
        if (lines_in_set(64'h1f00) != 3) begin
          fail($sformatf("window 1f00 holds %0d lines, 3 expected", lines_in_set(64'h1f00)));
        end
        run_block(64'h1f10, 7, 1);
        run_block(64'h1f00, 15, 1);
      end
      "uoc_append_fill_keeps_own_lines": begin
        // a filled line names the I-cache line of its window alone, so the report of the next
        // line leaves it valid
        run_block(64'h1f40, 3, 2);
        run_block(64'h1f00, 3, 2);
        run_block(64'h1f00, 3, 1);
        run_block(64'h1f08, 3, 2);
        if (fills != 1) fail($sformatf("%0d line fills, 1 expected", fills));
        evict_va(64'h1f40);
        tick(3);
        run_block(64'h1f00, 7, 1);
        run_block(64'h1f04, 3, 1);
      end
      "uoc_append_report_meets_read", "uoc_append_report_meets_fill",
      "uoc_append_fence_meets_fill": begin
        // an I-cache report of the window's line in the cycle of the read or of the rewrite of
        // the chain's last line, or FENCE.I in the cycle of the rewrite
        run_block(64'h1f00, 3, 2);
        run_block(64'h1f00, 3, 1);
        case (name)
          "uoc_append_report_meets_read": fill_event = 1;
          "uoc_append_report_meets_fill": fill_event = 2;
          default: fill_event = 3;
        endcase
        force_redirect = 1;
        tick(1);
        script.push_back('{64'h1f08, 3, 2});
        tick(60);
        if (fill_events != 1) fail("the event did not meet the fill");
        if (fills != 0) fail($sformatf("%0d line fills after the invalidation", fills));
        if (lines_in_set(64'h1f00) != 0) begin
          fail($sformatf("window 1f00 holds %0d lines after the invalidation",
                         lines_in_set(64'h1f00)));
        end
        run_block(64'h1f00, 3, 2);
        run_block(64'h1f08, 3, 2);
        run_block(64'h1f00, 7, 1);
      end
      "uoc_replace_round_robin": begin
        // every new window hits and every old one misses, as no way was taken twice
        replace_fill_twice();
        for (int i = 0; i < UOC_WAYS; i++) replace_block(UOC_WAYS + i, 1);
        for (int i = 0; i < UOC_WAYS; i++) replace_block(i, 2);
      end
      "uoc_replace_aging": begin
        // once the six new lines are streamed every way is used and the pointer is back at the
        // way of window 6. Window 12 is declined k times, which ages the ways of windows 6 to
        // 5 + k in turn, and every aged line but the last is streamed again. Window 13 must
        // then displace window 5 + k alone, and window 12 must never be written.
        for (int k = 1; k <= UOC_WAYS; k++) begin
          $display("tb_uoc replace aging after %0d declined writes", k);
          replace_clear();
          replace_fill_twice();
          for (int i = 0; i < UOC_WAYS; i++) replace_block(UOC_WAYS + i, 1);
          for (int j = 0; j < k; j++) begin
            replace_block(2 * UOC_WAYS, 2);
            if (j < k - 1) replace_block(UOC_WAYS + j, 1);
          end
          replace_block(2 * UOC_WAYS + 1, 2);
          replace_block(2 * UOC_WAYS + 1, 1);
          for (int i = 0; i < UOC_WAYS; i++) if (i != k - 1) replace_block(UOC_WAYS + i, 1);
          // misses last, because the build of a missing block may take a way
          replace_block(UOC_WAYS + k - 1, 2);
          replace_block(2 * UOC_WAYS, 2);
        end
      end
      "uoc_replace_age_on_decline_only": begin
        // windows 0 to 5 fill the six ways and are streamed, so every way is used. A data parity
        // error in the line of window 3 frees its way, and window 3 is built again into it
        // without ageing any other line. Once window 3 is streamed every way is used again, so
        // window 6 is declined, and windows 0 to 5 still hit.
        for (int i = 0; i < UOC_WAYS; i++) replace_block(i, 2);
        for (int i = 0; i < UOC_WAYS; i++) replace_block(i, 1);
        for (int w = 0; w < UOC_WAYS; w++) begin
          if (dut.u_tags.valid_q[0][w] &&
              (dut.u_tags.tag_q[0][w].vtag == nfe_uoc_pkg::VTAG_W'(replace_va(3) >> 9)))
            flip_data(0, w, 0);
        end
        replace_block(3, 2);
        replace_block(3, 1);
        replace_block(UOC_WAYS, 2);
        for (int i = 0; i < UOC_WAYS; i++) replace_block(i, 1);
        replace_block(UOC_WAYS, 2);
      end
      default: fail($sformatf("no scenario %s", name));
    endcase
    tick(20);
  endtask

  always @(posedge clk) begin
    if (trace) begin
      if (lookup_if.valid)
        $display(
            "%0d LK idx=%0d start=%0h end=%0d taken=%0d kind=%0d ways=%0d/%0d cross=%0d",
            cycle,
            lookup_if.ftq_idx,
            lookup_if.start,
            lookup_if.pred.end_off,
            lookup_if.pred.taken,
            lookup_if.pred.slot[1].kind,
            lookup_if.line_way[0],
            lookup_if.line_way[1],
            lookup_if.line_cross
        );
      if (align_if.dec_valid && align_if.dec_pop)
        $display(
            "%0d POP idx=%0d hit=%0d skip=%0d",
            cycle,
            align_if.dec_ftq_idx,
            align_if.dec_hit,
            align_if.dec_skip
        );
      if (dut.wr_valid)
        $display(
            "%0d WR set=%0d way=%0d vtag=%0h first=%0d next=%0d starts=%04h cont=%04h clr=%0d/%b data0=%0h",
            cycle,
            dut.wr_set,
            dut.wr_way,
            dut.wr_tag.vtag,
            dut.wr_tag.first,
            dut.wr_tag.next,
            dut.wr_tag.starts,
            dut.wr_meta.cont,
            dut.clr_valid[4],
            dut.clr_ways[4],
            dut.wr_data[0].instr
        );
      if (build_if.valid)
        $display(
            "%0d BLD idx=%0d v=%b end=%0d i0=%0h o0=%0d",
            cycle,
            build_if.ftq_idx,
            build_if.uop_v,
            build_if.block_end,
            build_if.uop[0].instr,
            build_if.uop[0].offset
        );
      if (dut.rd_en != 0)
        $display("%0d RD en=%b rows=%0d/%0d", cycle, dut.rd_en, dut.rd_row[0], dut.rd_row[1]);
      if (redirect_if.valid)
        $display("%0d REDIRECT cause=%0d idx=%0d", cycle, redirect_if.cause, redirect_if.ftq_idx);
      if (inval_if.valid)
        $display(
            "%0d INVAL all=%0d set=%0d way=%0d", cycle, inval_if.all, inval_if.set, inval_if.way
        );
    end
  end

  initial begin
    longint unsigned cycles;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("min_hit=%d", min_hit)) min_hit = 0;
    directed = 0;
    scenario_done = 0;
    report_with_lookup = 0;
    lookup_with_write = 0;
    lookup_at_write = 0;
    write_meetings = 0;
    fills = 0;
    fill_event = 0;
    fill_events = 0;
    dec_delay = 0;
    dec_wait = 0;
    checks = 0;
    force_redirect = 0;
    force_evict = 0;
    force_fence = 0;
    force_sfence = 0;
    rng = 64'h9e37_79b9_7f4a_7c15 ^ (longint'(seed) << 17) ^ longint'(seed);
    void'(rnd());
    errors = 0;
    p_lookup = 800;
    p_pop = 700;
    p_ready = 700;
    p_evict = 8;
    p_stray = 10;
    p_redirect = 4;
    p_fence = 1;
    p_sfence = 1;
    p_context = 1;
    p_reset = 1;
    p_flip = 2;
    p_fault = 5;
    p_stale = 60;
    for (int i = 0; i < 8; i++) loop_target[i] = REGION_LO + 64'h40 * i + 2 * below(16);
    loop_next = 0;
    if (mode == "warm" || mode == "loop") begin
      p_evict = 0;
      p_stray = 0;
      p_redirect = 0;
      p_fence = 0;
      p_sfence = 0;
      p_context = 0;
      p_reset = 0;
      p_flip = 0;
      p_fault = 0;
      p_stale = 0;
      p_ready = 1000;
      p_pop = 1000;
      p_lookup = 1000;
    end
    asid_now = 1;
    next_pa_page = 16;
    for (int a = 1; a <= 2; a++) for (int v = 0; v < 2; v++) remap(a, v);
    map_global[0] = 0;
    map_global[1] = 1;
    map_pa[2][1]  = map_pa[1][1];
    map_pa[0][0]  = 0;
    map_pa[0][1]  = 0;
    for (int s = 0; s < 64; s++) for (int w = 0; w < 8; w++) way_used[s][w] = 0;
    model_flush();
    idx_next = 0;
    pc_next = REGION_LO;
    pc_is_target = 1;
    pending_valid = 0;
    last_pop_valid = 0;
    dec_stall = 0;
    rst = 1;
    lk_valid = 0;
    lk_read = 0;
    r_valid = 0;
    rep_valid = 0;
    pop = 0;
    s_valid = 0;
    queue_open = 0;
    b_valid = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst = 0;
    if (mode.substr(0, 3) == "uoc_") begin
      p_evict = 0;
      p_stray = 0;
      p_redirect = 0;
      p_fence = 0;
      p_sfence = 0;
      p_context = 0;
      p_reset = 0;
      p_flip = 0;
      p_fault = 0;
      p_stale = 0;
      p_ready = 1000;
      p_pop = 1000;
      p_lookup = 1000;
      map_global[0] = 0;
      map_global[1] = 0;
      remap(2, 1);
      directed = 1;
      fork
        begin
          scenario(mode);
          scenario_done = 1;
        end
        begin
          for (cycle = 0; !scenario_done && cycle < 20000; cycle++) begin
            step();
            @(negedge clk);
          end
          if (!scenario_done) fail("scenario still running at the cycle limit");
        end
      join
      if (checks == 0) fail("no expectation checked");
    end else begin
      for (cycle = 0; cycle < cycles; cycle++) begin
        step();
        @(negedge clk);
      end
    end
    $display(
        "%s tb_uoc seed=%0d mode=%s sets=%0d cycles=%0d pops=%0d hits=%0d (%0d%%) s5=%0d uops=%0d must_miss=%0d resets=%0d fences=%0d sfences=%0d corrections=%0d flips=%0d fills=%0d checks=%0d",
        (errors == 0 && (directed || hits > 0) && (mode != "loop" || hits * 100 >= pops * min_hit)) ? "PASS" : "FAIL",
        seed, mode, UOC_SETS, cycles, pops, hits, pops == 0 ? 0 : hits * 100 / pops, s5_hits,
        streamed_uops, must_miss_seen, resets, fences, sfences, corrections, flips, fills, checks);
    $finish;
  end

endmodule
