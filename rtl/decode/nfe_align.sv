module nfe_align
  import nfe_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    nfe_redirect_if.unit redirect,
    nfe_fetch_block_if.align blk,
    nfe_uoc_lookup_if.uoc lookup,
    nfe_ftq_rd_if.reader ftq_rd,
    nfe_uoc_align_if.align uoc,
    nfe_inst_if.align inst,
    nfe_correction_if.align correction
);

  localparam int unsigned COUNT_W = OFF_W + 1;
  localparam logic [COUNT_W-1:0] GROUP = COUNT_W'(DECODE_W);

  // one entry per block in the I-cache output queue, with a spare
  localparam int unsigned PRED_DEPTH = 4;
  localparam int unsigned PRED_CNT_W = $clog2(PRED_DEPTH + 1);

  // final prediction of a block, read when it leaves the I-cache tag stage
  typedef struct packed {
    logic [OFF_W-1:0] end_off;
    logic taken;
    vaddr_t target;
  } block_pred_t;

  // first parcel of a 32-bit instruction that ends in the next block
  typedef struct packed {
    vaddr_t pc;
    logic [15:0] bits;
    ftq_idx_t ftq_idx;
    logic [OFF_W-1:0] offset;
    vaddr_t next_start;
  } partial_t;

  typedef struct packed {
    ftq_idx_t ftq_idx;
    logic [OFF_W-1:0] offset;
    vaddr_t target;
    br_kind_e kind;
    logic taken;
    logic rvc;
    vaddr_t br_target;
  } fix_t;

  // registered state
  logic out_valid_q;
  logic [DECODE_W-1:0] out_v_q;
  inst_t [DECODE_W-1:0] out_inst_q;
  ftq_idx_t out_idx_q;
  logic out_end_q;
  logic out_tail_q;
  logic [COUNT_W-1:0] base_q;
  logic tail_done_q;
  logic part_valid_q;
  logic part_keep_q;
  partial_t part_q;
  logic waiting_q;
  logic stopped_q;
  logic fix_valid_q;
  fix_t fix_q;
  block_pred_t [PRED_DEPTH-1:0] pred_q;
  logic [PRED_CNT_W-1:0] pred_count_q;

  // block view
  logic pred_taken;
  vaddr_t pred_target;
  logic [OFF_W-1:0] end_off;
  logic [BLOCK_PARCELS-1:0][15:0] parcel;
  logic [BLOCK_PARCELS-1:0] is_rvc;
  vaddr_t [BLOCK_PARCELS-1:0] parcel_pc;
  logic [BLOCK_PARCELS-1:0][31:0] window;
  br_kind_e [BLOCK_PARCELS-1:0] kind;
  logic [BLOCK_PARCELS-1:0] direct;
  vaddr_t [BLOCK_PARCELS-1:0] target;
  vaddr_t fall_through;
  logic unused_carry;

  // boundaries and cut
  logic tail_first;
  logic [BLOCK_PARCELS-1:0] starts;
  logic [BLOCK_PARCELS-1:0] in_block;
  logic [BLOCK_PARCELS-1:0] straddle;
  logic [BLOCK_PARCELS-1:0] fault_hit;
  logic [BLOCK_PARCELS-1:0] jump_miss;
  logic [BLOCK_PARCELS-1:0] wrong_target;
  logic [BLOCK_PARCELS-1:0] fix_here;
  logic [BLOCK_PARCELS-1:0] term;
  logic [BLOCK_PARCELS-1:0] term_before;
  logic [BLOCK_PARCELS-1:0] deliver;
  logic [BLOCK_PARCELS-1:0][COUNT_W-1:0] prefix;
  logic [BLOCK_PARCELS-1:0][COUNT_W-1:0] rank;
  logic [COUNT_W-1:0] deliver_count;
  logic partial_capture;
  logic cut_taken;
  logic tail_cut;
  logic fix_term;
  logic fault_term;
  logic [OFF_W-1:0] term_off;
  br_kind_e term_kind;
  logic term_rvc;
  logic term_direct;
  logic term_taken;
  vaddr_t term_target;
  logic block_taken;
  vaddr_t block_next;

  // group assembly
  logic flush_all;
  logic out_free;
  logic paired;
  logic hit;
  logic active;
  logic work;
  logic pop;
  logic straddle_turn;
  logic straddle_fault;
  logic early;
  logic bypass_turn;
  logic bypass;
  logic own_turn;
  logic joined;
  logic [COUNT_W-1:0] lead;
  logic final_group;
  logic emit_block;
  logic load_early;
  logic load_group;
  logic finish_block;
  logic [DECODE_W-1:0] group_v;
  inst_t [DECODE_W-1:0] group_inst;
  ftq_idx_t group_idx;
  logic group_end;
  logic group_tail;
  fix_t fix_next;

  // predictions wait beside the blocks in the I-cache output queue
  assign ftq_rd.idx = lookup.ftq_idx;

  always_ff @(posedge clk_i) begin
    if (rst_i || redirect.valid) begin
      pred_count_q <= '0;
    end else begin
      pred_count_q <= pred_count_q + PRED_CNT_W'(lookup.valid) - PRED_CNT_W'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    block_pred_t [PRED_DEPTH-1:0] entries;

    entries = pred_q;
    if (pop) begin
      for (int i = 0; i < PRED_DEPTH - 1; i++) entries[i] = entries[i+1];
    end
    for (int i = 0; i < PRED_DEPTH; i++) begin
      if (lookup.valid && pred_count_q - PRED_CNT_W'(pop) == PRED_CNT_W'(i)) begin
        entries[i] = '{
            end_off: ftq_rd.pred.end_off,
            taken: ftq_rd.pred.taken,
            target: ftq_rd.pred.target
        };
      end
    end
    pred_q <= entries;
  end

  assign pred_taken = pred_q[0].taken;
  assign pred_target = pred_q[0].target;
  assign end_off = pred_q[0].end_off;
  assign parcel = blk.data;

  // per-parcel predecode and target adders
  for (genvar p = 0; p < BLOCK_PARCELS; p++) begin : g_parcel
    logic [PAGE_OFF_W-1:0] page_off;

    assign page_off = blk.start[PAGE_OFF_W-1:0] + PAGE_OFF_W'(2 * p);
    assign parcel_pc[p] = {blk.start[VA_W-1:PAGE_OFF_W], page_off};
    assign is_rvc[p] = (parcel[p][1:0] != 2'b11);

    if (p < BLOCK_PARCELS - 1) begin : g_pair
      assign window[p] = {parcel[p+1], parcel[p]};
    end else begin : g_edge
      assign window[p] = {16'h0000, parcel[p]};
    end

    nfe_predecode u_predecode (
        .bits_i(window[p]),
        .pc_i(parcel_pc[p]),
        .kind_o(kind[p]),
        .direct_o(direct[p]),
        .target_o(target[p])
    );
  end

  // start of the next block when this one falls through
  nfe_sklansky_add #(
      .WIDTH(VA_W)
  ) u_fall_through (
      .a_i(blk.start),
      .b_i(VA_W'({COUNT_W'(end_off) + COUNT_W'(1), 1'b0})),
      .sum_o(fall_through),
      .carry_o(unused_carry)
  );


  // instruction boundaries, parcel 0 is a tail after a straddling instruction
  assign tail_first = part_valid_q || tail_done_q || uoc.dec_skip;

  always_comb begin
    starts = '0;
    starts[0] = !tail_first;
    starts[1] = tail_first || is_rvc[0];
    for (int p = 2; p < BLOCK_PARCELS; p++) begin
      starts[p] = (starts[p-1] && is_rvc[p-1]) || (starts[p-2] && !is_rvc[p-2]);
    end
  end

  // corrections and faults per instruction
  always_comb begin
    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      logic [COUNT_W-1:0] last_parcel;
      logic taken_end;

      last_parcel = COUNT_W'(p) + COUNT_W'(!is_rvc[p]);
      in_block[p] = starts[p] && (OFF_W'(p) <= end_off);
      straddle[p] = !is_rvc[p] && (OFF_W'(p) == end_off);
      taken_end = pred_taken && (last_parcel == COUNT_W'(end_off));
      fault_hit[p] = blk.fault && ((OFF_W'(p) >= blk.fault_off) ||
                                   (last_parcel == COUNT_W'(blk.fault_off)));
      jump_miss[p] = direct[p] && (kind[p] != BR_COND) && !taken_end && !straddle[p];
      wrong_target[p] = taken_end && direct[p] && (target[p] != pred_target);
      fix_here[p] = !fault_hit[p] &&
          (jump_miss[p] || wrong_target[p] || (taken_end && (kind[p] == BR_NONE)));
      term[p] = in_block[p] && (fix_here[p] || fault_hit[p]);
    end
  end

  always_comb begin
    logic seen;

    seen = 1'b0;
    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      term_before[p] = seen;
      seen = seen || term[p];
    end
  end

  // ranks of the instructions, a prefix count over the block
  always_comb begin
    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      prefix[p] = COUNT_W'(in_block[p]);
    end
    for (int distance = 1; distance < BLOCK_PARCELS; distance = distance * 2) begin
      for (int p = BLOCK_PARCELS - 1; p >= distance; p--) begin
        prefix[p] = prefix[p] + prefix[p-distance];
      end
    end
    rank[0] = '0;
    for (int p = 1; p < BLOCK_PARCELS; p++) begin
      rank[p] = prefix[p-1];
    end
  end

  // delivered instructions
  always_comb begin
    partial_capture = 1'b0;
    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      deliver[p] = in_block[p] && !term_before[p] && !(straddle[p] && !fault_hit[p]);
      partial_capture = partial_capture ||
          (in_block[p] && straddle[p] && !term_before[p] && !fault_hit[p]);
    end
  end

  always_comb begin
    logic [BLOCK_PARCELS-1:0][COUNT_W-1:0] level;

    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      level[p] = COUNT_W'(deliver[p]);
    end
    for (int width = 1; width < BLOCK_PARCELS; width = width * 2) begin
      for (int p = 0; p + width < BLOCK_PARCELS; p = p + 2 * width) begin
        level[p] = level[p] + level[p+width];
      end
    end
    deliver_count = level[0];
  end

  assign cut_taken = partial_capture && pred_taken;

  // a taken end on the tail of the previous block's instruction
  assign tail_cut  = tail_first && pred_taken && (end_off == '0);

  // terminating instruction
  always_comb begin
    fix_term = 1'b0;
    fault_term = 1'b0;
    term_off = '0;
    term_kind = BR_NONE;
    term_rvc = 1'b0;
    term_direct = 1'b0;
    term_taken = 1'b0;
    term_target = '0;
    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      if (term[p] && !term_before[p]) begin
        fix_term = fix_here[p];
        fault_term = fault_hit[p];
        term_off = OFF_W'(p);
        term_kind = kind[p];
        term_rvc = is_rvc[p];
        term_direct = direct[p];
        term_taken = jump_miss[p] || wrong_target[p];
        term_target = target[p];
      end
    end
  end

  // outcome carried by the last instruction of the block
  always_comb begin
    if (fix_term) begin
      block_taken = term_taken;
      block_next  = term_taken ? term_target : fall_through;
    end else begin
      block_taken = pred_taken;
      block_next  = pred_taken ? pred_target : fall_through;
    end
  end

  // correction request
  always_comb begin
    fix_next.ftq_idx = blk.ftq_idx;
    if (fix_term) begin
      fix_next.offset = term_off;
      fix_next.kind = term_kind;
      fix_next.taken = term_taken;
      fix_next.rvc = term_rvc;
      fix_next.target = block_next;
      fix_next.br_target = term_direct ? term_target : block_next;
    end else begin
      // a taken end inside a 32-bit instruction is cut after the parcel it names
      fix_next.offset = end_off;
      fix_next.kind = BR_NONE;
      fix_next.taken = 1'b0;
      fix_next.rvc = 1'b1;
      fix_next.target = fall_through;
      fix_next.br_target = fall_through;
    end
  end

  // cycle control
  assign flush_all = redirect.valid && redirect.flush_all;
  assign out_free = !out_valid_q || inst.ready;
  assign paired = blk.valid && uoc.dec_valid && (uoc.dec_ftq_idx == blk.ftq_idx) &&
      (pred_count_q != '0);
  // a block whose decision has not arrived gives nothing of its own, as a hit does
  assign hit = uoc.dec_hit || !paired;
  assign active = paired && !redirect.valid && !waiting_q && !stopped_q;
  assign straddle_turn = part_valid_q && !tail_done_q;
  assign work = active && (out_free || (hit && !straddle_turn));
  assign straddle_fault = blk.fault && (blk.fault_off == '0);

  // the straddler goes alone from the next block's first parcel while that block's decision is
  // still missing, and the block follows later with its first parcel as a tail
  assign early = straddle_turn && !straddle_fault && blk.valid && (pred_count_q != '0) && !paired &&
      !redirect.valid && !waiting_q && !stopped_q && out_free;

  // the straddler takes lane 0 of the first group of the block that completes it
  assign own_turn = !hit && !(straddle_turn && straddle_fault);
  assign joined = straddle_turn && own_turn;
  assign lead = COUNT_W'(joined);

  assign final_group = (deliver_count + lead <= base_q + GROUP);
  assign emit_block = (deliver_count > base_q) || !partial_capture;
  assign load_early = early || (work && (straddle_turn || (!hit && emit_block)));

  // A block whose final group would hold nothing but its straddler completes it from the first
  // parcel of the next block, which the I-cache gives from its tag stage when that block is a
  // clean hit. The late next_valid only loads the valids and the straddle state, while the
  // instruction register is written from the early turn.
  assign bypass_turn = work && !hit && final_group && !straddle_turn && !emit_block && !pred_taken;
  assign bypass = bypass_turn && blk.next_valid;
  assign load_group = load_early || bypass;
  assign finish_block = work && own_turn && final_group;
  assign pop = work && (!own_turn || final_group);

  assign blk.ready = pop;
  assign uoc.dec_pop = pop;
  assign uoc.dec_fix = waiting_q;

  // straddle report of a decoded block with its first group, so that a block of several groups
  // gives it before it leaves
  assign uoc.str_valid = work && !hit && (base_q == '0);
  assign uoc.str_ftq_idx = blk.ftq_idx;
  assign uoc.str_straddle = partial_capture && own_turn;

  // group of up to six instructions
  always_comb begin
    logic [COUNT_W-1:0] want;
    logic is_last;
    int at;

    want = '0;
    is_last = 1'b0;
    at = 0;
    group_v = '0;
    group_inst = '0;
    group_idx = blk.ftq_idx;
    group_end = final_group && !partial_capture;
    group_tail = joined;

    if (straddle_turn) begin
      group_v[0] = 1'b1;
      group_inst[0].pc = part_q.pc;
      group_inst[0].bits = {parcel[0], part_q.bits};
      group_inst[0].ftq_idx = part_q.ftq_idx;
      group_inst[0].offset = part_q.offset;
      group_inst[0].last = 1'b1;
      group_inst[0].pred_target = part_q.next_start;
      if (straddle_fault) begin
        group_inst[0].bits  = '0;
        group_inst[0].fault = 1'b1;
        group_inst[0].cause = blk.cause;
        // the next block's start wraps at 2^40, the trap value does not
        group_inst[0].tval  = pc_of(part_q.pc) + 64'd2;
      end
      if (!joined) begin
        group_idx = part_q.ftq_idx;
        group_end = 1'b1;
      end
    end

    // after a straddler the block's instructions move up one lane
    if (own_turn) begin
      for (int lane = 0; lane < DECODE_W; lane++) begin
        want = base_q + COUNT_W'(lane);
        is_last = !partial_capture && (want + COUNT_W'(1) == deliver_count);
        at = lane + int'(lead);
        if (at < DECODE_W) begin
          for (int p = 0; p < BLOCK_PARCELS; p++) begin
            if (deliver[p] && (rank[p] == want)) begin
              group_v[at] = 1'b1;
              group_inst[at].pc = parcel_pc[p];
              group_inst[at].bits = is_rvc[p] ? {16'h0000, parcel[p]} : window[p];
              group_inst[at].rvc = is_rvc[p];
              group_inst[at].offset = OFF_W'(p);
              if (fault_hit[p]) begin
                group_inst[at].bits  = '0;
                group_inst[at].rvc   = 1'b0;
                group_inst[at].fault = 1'b1;
                group_inst[at].cause = blk.cause;
                group_inst[at].tval  = blk.fault_tval;
              end
            end
          end
          group_inst[at].ftq_idx = blk.ftq_idx;
          if (group_v[at] && is_last) begin
            group_inst[at].last = 1'b1;
            group_inst[at].pred_taken = block_taken;
            group_inst[at].pred_target = block_next;
          end
        end
      end
    end

    // straddler completed from the tag stage
    if (bypass_turn) begin
      group_v[0] = 1'b1;
      group_inst[0].pc = parcel_pc[end_off];
      group_inst[0].bits = {blk.next_parcel, parcel[end_off]};
      group_inst[0].ftq_idx = blk.ftq_idx;
      group_inst[0].offset = end_off;
      group_inst[0].last = 1'b1;
      group_inst[0].pred_target = fall_through;
      group_end = 1'b1;
    end
  end

  // output register
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      out_valid_q <= 1'b0;
      out_v_q <= '0;
      out_end_q <= 1'b0;
      out_tail_q <= 1'b0;
      out_idx_q <= '0;
    end else if (flush_all) begin
      out_valid_q <= 1'b0;
      out_v_q <= '0;
    end else if (out_free) begin
      out_valid_q <= load_group;
      out_v_q <= load_group ? group_v : '0;
      if (load_group) begin
        out_end_q  <= group_end;
        out_tail_q <= group_tail;
        out_idx_q  <= group_idx;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free && (load_early || bypass_turn)) begin
      out_inst_q <= group_inst;
    end
  end

  // block progress, partial instruction and stop states
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      base_q <= '0;
      tail_done_q <= 1'b0;
      part_valid_q <= 1'b0;
      part_keep_q <= 1'b0;
      waiting_q <= 1'b0;
      stopped_q <= 1'b0;
      fix_valid_q <= 1'b0;
    end else begin
      fix_valid_q <= 1'b0;
      if (redirect.valid) begin
        base_q <= '0;
        tail_done_q <= 1'b0;
        waiting_q <= 1'b0;
        stopped_q <= 1'b0;
        part_keep_q <= 1'b0;
        if (redirect.flush_all || !part_keep_q) begin
          part_valid_q <= 1'b0;
        end
      end else if (early) begin
        part_valid_q <= 1'b0;
        part_keep_q  <= 1'b0;
        tail_done_q  <= 1'b1;
      end else if (work) begin
        if (straddle_turn) begin
          part_valid_q <= 1'b0;
          part_keep_q  <= 1'b0;
        end
        if (straddle_turn && straddle_fault) begin
          stopped_q <= 1'b1;
        end else if (hit) begin
          tail_done_q <= 1'b0;
        end else if (final_group) begin
          base_q <= '0;
          tail_done_q <= bypass;
          part_valid_q <= partial_capture && !bypass;
          part_keep_q <= cut_taken;
          if (fix_term || cut_taken || tail_cut) begin
            fix_valid_q <= 1'b1;
            waiting_q   <= 1'b1;
          end
          if (fault_term) begin
            stopped_q <= 1'b1;
          end
        end else begin
          base_q <= base_q + GROUP - lead;
          if (straddle_turn) begin
            tail_done_q <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (finish_block && partial_capture) begin
      part_q.pc <= parcel_pc[end_off];
      part_q.bits <= parcel[end_off];
      part_q.ftq_idx <= blk.ftq_idx;
      part_q.offset <= end_off;
      part_q.next_start <= fall_through;
    end
    if (finish_block) begin
      fix_q <= fix_next;
    end
  end

  // outputs
  assign inst.valid = out_valid_q;
  assign inst.inst_v = out_v_q;
  assign inst.inst = out_inst_q;
  assign inst.ftq_idx = out_idx_q;
  assign inst.block_end = out_end_q;
  assign inst.tail = out_tail_q;

  assign correction.valid = fix_valid_q && !redirect.valid;
  assign correction.ftq_idx = fix_q.ftq_idx;
  assign correction.offset = fix_q.offset;
  assign correction.target = fix_q.target;
  assign correction.kind = fix_q.kind;
  assign correction.taken = fix_q.taken;
  assign correction.rvc = fix_q.rvc;
  assign correction.br_target = fix_q.br_target;

endmodule
