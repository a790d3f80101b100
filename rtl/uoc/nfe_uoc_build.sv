module nfe_uoc_build
  import nfe_pkg::*;
  import nfe_uoc_pkg::*;
#(
    parameter  int unsigned SETS  = 64,
    parameter  int unsigned WAYS  = UOC_WAYS,
    localparam int unsigned SET_W = $clog2(SETS)
) (
    input logic clk_i,
    input logic rst_i,
    nfe_redirect_if.unit redirect,
    nfe_inval_if.uoc inval,
    nfe_uop_wr_if.monitor build,

    // decoded blocks in fetch order
    input logic brec_push_i,
    input uoc_brec_t brec_i,

    // tags of the set being written
    output logic [SET_W-1:0] bc_set_o,
    input logic [WAYS-1:0] bc_valid_i,
    input logic [WAYS-1:0] bc_used_i,
    input uoc_tag_t [WAYS-1:0] bc_tag_i,
    input logic [WAYS-1:0] lock_ways_i,
    input logic [1:0][WAYS-1:0] data_busy_i,

    // line write and the chain it replaces
    output logic wr_valid_o,
    output logic [SET_W-1:0] wr_set_o,
    output logic [SLOT_W-1:0] wr_way_o,
    output uoc_tag_t wr_tag_o,
    output uoc_meta_t wr_meta_o,
    output uoc_line_t wr_data_o,
    output logic clr_valid_o,
    output logic [SET_W-1:0] clr_set_o,
    output logic [WAYS-1:0] clr_ways_o,

    // line aged by a declined write
    output logic age_o,
    output logic [SET_W-1:0] age_set_o,
    output logic [SLOT_W-1:0] age_way_o,

    // read of the chain's last line for an append that fills it, and the macro outputs
    output logic fill_rd_o,
    output logic [SET_W-1:0] fill_rd_set_o,
    output logic [SLOT_W-1:0] fill_rd_way_o,
    input uoc_line_t [1:0][WAYS-1:0] rdata_i
);

  localparam int unsigned REC_DEPTH = 8;
  localparam int unsigned REC_PTR_W = 3;
  localparam int unsigned REC_COUNT_W = 4;
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned LANE_W = $clog2(UOPQ_IN_W);

  typedef logic [WAYS-1:0] way_mask_t;

  typedef struct packed {
    uoc_uop_t uop;
    logic [PARCEL_W-1:0] parcel;
    logic [2:0] len;
  } held_t;

  typedef struct packed {
    uoc_uop_t uop;
    logic [OFF_W-1:0] offset;
  } arrived_t;

  // what the collection needs of each lane of a group
  typedef struct packed {
    logic fault;
    logic fused;
    logic rvc;
    logic upper_end;
    logic [OFF_W-1:0] offset;
  } lane_t;

  logic flush;
  logic fence;

  // a predecode correction names the newest block that nfe_align took, and the decoder keeps
  // every block up to it, so the records and buffers hold no younger block and stay
  assign flush = redirect.valid && redirect.flush_all;

  // a line of a collected block is still written in the cycle of another redirect, which drops
  // the rest of the build, because a block that ends just before a redirect is otherwise never
  // built
  assign fence = redirect.valid &&
      ((redirect.cause == CAUSE_FENCE_I) || (redirect.cause == CAUSE_SFENCE_VMA));

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic lines_reported(uoc_brec_t rec);
    logic [IC_SET_W-1:0] set;
    set = rec.start[11:6];
    return inval.valid && (inval.all || ((inval.set == set) && (inval.way == rec.line_way[0])) ||
        (rec.line_cross && (inval.set == (set + IC_SET_W'(1))) &&
         (inval.way == rec.line_way[1])));
  endfunction

  // an unfused LUI or AUIPC with a destination that ends its block
  function automatic logic upper_end(uop_t uop);
    return uop.last && !uop.fused && !uop.rvc && (uop.instr[11:7] != '0) &&
        ((uop.instr[6:0] == 7'b0110111) || (uop.instr[6:0] == 7'b0010111));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // decoder groups, registered as they arrive; each micro-op goes to the collect buffer at its
  // place in the block, and the lane fields that decide what is kept wait in group_lane_q
  logic take;
  logic group_q;
  logic [UOPQ_IN_W-1:0] group_v_q;
  lane_t [UOPQ_IN_W-1:0] group_lane_q;
  ftq_idx_t group_idx_q;
  logic group_end_q;
  logic group_kept_q;
  logic [BLOCK_UOP_W-1:0] group_base_q;
  logic [BLOCK_UOP_W-1:0] arrived_count_q;
  logic [BLOCK_UOP_W-1:0] arrived_next;
  arrived_t [BLOCK_UOPS-1:0] arrived_q;
  arrived_t [UOPQ_IN_W-1:0] lane_arrived;
  logic collect_free;

  logic busy_q;
  logic pend_q;
  logic complete;
  logic write_done;
  uoc_brec_t wrec_q;
  uoc_brec_t prec_q;

  assign take = build.valid && build.ready;

  // the collect buffer keeps a block that waits for the write phase, and one that starts
  // waiting in this cycle
  assign collect_free = !pend_q && !(busy_q && !write_done && complete);

  always_comb begin
    logic [BLOCK_UOP_W:0] sum;
    sum = {1'b0, arrived_count_q};
    for (int lane = 0; lane < UOPQ_IN_W; lane++) begin
      sum = sum + (BLOCK_UOP_W + 1)'(build.uop_v[lane]);
      lane_arrived[lane].uop = pack_uop(build.uop[lane]);
      lane_arrived[lane].offset = build.uop[lane].offset;
    end
    arrived_next = (sum > (BLOCK_UOP_W + 1)'(BLOCK_UOPS)) ? BLOCK_UOP_W'(BLOCK_UOPS) :
        BLOCK_UOP_W'(sum);
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || flush) begin
      group_q <= 1'b0;
      arrived_count_q <= '0;
    end else begin
      group_q <= take;
      if (take) arrived_count_q <= build.block_end ? '0 : arrived_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      group_v_q <= build.uop_v;
      group_idx_q <= build.ftq_idx;
      group_end_q <= build.block_end;
      group_kept_q <= collect_free;
      group_base_q <= arrived_count_q;
      for (int lane = 0; lane < UOPQ_IN_W; lane++) begin
        group_lane_q[lane].fault <= build.uop[lane].fault;
        group_lane_q[lane].fused <= build.uop[lane].fused;
        group_lane_q[lane].rvc <= build.uop[lane].rvc;
        group_lane_q[lane].upper_end <= upper_end(build.uop[lane]);
        group_lane_q[lane].offset <= build.uop[lane].offset;
      end
    end
  end

  // lanes are packed from lane 0, so slot i takes lane i minus the micro-ops before the group
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < BLOCK_UOPS; slot++) begin
      logic [BLOCK_UOP_W-1:0] lane;
      lane = BLOCK_UOP_W'(slot) - arrived_count_q;
      if (take && collect_free && (lane < BLOCK_UOP_W'(UOPQ_IN_W)) &&
          build.uop_v[lane[LANE_W-1:0]]) begin
        arrived_q[slot] <= lane_arrived[lane[LANE_W-1:0]];
      end
    end
  end

  // records of decoded blocks
  uoc_brec_t [REC_DEPTH-1:0] rec_q;
  logic [REC_PTR_W-1:0] rec_rd_q;
  logic [REC_PTR_W-1:0] rec_wr_q;
  logic [REC_COUNT_W-1:0] rec_count_q;
  logic rec_push;
  logic rec_pop;
  logic rec_full;
  logic [REC_COUNT_W-1:0] rec_drop;
  uoc_brec_t head;
  logic head_valid;
  logic [REC_PTR_W-1:0] head_at;

  // the record of the registered group's block; records in front of it belong to blocks that
  // never reached the decoder output whole, and a block without a record is not built
  always_comb begin
    head_valid = 1'b0;
    head_at = rec_rd_q;
    for (int k = REC_DEPTH - 1; k >= 0; k--) begin
      logic [REC_PTR_W-1:0] at;
      at = rec_rd_q + REC_PTR_W'(k);
      if ((REC_COUNT_W'(k) < rec_count_q) && (rec_q[at].ftq_idx == group_idx_q)) begin
        head_valid = 1'b1;
        head_at = at;
      end
    end
  end

  assign head = rec_q[head_at];
  assign rec_drop = REC_COUNT_W'(REC_PTR_W'(head_at - rec_rd_q)) + REC_COUNT_W'(1);
  // a full queue drops its oldest record, whose block then is not built
  assign rec_push = brec_push_i && !flush;
  assign rec_full = (rec_count_q == REC_COUNT_W'(REC_DEPTH)) && !rec_pop;

  always_ff @(posedge clk_i) begin
    if (rst_i || flush) begin
      rec_rd_q <= '0;
      rec_wr_q <= '0;
      rec_count_q <= '0;
    end else begin
      if (rec_push) rec_wr_q <= rec_wr_q + REC_PTR_W'(1);
      if (rec_pop) begin
        rec_rd_q <= head_at + REC_PTR_W'(1);
      end else if (rec_push && rec_full) begin
        rec_rd_q <= rec_rd_q + REC_PTR_W'(1);
      end
      rec_count_q <= rec_count_q + REC_COUNT_W'(rec_push && !rec_full) - (rec_pop ? rec_drop : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < REC_DEPTH; e++) begin
      if (rec_push && (rec_wr_q == REC_PTR_W'(e))) begin
        rec_q[e] <= brec_i;
        if (lines_reported(brec_i)) rec_q[e].buildable <= 1'b0;
      end else if (lines_reported(rec_q[e])) begin
        rec_q[e].buildable <= 1'b0;
      end
    end
  end

  // collection of one block from the registered groups
  logic mine;
  logic open_q;
  logic ok_q;
  logic [1:0] stop_q;
  logic [1:0][BLOCK_UOP_W-1:0] count_q;
  logic [BLOCK_UOP_W-1:0] split_q;

  assign mine = group_q && head_valid;
  assign rec_pop = mine && group_end_q && !flush;

  logic [6:0] first_window;
  logic [PARCEL_W-1:0] block_first;
  logic [PARCEL_W:0] block_last;
  logic ok;
  logic [1:0] stop_next;
  logic [1:0][BLOCK_UOP_W-1:0] count_next;
  logic [BLOCK_UOP_W-1:0] split_next;

  assign first_window = head.start[11:5];
  assign block_first = {1'b0, head.start[4:1]};
  assign block_last = {1'b0, block_first} + (PARCEL_W + 1)'(head.end_off);

  // a block is collected only into a free buffer and only when nothing has dropped it; each
  // window keeps its micro-ops up to the first one it cannot hold, so the kept micro-ops of a
  // window sit in consecutive slots
  assign ok = (open_q ? ok_q : head.buildable) && group_kept_q;

  always_comb begin
    stop_next  = open_q ? stop_q : 2'b00;
    count_next = open_q ? count_q : '0;
    split_next = open_q ? split_q : '0;
    for (int lane = 0; lane < UOPQ_IN_W; lane++) begin
      lane_t uop;
      logic [2:0] len;
      logic [BLOCK_UOP_W-1:0] slot;
      logic [PARCEL_W-1:0] parcel;
      logic part;
      logic [PARCEL_W:0] reach;
      logic over;
      logic page_end;
      logic keep;
      uop = group_lane_q[lane];
      len = uop.fused ? 3'd4 : (uop.rvc ? 3'd1 : 3'd2);
      slot = group_base_q + BLOCK_UOP_W'(lane);
      parcel = block_first + PARCEL_W'(uop.offset);
      part = parcel[4];
      reach = {1'b0, parcel} + (PARCEL_W + 1)'(len) - (PARCEL_W + 1)'(1);
      over = ({2'b0, parcel[3:0]} + 6'(len)) > 6'd16;
      page_end = ((first_window[6:0] + 7'(part)) == 7'h7f);

      // a window ends before a fault, a fused pair crossing it, a page crossing, a straddling
      // tail in another line that its own block does not hold, and an unfused LUI or AUIPC
      // ending its block, whose ADDI the next block may hold
      keep = !uop.fault && !(uop.fused && (parcel[3:0] >= 4'd14)) && !(over && page_end) &&
          !(over && part) && !(over && (reach > block_last) && first_window[0]) &&
          !uop.upper_end && (slot < BLOCK_UOP_W'(BLOCK_UOPS));
      if (group_v_q[lane] && ok) begin
        if (uop.fault) stop_next = 2'b11;
        if (!keep) stop_next[part] = 1'b1;
        if (keep && !stop_next[part]) begin
          if (part && (count_next[1] == '0)) split_next = slot;
          count_next[part] = count_next[part] + BLOCK_UOP_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || flush) begin
      open_q <= 1'b0;
      ok_q <= 1'b0;
      stop_q <= '0;
      count_q <= '0;
      split_q <= '0;
    end else if (mine) begin
      open_q <= !group_end_q;
      ok_q <= ok;
      stop_q <= stop_next;
      count_q <= count_next;
      split_q <= split_next;
    end
  end

  // the write buffer takes a block from the collect buffer when its write phase starts, and
  // turns offsets into parcels of the block's windows
  logic load;
  logic [OFF_W-1:0] load_first;
  logic [1:0][BLOCK_UOP_W-1:0] held_end_q;
  logic [BLOCK_UOP_W-1:0] held_split_q;
  logic [1:0][BLOCK_UOP_W-1:0] pend_end_q;
  logic [BLOCK_UOP_W-1:0] pend_split_q;
  held_t [BLOCK_UOPS-1:0] held_q;

  assign load_first = complete ? head.start[4:1] : prec_q.start[4:1];

  always_ff @(posedge clk_i) begin
    if (load) begin
      for (int slot = 0; slot < BLOCK_UOPS; slot++) begin
        held_q[slot].uop <= arrived_q[slot].uop;
        held_q[slot].parcel <= {1'b0, load_first} + PARCEL_W'(arrived_q[slot].offset);
        held_q[slot].len <= stored_len(arrived_q[slot].uop);
      end
    end
  end

  // line writes, first window then second
  logic part_q;
  logic fresh_q;
  logic [BLOCK_UOP_W-1:0] index_q;
  logic [1:0] lines_left_q;
  logic [SLOT_W-1:0] rr_q;

  logic [BLOCK_UOP_W-1:0] part_end;

  assign part_end = held_end_q[part_q];

  win_t window;
  logic [SET_W-1:0] set;
  logic bank;
  way_mask_t chain;
  logic [NEXT_W-1:0] chain_next;
  logic [WIN_PARCELS-1:0] chain_starts;
  logic [2:0] chain_lines;
  logic [OFF_W-1:0] part_first;
  logic append;
  logic [BLOCK_UOP_W-1:0] skip;
  logic [BLOCK_UOP_W-1:0] line_start;
  logic [1:0] lines_allowed;

  assign window = wrec_q.start[VA_W-1:5] + WIN_W'(part_q);
  assign set = window[SET_W-1:0];
  assign bank = window[0];
  assign bc_set_o = set;
  assign part_first = held_q[index_q[3:0]].parcel[3:0];

  always_comb begin
    chain_next   = '0;
    chain_starts = '0;
    chain_lines  = '0;
    for (int way = 0; way < WAYS; way++) begin
      chain[way] = bc_valid_i[way] &&
          tag_matches(bc_tag_i[way], window, wrec_q.translated, wrec_q.asid);
      if (chain[way]) begin
        chain_starts = chain_starts | bc_tag_i[way].starts;
        chain_lines  = chain_lines + 3'd1;
        if (bc_tag_i[way].next > chain_next) chain_next = bc_tag_i[way].next;
      end
    end
  end

  // the first line of a part appends when the chain already holds its first micro-op
  always_comb begin
    append = 1'b1;
    skip = '0;
    lines_allowed = lines_left_q;
    if (fresh_q) begin
      if (chain == '0) begin
        append = 1'b0;
        lines_allowed = 2'(CHAIN_LINES);
      end else if (chain_starts[part_first] || (chain_next == NEXT_W'(part_first))) begin
        append = 1'b1;
        lines_allowed = (chain_lines >= 3'(CHAIN_LINES)) ? 2'd0 : 2'(3'(CHAIN_LINES) - chain_lines);
        for (int i = 0; i < BLOCK_UOPS; i++) begin
          if ((BLOCK_UOP_W'(i) >= index_q) && (BLOCK_UOP_W'(i) < part_end) &&
              ({1'b0, held_q[i].parcel[3:0]} < chain_next)) begin
            skip = skip + BLOCK_UOP_W'(1);
          end
        end
      end else begin
        append = 1'b0;
        lines_allowed = 2'(CHAIN_LINES);
      end
    end
  end

  assign line_start = index_q + skip;

  // last line of the chain, which an append fills before it takes a new way
  logic [WAY_W-1:0] last_way;
  uoc_tag_t last_tag;
  logic [SLOT_W-1:0] last_count;

  always_comb begin
    last_way = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (chain[way] && (bc_tag_i[way].next == chain_next)) last_way = WAY_W'(way);
    end
    last_tag   = bc_tag_i[last_way];
    last_count = '0;
    for (int p = 0; p < WIN_PARCELS; p++) last_count = last_count + SLOT_W'(last_tag.starts[p]);
  end

  // the line is read from its macro in a cycle that no lookup uses, its micro-ops are registered
  // from the macro output in the next cycle, and it is rewritten whole in the cycle after; one
  // attempt per part
  logic fill_want;
  logic fill_read;
  logic fill;
  logic fill_wait_q;
  logic fill_rd_q;
  logic fill_tried_q;
  logic [WAY_W-1:0] fill_way_q;
  uoc_uop_t [LINE_UOPS-2:0] kept_q;
  uoc_line_t last_data;
  held_t [LINE_UOPS-1:0] kept;
  logic kept_ok;
  logic [SLOT_W-1:0] kept_count;

  assign fill_want = busy_q && fresh_q && append && (chain != '0) && (line_start < part_end) &&
      (last_count < SLOT_W'(LINE_UOPS)) && !(^last_tag) && !lock_ways_i[last_way] &&
      !data_busy_i[bank][last_way] && !flush && !lines_reported(wrec_q);
  assign fill_read = fill_want && !fill_tried_q;
  assign fill = fill_want && fill_rd_q && (fill_way_q == last_way) && kept_ok;

  // a line with a free slot holds five micro-ops at most
  assign last_data = {$bits(uoc_uop_t)'(0), kept_q};

  // the stored micro-ops keep their slots, in the order of the line's starts
  always_comb begin
    logic [SLOT_W-1:0] rank;
    rank = '0;
    kept = '0;
    kept_ok = 1'b1;
    for (int p = 0; p < WIN_PARCELS; p++) begin
      if (last_tag.starts[p] && (rank < SLOT_W'(LINE_UOPS))) begin
        kept[rank].uop = last_data[rank];
        kept[rank].parcel = {part_q, 4'(p)};
        kept[rank].len = stored_len(last_data[rank]);
        rank = rank + SLOT_W'(1);
      end
    end
    for (int slot = 0; slot < LINE_UOPS; slot++) begin
      if ((SLOT_W'(slot) < last_count) && (^last_data[slot])) kept_ok = 1'b0;
    end
  end

  assign kept_count = fill ? last_count : '0;

  assign fill_rd_o = fill_read && !fill_wait_q;
  assign fill_rd_set_o = set;
  assign fill_rd_way_o = SLOT_W'(last_way);

  // line contents
  logic [BLOCK_UOP_W-1:0] line_count;
  uoc_tag_t line_tag;
  uoc_meta_t line_meta;
  uoc_line_t line_data;

  always_comb begin
    logic [BLOCK_UOP_W-1:0] left;
    logic [BLOCK_UOP_W-1:0] room;
    left = part_end - line_start;
    room = BLOCK_UOP_W'(LINE_UOPS) - BLOCK_UOP_W'(kept_count);
    line_count = (left > room) ? room : left;
  end

  always_comb begin
    line_tag = '0;
    line_meta = '0;
    line_data = '0;
    line_tag.vtag = window[WIN_W-1:4];
    line_tag.asid = wrec_q.asid;
    line_tag.translated = wrec_q.translated;
    line_tag.level = wrec_q.level;
    line_tag.global_page = wrec_q.global_page;
    line_tag.way_a = (part_q && wrec_q.start[5]) ? wrec_q.line_way[1] : wrec_q.line_way[0];
    line_tag.has_b = fill && last_tag.has_b;
    line_tag.way_b = fill ? last_tag.way_b : '0;
    for (int s = 0; s < LINE_UOPS; s++) begin
      held_t held;
      logic [NEXT_W-1:0] stop_at;
      logic [OFF_W-1:0] at;
      if (SLOT_W'(s) < kept_count) held = kept[s];
      else held = held_q[4'(line_start+BLOCK_UOP_W'(s)-BLOCK_UOP_W'(kept_count))];
      at = held.parcel[3:0];
      stop_at = NEXT_W'(at) + NEXT_W'(held.len);
      if (BLOCK_UOP_W'(s) < BLOCK_UOP_W'(kept_count) + line_count) begin
        if (s == 0) line_tag.first = at;
        line_data[s] = held.uop;
        line_tag.starts[at] = 1'b1;
        line_tag.next = stop_at;
        for (int p = 0; p < WIN_PARCELS; p++) begin
          if ((NEXT_W'(p) >= NEXT_W'(at)) && (NEXT_W'(p) + NEXT_W'(1) < stop_at))
            line_meta.cont[p] = 1'b1;
        end
        if (held.uop.fused) begin
          line_meta.fint[at] = 1'b1;
          line_meta.fint[at+OFF_W'(1)] = 1'b1;
        end
        line_meta.bkind[stop_at-NEXT_W'(1)] = held.uop.br;
        if (!part_q && wrec_q.start[5] && (stop_at > NEXT_W'(WIN_PARCELS))) begin
          line_tag.has_b = 1'b1;
          line_tag.way_b = wrec_q.line_way[1];
        end
      end
    end
    line_tag  = tag_seal(line_tag);
    line_meta = meta_seal(line_meta);
  end

  // victim: an unlocked way outside the chain being appended, invalid ones first, and never a
  // line streamed since it was written or last aged; when every usable line is in use the
  // write is declined and one line is aged, so a set that a loop overfills keeps most of it
  way_mask_t usable;
  way_mask_t replaceable;
  way_mask_t ready_ways;
  way_mask_t preferred;
  logic victim_found;
  logic [WAY_W-1:0] victim;
  logic [WAY_W-1:0] oldest;

  assign usable = ~lock_ways_i & ~(append ? chain : '0);
  assign replaceable = ~bc_valid_i | ~bc_used_i | (append ? '0 : chain);
  assign ready_ways = usable & replaceable & ~data_busy_i[bank];
  assign preferred = ready_ways & (~bc_valid_i | (append ? '0 : chain));

  always_comb begin
    victim_found = 1'b0;
    victim = '0;
    for (int i = WAYS - 1; i >= 0; i--) begin
      logic [WAY_W-1:0] way;
      way = WAY_W'((rr_q >= SLOT_W'(WAYS - i)) ? rr_q - SLOT_W'(WAYS - i) : rr_q + SLOT_W'(i));
      if (ready_ways[way]) begin
        victim_found = 1'b1;
        victim = way;
      end
    end
    for (int i = WAYS - 1; i >= 0; i--) begin
      if (preferred[i]) victim = WAY_W'(i);
    end
  end

  // both searches compare rr_q with WAYS - i, because rr_q + i can overflow SLOT_W bits
  always_comb begin
    oldest = '0;
    for (int i = WAYS - 1; i >= 0; i--) begin
      logic [WAY_W-1:0] way;
      way = WAY_W'((rr_q >= SLOT_W'(WAYS - i)) ? rr_q - SLOT_W'(WAYS - i) : rr_q + SLOT_W'(i));
      if (usable[way]) oldest = way;
    end
  end

  // one step of the write phase
  logic part_done;
  logic nothing;
  logic write;
  logic write_new;
  logic give_up;

  assign part_done = (index_q >= part_end);
  assign nothing = (line_start >= part_end) || ((lines_allowed == '0) && !fill_read && !fill);
  assign give_up = ((usable & replaceable) == '0);
  assign write_new = busy_q && !part_done && !nothing && !fill_read && !fill && victim_found &&
      !fence && !lines_reported(wrec_q);
  assign write = write_new || fill;

  assign age_o = busy_q && !part_done && !nothing && !fill_read && !fill && give_up &&
      (usable != '0) && !flush;
  assign age_set_o = set;
  assign age_way_o = SLOT_W'(oldest);

  assign wr_valid_o = write;
  assign wr_set_o = set;
  assign wr_way_o = fill ? SLOT_W'(fill_way_q) : SLOT_W'(victim);
  assign wr_tag_o = line_tag;
  assign wr_meta_o = line_meta;
  assign wr_data_o = line_data;

  // a valid victim takes the rest of its own chain with it, so no chain keeps a hole
  way_mask_t victim_chain;

  always_comb begin
    victim_chain = '0;
    for (int way = 0; way < WAYS; way++) begin
      if (bc_valid_i[way] && (bc_tag_i[way].vtag == bc_tag_i[victim].vtag) &&
          (bc_tag_i[way].translated == bc_tag_i[victim].translated) &&
          (bc_tag_i[way].asid == bc_tag_i[victim].asid)) begin
        victim_chain[way] = 1'b1;
      end
    end
    if (!bc_valid_i[victim]) victim_chain = '0;
  end

  assign clr_valid_o = write_new && ((fresh_q && !append) || (victim_chain != '0));
  assign clr_set_o = set;
  assign clr_ways_o = (((fresh_q && !append) ? chain : '0) | victim_chain) &
      ~(way_mask_t'(1) << victim);

  logic next_part;
  logic part_last;
  logic no_second;

  assign next_part = part_done || nothing || (give_up && !fill_read && !fill);
  assign part_last = write && ((line_start + line_count) >= part_end);
  assign no_second = part_q || (held_end_q[1] == held_split_q);

  // the last write of a part moves on in the same cycle, so a block of two lines takes two cycles
  assign write_done = busy_q && (lines_reported(wrec_q) || ((next_part || part_last) && no_second));

  assign complete = rec_pop && ok && head.buildable && !lines_reported(head) && (count_next != '0);
  assign load = (!busy_q || write_done) && (complete || pend_q);

  always_ff @(posedge clk_i) begin
    if (rst_i || flush) begin
      busy_q <= 1'b0;
      pend_q <= 1'b0;
      part_q <= 1'b0;
      fresh_q <= 1'b1;
      index_q <= '0;
      lines_left_q <= '0;
    end else if (!busy_q || write_done) begin
      busy_q  <= 1'b0;
      part_q  <= 1'b0;
      fresh_q <= 1'b1;
      index_q <= '0;
      if (complete) begin
        busy_q <= 1'b1;
        held_end_q <= {split_next + count_next[1], count_next[0]};
        held_split_q <= split_next;
      end else if (pend_q && !lines_reported(prec_q)) begin
        busy_q <= 1'b1;
        pend_q <= 1'b0;
        held_end_q <= pend_end_q;
        held_split_q <= pend_split_q;
      end else begin
        pend_q <= 1'b0;
      end
    end else begin
      if (next_part || part_last) begin
        fresh_q <= 1'b1;
        part_q  <= 1'b1;
        index_q <= held_split_q;
      end else if (write) begin
        fresh_q <= 1'b0;
        index_q <= line_start + line_count;
        lines_left_q <= fill ? lines_allowed : lines_allowed - 2'd1;
      end
      if (complete) begin
        pend_q <= 1'b1;
        pend_end_q <= {split_next + count_next[1], count_next[0]};
        pend_split_q <= split_next;
      end else if (lines_reported(prec_q)) begin
        pend_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((!busy_q || write_done) && complete) begin
      wrec_q <= head;
    end else if ((!busy_q || write_done) && pend_q) begin
      wrec_q <= prec_q;
    end
    if (busy_q && !write_done && complete) prec_q <= head;
  end

  // a fill attempt is made once per part; fill_read stays high in the cycle after the read,
  // while the line is registered, and its copy is used in the cycle after that only, when
  // fill_read held
  always_ff @(posedge clk_i) begin
    if (rst_i || flush) begin
      fill_wait_q <= 1'b0;
      fill_rd_q <= 1'b0;
      fill_tried_q <= 1'b0;
    end else begin
      fill_wait_q <= fill_rd_o;
      fill_rd_q <= fill_wait_q && fill_read;
      fill_tried_q <= (fill_tried_q || fill_wait_q) && busy_q && !write_done && !write && !next_part;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_rd_o) fill_way_q <= last_way;
    if (fill_wait_q) kept_q <= rdata_i[bank][fill_way_q][LINE_UOPS-2:0];
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rr_q <= '0;
    end else if (write_new || age_o) begin
      rr_q <= (rr_q == SLOT_W'(WAYS - 1)) ? '0 : rr_q + SLOT_W'(1);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{rec_q[0].line_way};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
