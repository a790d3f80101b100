module tb_nfe_decode_smoke
  import nfe_pkg::*;
#(
    parameter int unsigned SEED = 1,
    parameter int unsigned BLOCKS = 4000,
    parameter int unsigned READY_PCT = 70
);

  localparam int unsigned DEPTH = 48;
  localparam longint unsigned REGION = 64'h0000_1000;
  // the last parcels below 2^40, where a fall-through start wraps in 41 bits
  localparam longint unsigned TOP_REGION = 64'h0000_00ff_ffff_ffe0;

  import "DPI-C" function int tb_ref_decode(
    longint unsigned pc,
    int unsigned bits
  );
  import "DPI-C" function int tb_ref_fuse();
  import "DPI-C" function longint unsigned tb_ref_field(int index);

  typedef enum int {
    FEED,
    WAIT_FIX,
    WAIT_DRAIN
  } mode_e;

  typedef struct {
    ftq_idx_t idx;
    vaddr_t start;
    logic [OFF_W-1:0] end_off;
    logic taken;
    vaddr_t target;
    logic fault;
    logic [CAUSE_W-1:0] cause;
    logic [OFF_W-1:0] fault_off;
    bit real_path;
  } block_t;

  typedef struct packed {
    ftq_idx_t ftq_idx;
    logic [OFF_W-1:0] offset;
    vaddr_t target;
    br_kind_e kind;
    logic taken;
    logic rvc;
    vaddr_t br_target;
  } fix_t;

  logic clk;
  logic rst;
  int   seed;
  bit   trace;
  int   errors;
  int   observed;
  int   fixes_seen;
  int   flushes;
  int   faults_seen;
  int   fused_seen;
  int   straddles;
  int   full_cycles;
  int   ready_pct;

  nfe_redirect_if redirect ();
  nfe_fetch_block_if blk ();
  nfe_ftq_rd_if ftq_rd ();
  nfe_uoc_lookup_if lookup ();
  nfe_uoc_align_if decision ();
  nfe_inst_if inst ();
  nfe_correction_if correction ();
  nfe_uop_wr_if dec_wr ();
  nfe_uopq_wr_if queue_wr ();
  nfe_uopq_wr_if uoc_wr ();

  logic [DELIVER_W-1:0] uop_valid;
  uop_t [DELIVER_W-1:0] uop;
  logic uop_ready;
  logic ev_full;
  logic ev_bubble;

  nfe_align u_align (
      .clk_i(clk),
      .rst_i(rst),
      .redirect(redirect.unit),
      .blk(blk.align),
      .lookup(lookup.uoc),
      .ftq_rd(ftq_rd.reader),
      .uoc(decision.align),
      .inst(inst.align),
      .correction(correction.align)
  );

  nfe_decode u_decode (
      .clk_i(clk),
      .rst_i(rst),
      .redirect(redirect.unit),
      .inst(inst.decode),
      .uop(dec_wr.producer)
  );

  nfe_uopq_decode_stage u_decode_stage (
      .clk_i(clk),
      .rst_i(rst),
      .redirect(redirect.unit),
      .decode(dec_wr.uopq),
      .queue(queue_wr.producer)
  );

  nfe_uopq #(
      .FTQ_DEPTH(DEPTH)
  ) u_uopq (
      .clk_i(clk),
      .rst_i(rst),
      .redirect(redirect.unit),
      .dec(queue_wr.uopq),
      .uoc(uoc_wr.uopq),
      .uop_valid_o(uop_valid),
      .uop_o(uop),
      .uop_ready_i(uop_ready),
      .ev_full_o(ev_full),
      .ev_bubble_o(ev_bubble)
  );

  // streamed writes of hit blocks, released when align pops the block
  typedef struct {
    ftq_idx_t idx;
    logic [UOPQ_IN_W-1:0] uop_v;
    uop_t [UOPQ_IN_W-1:0] uop;
    bit block_end;
  } stream_t;

  stream_t staged[$];
  stream_t stream_q[$];
  bit current_hit;
  bit stream_offer;
  int hit_pct;
  int hits;
  int hit_straddles;

  // otherwise the second input holds a group of an index the queue never expects
  logic uoc_offer;

  // streamed groups are written by the credit rule
  assign uoc_wr.valid = stream_offer && !rst && !(redirect.valid && redirect.flush_all) &&
      uoc_wr.open && (uoc_wr.ftq_idx == uoc_wr.expect_idx) &&
      ($countones(uoc_wr.uop_v) <= int'(uoc_wr.free));

  function automatic void drive_stream();
    if (stream_offer) begin
      uoc_wr.held = 1'b1;
      uoc_wr.uop_v = stream_q[0].uop_v;
      uoc_wr.uop = stream_q[0].uop;
      uoc_wr.ftq_idx = stream_q[0].idx;
      uoc_wr.block_end = stream_q[0].block_end;
    end else begin
      uoc_wr.held = uoc_offer;
      uoc_wr.uop_v = 8'h03;
      uoc_wr.uop = '0;
      uoc_wr.ftq_idx = ftq_idx_t'(DEPTH + 1);
      uoc_wr.block_end = 1'b1;
    end
  endfunction

  // every block is looked up in the cycle it is made
  bit fresh;

  // cycles for which a block is shown without its decision
  int decision_lag;

  assign lookup.valid = fresh && !redirect.valid;
  assign lookup.ftq_idx = current.idx;
  assign lookup.start = current.start;
  assign lookup.pred = pred_table[current.idx];
  assign lookup.fault = current.fault;
  assign lookup.translated = 1'b0;
  assign lookup.asid = '0;
  assign lookup.level = '0;
  assign lookup.global_page = 1'b0;
  assign lookup.line_cross = 1'b0;
  assign lookup.line_set = '0;
  assign lookup.line_way = '0;

  assign decision.dec_valid = current_valid && (decision_lag == 0);
  assign decision.dec_ftq_idx = current.idx;
  assign decision.dec_hit = current_hit;
  assign decision.dec_skip = 1'b0;

  // memory, filled with generated instructions on first touch
  logic [15:0] memory[longint unsigned];

  // final predictions by FTQ index
  pred_t pred_table[DEPTH];
  assign ftq_rd.pred  = pred_table[ftq_rd.idx];
  assign ftq_rd.start = '0;

  // expected micro-ops and model state
  uop_t expected[$];
  bit part_valid;
  vaddr_t part_pc;
  logic [15:0] part_bits;
  ftq_idx_t part_idx;
  logic [OFF_W-1:0] part_off;
  vaddr_t part_next;
  bit align_stopped;
  bit decode_stopped;
  bit pend_valid;
  uop_t pend_uop;
  bit fix_pending;
  fix_t fix_expect;
  vaddr_t fix_next_start;

  mode_e mode;
  block_t feed_q[$];
  ftq_idx_t next_idx;
  vaddr_t next_start;
  int fed_blocks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic ftq_idx_t idx_next(ftq_idx_t index);
    return (index == ftq_idx_t'(DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  function automatic ftq_idx_t idx_prev(ftq_idx_t index);
    return (index == '0) ? ftq_idx_t'(DEPTH - 1) : index - 1'b1;
  endfunction

  function automatic int pick(int range);
    return int'($urandom() % unsigned'(range));
  endfunction

  function automatic logic [31:0] legal_word(logic [6:0] opcode);
    logic [31:0] word;

    for (int attempt = 0; attempt < 40; attempt++) begin
      word = {$urandom()} & 32'hffff_ff80;
      word[6:0] = opcode;
      if (tb_ref_decode(64'h0, word) != 0) return word;
    end
    return 32'h0000_0013;
  endfunction

  function automatic logic [15:0] legal_rvc();
    logic [15:0] half;

    for (int attempt = 0; attempt < 40; attempt++) begin
      half = 16'($urandom());
      if (half[1:0] == 2'b11) half[1:0] = 2'(pick(3));
      if (tb_ref_decode(64'h0, {16'h0, half}) != 0) return half;
    end
    return 16'h0001;
  endfunction

  function automatic void put(longint unsigned parcel_addr, logic [15:0] value);
    if (!memory.exists(parcel_addr)) memory[parcel_addr] = value;
  endfunction

  // one instruction at a parcel address
  function automatic void generate_at(longint unsigned parcel_addr);
    int roll;
    logic [31:0] word;
    logic [4:0] rd;
    logic [6:0] opcodes[17];
    logic [31:0] reserved[14];

    opcodes = '{
        7'b0000011,
        7'b0010011,
        7'b0011011,
        7'b0100011,
        7'b0110011,
        7'b0111011,
        7'b0010111,
        7'b0101111,
        7'b1010011,
        7'b1000011,
        7'b1000111,
        7'b1001011,
        7'b1001111,
        7'b0000111,
        7'b0100111,
        7'b0001111,
        7'b1110011
    };
    // reserved RVC points and 32-bit encodings outside RV64GC
    reserved = '{
        32'h0000_6081,
        32'h0000_6101,
        32'h0000_0010,
        32'h0000_4002,
        32'h0000_6002,
        32'h0000_8002,
        32'h0000_8000,
        32'h0000_2001,
        32'h0000_9c41,
        32'h0000_207f,
        32'h0000_2063,
        32'h0000_1067,
        32'h0000_7003,
        32'h0000_4073
    };
    roll = pick(100);
    rd = 5'(1 + pick(31));
    if (roll < 38) begin
      put(parcel_addr, legal_rvc());
      return;
    end else if (roll < 50) begin
      word = {20'($urandom()), rd, (pick(2) == 0) ? 7'b0110111 : 7'b0010111};
      if (!memory.exists(parcel_addr + 2) && !memory.exists(parcel_addr + 3)) begin
        logic [31:0] addi;

        addi = {12'($urandom()), rd, 3'b000, rd, 7'b0010011};
        put(parcel_addr + 2, addi[15:0]);
        put(parcel_addr + 3, addi[31:16]);
      end
    end else if (roll < 54) begin
      word = {1'b0, 10'($urandom()), 1'b0, 8'h00, (pick(3) == 0) ? 5'd1 : 5'(pick(32)), 7'b1101111};
      if (pick(2) == 0) word[31] = 1'b1;
      if (word[31]) word[19:12] = 8'hff;
    end else if (roll < 60) begin
      word = {$urandom()};
      word[6:0] = 7'b1100011;
      word[14:12] = (pick(2) == 0) ? 3'b000 : 3'b101;
      word[30:25] = 6'(pick(8));
      word[7] = word[31];
    end else if (roll < 62) begin
      word = {
        12'($urandom()),
        (pick(2) == 0) ? 5'd1 : 5'(pick(32)),
        3'b000,
        (pick(3) == 0) ? 5'd1 : 5'(pick(32)),
        7'b1100111
      };
    end else if (roll < 64) begin
      word = reserved[pick(14)];
      if (word[1:0] != 2'b11) begin
        put(parcel_addr, word[15:0]);
        return;
      end
    end else begin
      word = legal_word(opcodes[pick(17)]);
    end
    put(parcel_addr, word[15:0]);
    put(parcel_addr + 1, word[31:16]);
  endfunction

  function automatic logic [15:0] read_parcel(vaddr_t address);
    longint unsigned parcel_addr;

    parcel_addr = longint'(address) >> 1;
    if (!memory.exists(parcel_addr)) generate_at(parcel_addr);
    return memory[parcel_addr];
  endfunction

  // control-transfer class from the reference decoder
  function automatic void classify(vaddr_t pc, logic [31:0] bits, output br_kind_e kind,
                                   output bit direct, output vaddr_t target);
    kind   = BR_NONE;
    direct = 0;
    target = '0;
    if (tb_ref_decode(pc_of(pc), bits) != 0) begin
      kind   = br_kind_e'(tb_ref_field(7));
      direct = (kind == BR_COND) || (kind == BR_JUMP) || (kind == BR_CALL);
      target = pc + vaddr_t'(tb_ref_field(19));
    end
  endfunction

  // decode-level model: reference decoder, fusion and the stop after a fault
  function automatic uop_t ref_uop(inst_t source);
    uop_t value;

    value = '0;
    value.pc = source.pc;
    value.instr = 32'(tb_ref_field(1));
    value.einstr = 32'(tb_ref_field(2));
    value.instr2 = 32'(tb_ref_field(3));
    value.rvc = tb_ref_field(4) != 0;
    value.fused = tb_ref_field(5) != 0;
    value.fu = fu_e'(tb_ref_field(6));
    value.br = br_kind_e'(tb_ref_field(7));
    value.rd = 5'(tb_ref_field(8));
    value.rd_v = tb_ref_field(9) != 0;
    value.rd_fp = tb_ref_field(10) != 0;
    value.rs1 = 5'(tb_ref_field(11));
    value.rs1_v = tb_ref_field(12) != 0;
    value.rs1_fp = tb_ref_field(13) != 0;
    value.rs2 = 5'(tb_ref_field(14));
    value.rs2_v = tb_ref_field(15) != 0;
    value.rs2_fp = tb_ref_field(16) != 0;
    value.rs3 = 5'(tb_ref_field(17));
    value.rs3_v = tb_ref_field(18) != 0;
    value.imm = tb_ref_field(19);
    value.fault = tb_ref_field(20) != 0;
    value.cause = CAUSE_W'(tb_ref_field(21));
    value.tval = tb_ref_field(22);
    value.ftq_idx = source.ftq_idx;
    value.offset = source.offset;
    value.last = source.last || value.fault;
    value.pred_taken = source.pred_taken;
    value.pred_target = source.pred_target;
    return value;
  endfunction

  function automatic void flush_pending();
    if (pend_valid) expected.push_back(pend_uop);
    pend_valid = 0;
  endfunction

  function automatic void push_inst(inst_t source);
    uop_t value;
    int   legal;

    if (decode_stopped) return;
    if (source.fault) begin
      flush_pending();
      value = '0;
      value.pc = source.pc;
      value.fu = FU_FAULT;
      value.fault = 1'b1;
      value.cause = source.cause;
      value.tval = source.tval;
      value.ftq_idx = source.ftq_idx;
      value.offset = source.offset;
      value.last = 1'b1;
      value.pred_taken = source.pred_taken;
      value.pred_target = source.pred_target;
      expected.push_back(value);
      decode_stopped = 1;
      return;
    end
    legal = tb_ref_decode(pc_of(source.pc), source.bits);
    if (legal != 0 && pend_valid && pend_uop.ftq_idx == source.ftq_idx) begin
      // the pair is decoded again in order, because classification reuses the decoder
      void'(tb_ref_decode(pc_of(pend_uop.pc), pend_uop.instr));
      void'(tb_ref_decode(pc_of(source.pc), source.bits));
    end
    if (legal != 0 && pend_valid && pend_uop.ftq_idx == source.ftq_idx && tb_ref_fuse() != 0) begin
      value = ref_uop(source);
      value.pc = pend_uop.pc;
      value.offset = pend_uop.offset;
      pend_valid = 0;
      expected.push_back(value);
      return;
    end
    flush_pending();
    value = ref_uop(source);
    if (legal == 0) begin
      expected.push_back(value);
      decode_stopped = 1;
    end else if (source.last || value.rvc || value.rd == '0 ||
                 !(value.einstr[6:0] inside {7'b0110111, 7'b0010111})) begin
      expected.push_back(value);
    end else begin
      pend_valid = 1;
      pend_uop   = value;
    end
  endfunction

  function automatic inst_t make_inst(vaddr_t pc, logic [31:0] bits, bit rvc, ftq_idx_t idx,
                                      logic [OFF_W-1:0] offset, bit last, bit taken,
                                      vaddr_t target);
    inst_t value;

    value = '0;
    value.pc = pc;
    value.bits = bits;
    value.rvc = rvc;
    value.ftq_idx = idx;
    value.offset = offset;
    value.last = last;
    value.pred_taken = last ? taken : 1'b0;
    value.pred_target = last ? target : '0;
    return value;
  endfunction

  function automatic inst_t make_fault(vaddr_t pc, ftq_idx_t idx, logic [OFF_W-1:0] offset,
                                       logic [CAUSE_W-1:0] cause, vaddr_t tval, bit taken,
                                       vaddr_t target);
    inst_t value;

    value = make_inst(pc, 32'h0, 0, idx, offset, 1, taken, target);
    value.fault = 1'b1;
    value.cause = cause;
    value.tval = pc_of(tval);
    return value;
  endfunction

  function automatic void expect_fix(ftq_idx_t idx, int offset, vaddr_t target, br_kind_e kind,
                                     bit taken, bit rvc, vaddr_t br_target);
    fix_pending = 1;
    fix_expect.ftq_idx = idx;
    fix_expect.offset = OFF_W'(offset);
    fix_expect.target = target;
    fix_expect.kind = kind;
    fix_expect.taken = taken;
    fix_expect.rvc = rvc;
    fix_expect.br_target = br_target;
    fix_next_start = target;
  endfunction

  // align-level model of one correct-path block
  function automatic void model_block(block_t b);
    logic [15:0] parcel[BLOCK_PARCELS+1];
    int position;
    int last_parcel;
    bit rvc;
    logic [31:0] bits;
    vaddr_t pc;
    vaddr_t fall_through;
    vaddr_t block_next;
    br_kind_e kind;
    bit direct;
    vaddr_t target;
    bit taken_end;

    for (int p = 0; p <= BLOCK_PARCELS; p++) parcel[p] = read_parcel(b.start + vaddr_t'(2 * p));
    fall_through = b.start + vaddr_t'(2 * (int'(b.end_off) + 1));
    block_next = b.taken ? b.target : fall_through;
    position = 0;

    if (part_valid) begin
      part_valid = 0;
      straddles++;
      if (b.fault && b.fault_off == 0) begin
        inst_t fault;

        fault = make_fault(part_pc, part_idx, part_off, b.cause, b.start, 0, part_next);
        fault.tval = pc_of(part_pc) + 64'd2;
        push_inst(fault);
        align_stopped = 1;
        return;
      end
      push_inst(make_inst(part_pc, {parcel[0], part_bits}, 0, part_idx, part_off, 1, 0, part_next));
      position = 1;
      // a taken end on the tail falls through
      if (b.taken && b.end_off == 0) begin
        expect_fix(b.idx, 0, fall_through, BR_NONE, 0, 1, fall_through);
        return;
      end
    end

    while (position <= int'(b.end_off)) begin
      rvc = (parcel[position][1:0] != 2'b11);
      bits = rvc ? {16'h0, parcel[position]} : {parcel[position+1], parcel[position]};
      pc = b.start + vaddr_t'(2 * position);
      last_parcel = rvc ? position : position + 1;
      if (b.fault && (position >= int'(b.fault_off) || last_parcel == int'(b.fault_off))) begin
        push_inst(make_fault(
                  pc,
                  b.idx,
                  OFF_W'(position),
                  b.cause,
                  b.start + vaddr_t'(2 * int'(b.fault_off)),
                  b.taken,
                  block_next
                  ));
        align_stopped = 1;
        return;
      end
      if (!rvc && position == int'(b.end_off)) begin
        part_valid = 1;
        part_pc = pc;
        part_bits = parcel[position];
        part_idx = b.idx;
        part_off = OFF_W'(position);
        part_next = fall_through;
        if (b.taken) begin
          expect_fix(b.idx, position, fall_through, BR_NONE, 0, 1, fall_through);
        end
        return;
      end
      classify(pc, bits, kind, direct, target);
      taken_end = b.taken && (last_parcel == int'(b.end_off));
      if (direct && kind != BR_COND && !taken_end) begin
        push_inst(make_inst(pc, bits, rvc, b.idx, OFF_W'(position), 1, 1, target));
        expect_fix(b.idx, position, target, kind, 1, rvc, target);
        return;
      end
      if (taken_end && kind == BR_NONE) begin
        push_inst(make_inst(pc, bits, rvc, b.idx, OFF_W'(position), 1, 0, fall_through));
        expect_fix(b.idx, position, fall_through, BR_NONE, 0, rvc, fall_through);
        return;
      end
      if (taken_end && direct && target != b.target) begin
        push_inst(make_inst(pc, bits, rvc, b.idx, OFF_W'(position), 1, 1, target));
        expect_fix(b.idx, position, target, kind, 1, rvc, target);
        return;
      end
      push_inst(make_inst(
                pc,
                bits,
                rvc,
                b.idx,
                OFF_W'(position),
                last_parcel == int'(b.end_off),
                b.taken,
                block_next
                ));
      position = last_parcel + 1;
    end
  endfunction

  // prediction for a block: mostly consistent with the code, sometimes wrong on purpose
  function automatic block_t predict(ftq_idx_t idx, vaddr_t start, bit real_path);
    block_t b;
    int limit;
    int position;
    bit rvc;
    logic [31:0] bits;
    br_kind_e kind;
    bit direct;
    vaddr_t target;
    int last_parcel;

    b.idx = idx;
    b.start = start;
    b.real_path = real_path;
    b.fault = 0;
    b.cause = '0;
    b.fault_off = '0;
    limit = int'(block_limit(start));
    b.end_off = OFF_W'(limit - 1);
    b.taken = 0;
    b.target = start + vaddr_t'(2 * limit);

    if (pick(100) < 25) begin
      b.end_off = OFF_W'(pick(limit));
      b.taken = pick(100) < 30;
      b.target = (b.taken && pick(2) == 0) ? vaddr_t'(REGION + 2 * pick(4096)) :
          start + vaddr_t'(2 * (int'(b.end_off) + 1));
    end else begin
      position = (real_path && part_valid) ? 1 : 0;
      while (position < limit) begin
        bits = {
          read_parcel(start + vaddr_t'(2 * position + 2)),
          read_parcel(start + vaddr_t'(2 * position))
        };
        rvc = (bits[1:0] != 2'b11);
        if (rvc) bits[31:16] = '0;
        last_parcel = rvc ? position : position + 1;
        if (last_parcel >= limit) break;
        classify(start + vaddr_t'(2 * position), bits, kind, direct, target);
        if ((direct && kind != BR_COND) || (kind == BR_COND && pick(
                2
            ) == 0) || (kind inside {BR_IND, BR_ICALL, BR_RET} && pick(
                2
            ) == 0)) begin
          b.end_off = OFF_W'(last_parcel);
          b.taken   = 1;
          b.target  = direct ? target : vaddr_t'(REGION + 2 * pick(4096));
          break;
        end
        position = last_parcel + 1;
      end
      if (!b.taken && pick(100) < 15) b.end_off = OFF_W'(pick(limit));
      if (!b.taken) b.target = start + vaddr_t'(2 * (int'(b.end_off) + 1));
    end

    if (real_path && pick(100) < 3) begin
      b.fault = 1;
      b.cause = (pick(2) == 0) ? EXC_INSTR_ACCESS_FAULT : EXC_INSTR_PAGE_FAULT;
      b.fault_off = (pick(3) == 0) ? '0 : OFF_W'(pick(int'(b.end_off) + 1));
    end
    if (start[VA_W-1]) begin
      b.fault = 1;
      b.cause = EXC_INSTR_ACCESS_FAULT;
      b.fault_off = '0;
    end
    return b;
  endfunction

  function automatic void reset_model();
    part_valid = 0;
    align_stopped = 0;
    decode_stopped = 0;
    pend_valid = 0;
    fix_pending = 0;
    next_promised = 0;
  endfunction

  function automatic void restart(ftq_idx_t named);
    while (expected.size() > 0) void'(expected.pop_front());
    reset_model();
    feed_q.delete();
    staged.delete();
    stream_q.delete();
    mode = FEED;
    next_idx = idx_next(named);
    next_start = (pick(8) == 0) ? vaddr_t'(TOP_REGION + 2 * pick(16)) :
        vaddr_t'(REGION + 2 * pick(8192));
    flushes++;
  endfunction

  // block source
  block_t current;
  bit current_valid;
  logic [BLOCK_BITS-1:0] current_data;
  // the next block's first parcel as the I-cache tag stage gives it, and a promise that the next
  // block brings it without a fault once the current block was taken beside it
  bit next_offer;
  logic [15:0] next_offer_parcel;
  bit next_promised;
  int bypasses;
  int fix_delay;
  bit fix_seen;

  always_comb begin
    blk.valid = current_valid;
    blk.ftq_idx = current.idx;
    blk.start = current.start;
    blk.fault = current.fault;
    blk.cause = current.cause;
    blk.fault_off = current.fault_off;
    blk.fault_tval = pc_of(current.start + vaddr_t'(2 * int'(current.fault_off)));
    blk.line_set = '0;
    blk.line_way = '0;
    blk.data = current_data;
    blk.next_valid = current_valid && next_offer;
    blk.next_parcel = next_offer_parcel;
  end

  // the block's own micro-ops at the end of the expected list, up to eight a write
  function automatic void stage_stream(ftq_idx_t idx, int from);
    stream_t write;
    int lane;
    int width;

    write.idx = idx;
    write.uop_v = '0;
    write.uop = '0;
    write.block_end = 0;
    lane = 0;
    width = (pick(2) == 0) ? UOPQ_IN_W : 1 + pick(UOPQ_IN_W);
    for (int position = from; position < expected.size(); position++) begin
      if (expected[position].ftq_idx == idx) begin
        if (lane == width) begin
          staged.push_back(write);
          write.uop_v = '0;
          write.uop = '0;
          lane = 0;
        end
        write.uop_v[lane] = 1'b1;
        write.uop[lane]   = expected[position];
        lane++;
      end
    end
    write.block_end = 1;
    staged.push_back(write);
  endfunction

  function automatic void next_block();
    block_t b;
    bit real_path;

    real_path = (mode == FEED) || (mode == WAIT_DRAIN && !align_stopped && !fix_pending);
    b = predict(next_idx, next_start, real_path);
    current_hit = 0;
    decision_lag = (pick(100) < 20) ? 1 + pick(3) : 0;
    if (next_promised) b.fault = 0;
    next_promised = 0;
    staged.delete();
    if (real_path) begin
      int first_new;
      bit clean_before;
      bit straddle_in;

      first_new = expected.size();
      clean_before = !fix_pending && !align_stopped && !decode_stopped;
      straddle_in = part_valid;
      model_block(b);
      // a hit needs a whole block without fault, correction or straddle into the next block
      if (clean_before && !fix_pending && !align_stopped && !decode_stopped && !part_valid &&
          !pend_valid && !b.fault && pick(
              100
          ) < hit_pct) begin
        current_hit = 1;
        hits++;
        if (straddle_in) hit_straddles++;
        stage_stream(b.idx, first_new);
      end
    end
    pred_table[b.idx].end_off = b.end_off;
    pred_table[b.idx].taken = b.taken;
    pred_table[b.idx].target = b.target;
    pred_table[b.idx].taken_slot = 1'b0;
    pred_table[b.idx].btb_hit = 1'b0;
    pred_table[b.idx].slot = '0;
    current = b;
    current_valid = 1;
    fresh = 1;
    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      current_data[16*p+:16] = read_parcel(b.start + vaddr_t'(2 * p));
    end
    next_idx   = idx_next(b.idx);
    next_start = b.target;
    fed_blocks++;
    if (real_path && fix_pending) mode = WAIT_FIX;
    if (real_path && (align_stopped || decode_stopped) && !fix_pending) mode = WAIT_DRAIN;
  endfunction

  function automatic string show(uop_t value);
    return $sformatf(
        "pc %h instr %h einstr %h instr2 %h rvc %b fused %b fu %0d br %0d rd %0d/%b/%b rs1 %0d/%b/%b rs2 %0d/%b/%b rs3 %0d/%b imm %h idx %0d off %0d last %b pt %b ptgt %h fault %b cause %0d tval %h",
        value.pc,
        value.instr,
        value.einstr,
        value.instr2,
        value.rvc,
        value.fused,
        value.fu,
        value.br,
        value.rd,
        value.rd_v,
        value.rd_fp,
        value.rs1,
        value.rs1_v,
        value.rs1_fp,
        value.rs2,
        value.rs2_v,
        value.rs2_fp,
        value.rs3,
        value.rs3_v,
        value.imm,
        value.ftq_idx,
        value.offset,
        value.last,
        value.pred_taken,
        value.pred_target,
        value.fault,
        value.cause,
        value.tval
    );
  endfunction

  // queue reset while micro-ops wait for rename
  task automatic check_reset_quiet();
    stream_t write;

    current_valid = 0;
    uop_ready = 0;
    stream_offer = 0;
    drive_stream();
    redirect.valid = 1;
    redirect.flush_all = 1;
    redirect.cause = CAUSE_EXCEPTION;
    redirect.ftq_idx = ftq_idx_t'(DEPTH - 1);
    @(posedge clk);
    #1;
    redirect.valid = 0;
    redirect.flush_all = 0;
    write.idx = uoc_wr.expect_idx;
    write.uop_v = '0;
    write.uop = '0;
    write.block_end = 1;
    for (int lane = 0; lane < DELIVER_W; lane++) begin
      write.uop_v[lane] = 1'b1;
      write.uop[lane].pc = vaddr_t'(REGION + 2 * lane);
      write.uop[lane].rvc = 1'b1;
      write.uop[lane].fu = FU_ALU;
      write.uop[lane].ftq_idx = write.idx;
      write.uop[lane].offset = OFF_W'(lane);
      write.uop[lane].last = (lane == DELIVER_W - 1);
    end
    stream_q.delete();
    stream_q.push_back(write);
    stream_offer = 1;
    drive_stream();
    #3;
    if (!uoc_wr.valid) begin
      errors++;
      $display("%0t ERROR reset case: queue did not take the group", $time);
    end
    @(posedge clk);
    #1;
    void'(stream_q.pop_front());
    stream_offer = 0;
    drive_stream();
    #3;
    if (uop_valid != '1) begin
      errors++;
      $display("%0t ERROR reset case: slots %b presented before reset", $time, uop_valid);
    end

    for (int cycle = 0; cycle < 3; cycle++) begin
      @(posedge clk);
      #1;
      rst = (cycle < 2);
      #3;
      if (uop_valid != '0) begin
        errors++;
        if (rst) $display("%0t ERROR slots %b presented in reset", $time, uop_valid);
        else
          $display("%0t ERROR slots %b presented in the first cycle after reset", $time, uop_valid);
      end
    end
    while (expected.size() > 0) void'(expected.pop_front());
    reset_model();
  endtask

  // cycles from the take of the block on the last parcel of a page to the head presenting its
  // first instruction, a straddler completed by the next block unless plain is set, with the next
  // block's decision held back for lag cycles and its first parcel offered beside the first block
  // when bypass is set
  task automatic straddle_latency(bit hit, int lag, bit bypass, bit plain, output int latency);
    block_t first;
    block_t second;
    bit shown;
    bit taken;
    int count;
    int taken_at;
    longint unsigned page;

    latency = -1;
    count = 0;
    taken_at = 0;
    uop_ready = 1;
    stream_offer = 0;
    drive_stream();
    stream_q.delete();
    staged.delete();

    @(posedge clk);
    #1;
    redirect.valid = 1;
    redirect.flush_all = 1;
    redirect.cause = CAUSE_EXCEPTION;
    redirect.ftq_idx = ftq_idx_t'(DEPTH - 1);
    @(posedge clk);
    #1;
    redirect.valid = 0;
    redirect.flush_all = 0;

    // addi a0, a0, 1 on the last parcel of a page, then a page of c.nop
    page = (REGION + 64'h1000) >> 1;
    memory[page-1] = plain ? 16'h0001 : 16'h0513;
    memory[page] = 16'h0015;
    for (int p = 1; p < BLOCK_PARCELS; p++) memory[page+p] = 16'h0001;

    first = '{default: '0};
    first.idx = '0;
    first.start = vaddr_t'(REGION + 64'h0ffe);
    first.end_off = '0;
    first.target = vaddr_t'(REGION + 64'h1000);
    second = '{default: '0};
    second.idx = ftq_idx_t'(1);
    second.start = vaddr_t'(REGION + 64'h1000);
    second.end_off = OFF_W'(BLOCK_PARCELS - 1);
    second.target = second.start + vaddr_t'(2 * BLOCK_PARCELS);

    shown = 0;
    for (int index = 0; index < 2 && !shown; index++) begin
      block_t b;
      bit left;

      b = (index == 0) ? first : second;
      pred_table[b.idx] = '0;
      pred_table[b.idx].end_off = b.end_off;
      pred_table[b.idx].target = b.target;
      current = b;
      current_hit = (index == 1) && hit;
      decision_lag = (index == 1) ? lag : 0;
      next_offer = (index == 0) && bypass;
      next_offer_parcel = read_parcel(second.start);
      for (int p = 0; p < BLOCK_PARCELS; p++) begin
        current_data[16*p+:16] = read_parcel(b.start + vaddr_t'(2 * p));
      end
      current_valid = 1;
      fresh = 1;
      left = 0;
      for (int cycle = 0; cycle < 40 && !shown && !left; cycle++) begin
        #3;
        if (uop_valid[0] && uop[0].pc == first.start) begin
          latency = count - taken_at;
          shown   = 1;
        end
        taken = current_valid && blk.ready;
        if (index == 0 && taken) begin
          taken_at = count;
          left = 1;
        end
        @(posedge clk);
        #1;
        count++;
        fresh = 0;
        if (taken) current_valid = 0;
        if (decision_lag > 0) decision_lag--;
      end
    end
    current_valid = 0;
    current_hit   = 0;
    decision_lag  = 0;
    next_offer    = 0;
    if (latency < 0) begin
      errors++;
      $display("%0t ERROR straddler of %h never presented (hit %b, lag %0d)", $time, first.start,
               hit, lag);
    end
  endtask

  // stimulus, redirects and checking
  initial begin
    uop_t want;
    ftq_idx_t named;
    bit take;
    bit do_fix;
    bit do_flush;
    int latency_ref;
    int latency_miss;
    int latency_hit;
    int latency_bypass;
    int latency_plain;
    int latency_bypass_hit;

    trace = $test$plusargs("trace");
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = READY_PCT;
    if (!$value$plusargs("hit=%d", hit_pct)) hit_pct = 40;
    hits = 0;
    hit_straddles = 0;
    current_hit = 0;
    decision_lag = 0;
    stream_offer = 0;
    uoc_offer = 0;
    drive_stream();
    errors = 0;
    observed = 0;
    fixes_seen = 0;
    flushes = 0;
    faults_seen = 0;
    fused_seen = 0;
    straddles = 0;
    full_cycles = 0;
    fed_blocks = 0;
    next_offer = 0;
    next_offer_parcel = '0;
    bypasses = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = SEED;
    void'($urandom(seed));
    reset_model();
    mode = FEED;
    next_idx = '0;
    next_start = vaddr_t'(REGION);
    current_valid = 0;
    fresh = 0;
    current = '{default: '0};
    current_data = '0;
    fix_delay = 0;
    fix_seen = 0;
    for (int entry = 0; entry < DEPTH; entry++) pred_table[entry] = '0;

    redirect.valid = 0;
    redirect.cause = CAUSE_MISPREDICT;
    redirect.ftq_idx = '0;
    redirect.offset = '0;
    redirect.target = '0;
    redirect.flush_all = 0;
    redirect.inclusive = 0;
    redirect.kind = BR_NONE;
    redirect.taken = 0;
    redirect.rvc = 0;
    redirect.br_target = '0;
    redirect.sfence_vaddr = '0;
    redirect.sfence_asid = '0;
    redirect.sfence_rs1_zero = 0;
    redirect.sfence_rs2_zero = 0;
    redirect.halted = 0;
    uop_ready = 0;
    uoc_offer = 0;

    rst = 1;
    repeat (3) @(posedge clk);
    #1;
    rst = 0;

    take = 0;
    do_fix = 0;
    do_flush = 0;
    for (int cycle = 0; cycle < BLOCKS * 8; cycle++) begin

      @(posedge clk);
      #1;

      // advance
      fresh = 0;
      if (take && current_hit) begin
        while (staged.size() > 0) stream_q.push_back(staged.pop_front());
      end
      if (take) current_valid = 0;
      if (decision_lag > 0) decision_lag--;
      if (do_flush) begin
        current_valid = 0;
        restart(named);
      end else if (do_fix) begin
        current_valid = 0;
        next_promised = 0;
        fix_pending = 0;
        fix_seen = 0;
        next_idx = idx_next(fix_expect.ftq_idx);
        next_start = fix_next_start;
        mode = (align_stopped || decode_stopped) ? WAIT_DRAIN : FEED;
      end else if (fix_seen && fix_delay > 0) begin
        fix_delay--;
      end

      // drive this cycle
      // a block whose first parcel was taken follows in the next cycle, as from the I-cache
      if (!current_valid && fed_blocks < BLOCKS && (next_promised || pick(100) < 85)) next_block();
      next_offer = current_valid && (fed_blocks < BLOCKS) && !next_start[VA_W-1] &&
          (pick(100) < 50);
      next_offer_parcel = next_offer ? read_parcel(next_start) : '0;
      uop_ready = (pick(100) < ready_pct);
      uoc_offer = (pick(100) < 20);
      stream_offer = (stream_q.size() > 0) && (pick(100) < 85);
      drive_stream();
      do_fix   = (mode == WAIT_FIX) && fix_seen && (fix_delay == 0);
      do_flush = 0;
      if (mode == WAIT_DRAIN && expected.size() == 0 && !pend_valid && !fix_pending) do_flush = 1;
      if (mode == FEED && !fix_pending && pick(1000) < 4) do_flush = 1;
      named = idx_prev(next_idx);
      redirect.valid = do_fix || do_flush;
      redirect.flush_all = do_flush;
      redirect.cause = do_flush ? CAUSE_EXCEPTION : CAUSE_PREDECODE;
      redirect.ftq_idx = do_flush ? named : fix_expect.ftq_idx;

      #3;

      // sample
      take = current_valid && blk.ready;
      if (take && next_offer) next_promised = 1;
      if (u_align.bypass) bypasses++;
      if (uoc_wr.valid) void'(stream_q.pop_front());
      if (ev_full) full_cycles++;
      if (trace) begin
        if (current_valid)
          $display(
              "%0t blk idx %0d start %h end %0d taken %b target %h fault %b/%0d ready %b",
              $time,
              current.idx,
              current.start,
              current.end_off,
              current.taken,
              current.target,
              current.fault,
              current.fault_off,
              blk.ready
          );
        if (inst.valid) begin
          $display("%0t inst v %b idx %0d end %b ready %b", $time, inst.inst_v, inst.ftq_idx,
                   inst.block_end, inst.ready);
          for (int lane = 0; lane < DECODE_W; lane++)
          if (inst.inst_v[lane])
            $display(
                "      off %0d pc %h bits %h rvc %b last %b fault %b pt %b ptgt %h",
                inst.inst[lane].offset,
                inst.inst[lane].pc,
                inst.inst[lane].bits,
                inst.inst[lane].rvc,
                inst.inst[lane].last,
                inst.inst[lane].fault,
                inst.inst[lane].pred_taken,
                inst.inst[lane].pred_target
            );
        end
        if (redirect.valid)
          $display("%0t redirect flush %b idx %0d", $time, redirect.flush_all, redirect.ftq_idx);
      end
      if (correction.valid) begin
        fixes_seen++;
        if (!fix_pending || mode != WAIT_FIX || fix_seen) begin
          errors++;
          $display("%0t ERROR unexpected correction idx %0d offset %0d", $time, correction.ftq_idx,
                   correction.offset);
        end else if ({correction.ftq_idx, correction.offset, correction.target, correction.kind,
                      correction.taken, correction.rvc, correction.br_target} != fix_expect) begin
          errors++;
          $display(
              "%0t ERROR correction idx %0d off %0d tgt %h kind %0d taken %b rvc %b br %h, expected idx %0d off %0d tgt %h kind %0d taken %b rvc %b br %h",
              $time, correction.ftq_idx, correction.offset, correction.target, correction.kind,
              correction.taken, correction.rvc, correction.br_target, fix_expect.ftq_idx,
              fix_expect.offset, fix_expect.target, fix_expect.kind, fix_expect.taken,
              fix_expect.rvc, fix_expect.br_target);
        end
        fix_seen  = 1;
        fix_delay = pick(4);
      end
      if (uop_ready) begin
        for (int slot = 0; slot < DELIVER_W; slot++) begin
          if (uop_valid[slot]) begin
            observed++;
            if (uop[slot].fused) fused_seen++;
            if (uop[slot].fault) faults_seen++;
            if (expected.size() == 0) begin
              errors++;
              $display("%0t ERROR unexpected uop %s", $time, show(uop[slot]));
            end else begin
              want = expected.pop_front();
              if (uop[slot] !== want) begin
                errors++;
                $display("%0t ERROR uop mismatch\n  seen     %s\n  expected %s", $time, show(
                         uop[slot]), show(want));
              end
            end
          end
        end
      end

      if (errors > 20) break;
      if (fed_blocks >= BLOCKS && !current_valid && mode == FEED && expected.size() == 0) break;
    end

    // drain and look for strays
    @(posedge clk);
    #1;
    uop_ready = 1;
    redirect.valid = 0;
    current_valid = 0;
    repeat (60) begin
      stream_offer = (stream_q.size() > 0);
      drive_stream();
      #3;
      if (uoc_wr.valid) void'(stream_q.pop_front());
      for (int slot = 0; slot < DELIVER_W; slot++) begin
        if (uop_valid[slot]) begin
          if (expected.size() == 0) begin
            errors++;
            $display("%0t ERROR stray uop %s", $time, show(uop[slot]));
          end else begin
            want = expected.pop_front();
            if (uop[slot] !== want) begin
              errors++;
              $display("%0t ERROR uop mismatch in drain\n  seen     %s\n  expected %s", $time,
                       show(uop[slot]), show(want));
            end
          end
        end
      end
      @(posedge clk);
      #1;
    end
    if (expected.size() > 0) begin
      errors++;
      $display("ERROR %0d expected micro-ops never delivered, next %s", expected.size(), show(
               expected[0]));
    end

    check_reset_quiet();

    // the straddler does not wait for the decision of the block that completes it
    straddle_latency(0, 0, 0, 0, latency_ref);
    straddle_latency(0, 2, 0, 0, latency_miss);
    straddle_latency(1, 2, 0, 0, latency_hit);
    $display(
        "straddler latency %0d cycles, %0d and %0d with the decision of a miss and a hit 2 cycles late",
        latency_ref, latency_miss, latency_hit);
    if (latency_miss != latency_ref || latency_hit != latency_ref) begin
      errors++;
      $display("ERROR straddler waited for the decision of the block that completes it");
    end

    // with the next block's first parcel from the tag stage the straddler reaches the head as a
    // 16-bit instruction in its place does
    straddle_latency(0, 0, 0, 1, latency_plain);
    straddle_latency(0, 2, 1, 0, latency_bypass);
    straddle_latency(1, 2, 1, 0, latency_bypass_hit);
    $display(
        "straddler latency %0d and %0d cycles with the first parcel of a miss and a hit offered, %0d for a 16-bit instruction",
        latency_bypass, latency_bypass_hit, latency_plain);
    if (latency_bypass != latency_plain || latency_bypass_hit != latency_plain) begin
      errors++;
      $display("ERROR straddler did not leave with its own block");
    end

    $display(
        "blocks %0d hits %0d (%0d completing a straddle) uops %0d fused %0d faults %0d corrections %0d flushes %0d straddles %0d full %0d straddlers from the tag stage %0d",
        fed_blocks, hits, hit_straddles, observed, fused_seen, faults_seen, fixes_seen, flushes,
        straddles, full_cycles, bypasses);
    if (errors == 0) $display("PASS decode smoke seed %0d", seed);
    else $display("FAIL decode smoke seed %0d: %0d errors", seed, errors);
    $finish;
  end

endmodule
