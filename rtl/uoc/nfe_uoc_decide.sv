module nfe_uoc_decide
  import nfe_pkg::*;
  import nfe_uoc_pkg::*;
#(
    parameter  int unsigned SETS  = 64,
    parameter  int unsigned WAYS  = UOC_WAYS,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned LOCKS = 6
) (
    input logic clk_i,
    input logic rst_i,
    nfe_redirect_if.unit redirect,
    nfe_inval_if.uoc inval,
    nfe_uoc_lookup_if.uoc lookup,
    nfe_uoc_align_if.uoc align,

    // tags of both windows of the launched block, and the metadata rows by bank one cycle later
    input logic [1:0][WAYS-1:0] lk_valid_i,
    input logic [1:0][WAYS-1:0] lk_kill_i,
    input uoc_tag_t [1:0][WAYS-1:0] lk_tag_i,
    input uoc_meta_t [1:0][WAYS-1:0] lk_meta_i,

    // line write of this cycle, which no compare may hit
    input logic wr_valid_i,
    input logic [SET_W-1:0] wr_set_i,
    input logic [SLOT_W-1:0] wr_way_i,

    // parity clears: tag errors of both windows, then data errors of both windows
    output logic [3:0] clr_valid_o,
    output logic [3:0][SET_W-1:0] clr_set_o,
    output logic [3:0][WAYS-1:0] clr_ways_o,

    // data macro reads, and the capture of each macro output into its register
    output logic [1:0][WAYS-1:0] rd_en_o,
    output logic [1:0][DATA_ROW_W-1:0] rd_row_o,
    input uoc_line_t [1:0][WAYS-1:0] rdata_i,
    output logic [1:0][WAYS-1:0] capture_o,

    // registered hit decision for the stream stage
    output logic load_o,
    output ftq_idx_t load_idx_o,
    output vaddr_t load_start_o,
    output logic load_taken_o,
    output vaddr_t load_target_o,
    output logic [BLOCK_UOP_W-1:0] load_count_o,
    output uoc_pick_t [BLOCK_UOPS-1:0] load_pick_o,
    output logic [1:0][SET_W-1:0] load_set_o,
    output logic [1:0][WAYS-1:0] load_ways_o,
    output logic [HIT_SEQ_W-1:0] load_seq_o,
    output logic [STREAM_W-1:0][1:0][WAYS-1:0][LINE_UOPS-1:0] load_take_o,
    output logic [STREAM_W-1:0][PAGE_OFF_W-1:0] load_page_off_o,
    output logic [STREAM_W-1:0][OFF_W-1:0] load_offset_o,
    output logic [HIT_SEQ_W-1:0] align_seq_o,

    // state of the stream stage, from its registers
    input logic [STREAM_DEPTH_W:0] out_count_i,
    input logic out_write_i,
    input logic [1:0][WAYS-1:0] out_held_i,
    input logic [1:0][WAYS-1:0] out_last_i,

    // decoded block handed to the build buffer
    output logic brec_push_o,
    output uoc_brec_t brec_o,

    // lines that blocks in flight will read, which a build write must not replace, and macros it
    // must not write
    output logic [LOCKS-1:0] lock_valid_o,
    output logic [LOCKS-1:0][1:0][SET_W-1:0] lock_set_o,
    output logic [LOCKS-1:0][1:0][WAYS-1:0] lock_ways_o,
    output logic [1:0][WAYS-1:0] data_busy_o
);

  localparam int unsigned PQ_DEPTH = 4;
  localparam int unsigned DQ_DEPTH = 4;
  localparam int unsigned PTR_W = 2;
  localparam int unsigned COUNT_W = 3;

  typedef logic [WAYS-1:0] way_mask_t;
  typedef logic [1:0][WAYS-1:0][LINE_UOPS-1:0] slot_mask_t;

  // block between its coverage test and its decision
  typedef struct packed {
    ftq_idx_t ftq_idx;
    vaddr_t start;
    logic [OFF_W-1:0] end_off;
    logic taken;
    vaddr_t target;
    logic fault;
    logic gone;
    logic translated;
    logic [ASID_W-1:0] asid;
    logic [1:0] level;
    logic global_page;
    logic line_cross;
    logic [1:0][IC_WAY_W-1:0] line_way;
    logic [1:0][SET_W-1:0] set;
    way_mask_t [1:0] ways;
    slot_mask_t slots;
    logic [1:0] hit;
    logic [1:0] skip_next;
    logic [1:0][BLOCK_UOP_W-1:0] count;
    uoc_pick_t [1:0][BLOCK_UOPS-1:0] pick;
    logic [1:0] read;
    way_mask_t [1:0] cap;
  } entry_t;

  // decided block waiting for align
  typedef struct packed {
    ftq_idx_t ftq_idx;
    logic hit;
    logic skip;
    logic pushed;
    uoc_brec_t brec;
  } decision_t;

  logic flush;

  assign flush = redirect.valid;

  // an I-cache report that names one of the block's lines
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic lines_reported(vaddr_t start, logic crosses,
                                          logic [1:0][IC_WAY_W-1:0] way);
    logic [IC_SET_W-1:0] line;
    line = start[11:6];
    return inval.valid && (inval.all || ((inval.set == line) && (inval.way == way[0])) ||
        (crosses && (inval.set == (line + IC_SET_W'(1))) && (inval.way == way[1])));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // micro-op slots that a line holds, from the start mask of its tag
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LINE_UOPS-1:0] line_slots(uoc_tag_t tag);
    logic [SLOT_W:0] count;
    logic [LINE_UOPS-1:0] slots;
    count = '0;
    for (int p = 0; p < WIN_PARCELS; p++) count = count + (SLOT_W + 1)'(tag.starts[p]);
    for (int s = 0; s < LINE_UOPS; s++) slots[s] = ((SLOT_W + 1)'(s) < count);
    return slots;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // tag compare in the I-cache launch cycle
  win_t [1:0] window;
  logic [1:0][SET_W-1:0] lk_set;
  way_mask_t [1:0] match;
  way_mask_t [1:0] early_match;
  logic [1:0][DATA_ROW_W-1:0] early_row;

  assign window[0] = lookup.read_start[VA_W-1:5];
  assign window[1] = window[0] + WIN_W'(1);

  for (genvar w = 0; w < 2; w++) begin : g_window
    assign lk_set[w] = window[w][SET_W-1:0];

    // the read leaves out the kill and write terms, which depend on it through the build buffer.
    // The context arrives late, so the lines are sorted by the context they need and the
    // translation and ASID compares pick among them last
    way_mask_t window_hit;
    way_mask_t plain_hit;
    way_mask_t global_hit;
    way_mask_t asid_hit;
    way_mask_t asid_same;

    always_comb begin
      for (int way = 0; way < WAYS; way++) begin
        window_hit[way] = lk_valid_i[w][way] && (lk_tag_i[w][way].vtag == window[w][WIN_W-1:4]);
        plain_hit[way] = window_hit[way] && !lk_tag_i[w][way].translated;
        global_hit[way] = window_hit[way] && lk_tag_i[w][way].translated &&
            lk_tag_i[w][way].global_page;
        asid_hit[way] = window_hit[way] && lk_tag_i[w][way].translated &&
            !lk_tag_i[w][way].global_page;
        asid_same[way] = (lk_tag_i[w][way].asid == lookup.asid);
      end
    end

    assign early_match[w] = lookup.translated ? (global_hit | (asid_hit & asid_same)) : plain_hit;

    always_comb begin
      for (int way = 0; way < WAYS; way++) begin
        match[w][way] = early_match[w][way] && !lk_kill_i[w][way] &&
            !(wr_valid_i && (wr_set_i == lk_set[w]) && (wr_way_i == SLOT_W'(way)));
      end
    end
  end

  // the window of the block start sits in the bank of start bit 5
  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      logic w;
      w = lookup.read_start[5] ^ bank[0];
      early_row[bank] = DATA_ROW_W'(lk_set[w][SET_W-1:1]);
    end
  end

  // coverage stage, in the I-cache tag stage of the block
  logic t2_valid_q;
  logic [1:0] t2_read_q;
  way_mask_t [1:0] t2_cap_q;
  logic [1:0] t2_revoke;
  vaddr_t t2_start_q;
  logic t2_translated_q;
  logic [ASID_W-1:0] t2_asid_q;
  logic [1:0][SET_W-1:0] t2_set_q;
  way_mask_t [1:0] t2_match_q;
  uoc_tag_t [1:0][WAYS-1:0] t2_tag_q;

  logic [1:0] early_go;
  way_mask_t [1:0] early_cap_next;

  always_ff @(posedge clk_i) begin
    if (rst_i || flush) begin
      t2_valid_q <= 1'b0;
      t2_read_q  <= '0;
      t2_cap_q   <= '0;
    end else begin
      t2_valid_q <= lookup.read;
      t2_read_q  <= early_go;
      t2_cap_q   <= early_cap_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup.read) begin
      t2_start_q <= lookup.read_start;
      t2_translated_q <= lookup.translated;
      t2_asid_q <= lookup.asid;
      t2_set_q <= lk_set;
      t2_match_q <= match;
      t2_tag_q <= lk_tag_i;
    end
  end

  // inputs of the tag stage
  logic t2_live;
  logic reach_second;
  way_mask_t [1:0] t2_reach_match;
  uoc_meta_t [1:0][WAYS-1:0] t2_meta;
  br_kind_e t2_kind;

  logic t2_take;

  assign t2_live = t2_valid_q && lookup.valid;
  assign t2_take = t2_live && !flush;
  assign reach_second = ({1'b0, t2_start_q[4:1]} + 5'(lookup.pred.end_off)) >= 5'd16;
  assign t2_reach_match[0] = t2_match_q[0];
  assign t2_reach_match[1] = reach_second ? t2_match_q[1] : '0;
  assign t2_kind = lookup.pred.slot[lookup.pred.taken_slot].kind;

  for (genvar w = 0; w < 2; w++) begin : g_meta
    assign t2_meta[w] = lk_meta_i[t2_set_q[w][0]];
  end

  logic [1:0] t2_tag_error;
  way_mask_t [1:0] t2_use;
  way_mask_t [1:0] t2_cover_use;
  logic [1:0] t2_hit;
  logic [1:0] t2_skip_next;
  logic [1:0][BLOCK_UOP_W-1:0] t2_count;
  uoc_pick_t [1:0][BLOCK_UOPS-1:0] t2_pick;

  nfe_uoc_cover #(
      .WAYS(WAYS)
  ) u_cover (
      .first_i(t2_start_q[4:1]),
      .end_off_i(lookup.pred.end_off),
      .taken_i(lookup.pred.taken),
      .kind_i(t2_kind),
      .match_i(t2_match_q),
      .tag_i(t2_tag_q),
      .meta_i(t2_meta),
      .tag_error_o(t2_tag_error),
      .use_o(t2_cover_use),
      .hit_o(t2_hit),
      .skip_next_o(t2_skip_next),
      .count_o(t2_count),
      .pick_o(t2_pick)
  );

  // second window only when reached
  assign t2_use[0] = t2_cover_use[0];
  assign t2_use[1] = reach_second ? t2_cover_use[1] : '0;

  entry_t t2_entry;

  always_comb begin
    t2_entry.ftq_idx = lookup.ftq_idx;
    t2_entry.start = t2_start_q;
    t2_entry.end_off = lookup.pred.end_off;
    t2_entry.taken = lookup.pred.taken;
    t2_entry.target = lookup.pred.target;
    t2_entry.fault = lookup.fault;
    t2_entry.gone = lines_reported(t2_start_q, lookup.line_cross, lookup.line_way);
    t2_entry.translated = t2_translated_q;
    t2_entry.asid = t2_asid_q;
    t2_entry.level = lookup.level;
    t2_entry.global_page = lookup.global_page;
    t2_entry.line_cross = lookup.line_cross;
    t2_entry.line_way = lookup.line_way;
    t2_entry.set = t2_set_q;
    t2_entry.ways = t2_use;
    for (int w = 0; w < 2; w++) begin
      for (int way = 0; way < WAYS; way++) begin
        t2_entry.slots[w][way] = t2_use[w][way] ? line_slots(t2_tag_q[w][way]) : '0;
      end
    end
    t2_entry.hit = t2_hit & {2{!lookup.fault}};
    t2_entry.skip_next = t2_skip_next;
    t2_entry.count = t2_count;
    t2_entry.pick = t2_pick;
    t2_entry.read = t2_read_q & ~t2_revoke;
    for (int w = 0; w < 2; w++) t2_entry.cap[w] = t2_entry.read[w] ? t2_cap_q[w] : '0;
  end

  // tag parity errors invalidate the window in the next cycle
  logic [1:0] tag_clr_q;
  logic [1:0][SET_W-1:0] tag_clr_set_q;
  way_mask_t [1:0] tag_clr_ways_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      tag_clr_q <= '0;
    end else begin
      tag_clr_q <= t2_tag_error & {reach_second, 1'b1} & {2{t2_take}};
    end
    tag_clr_set_q  <= t2_set_q;
    tag_clr_ways_q <= t2_reach_match;
  end

  // blocks waiting for their decision, oldest at pq_rd_q
  entry_t [PQ_DEPTH-1:0] pq_q;
  logic [PTR_W-1:0] pq_rd_q;
  logic [PTR_W-1:0] pq_wr_q;
  logic [COUNT_W-1:0] pq_count_q;

  // the decision candidate is the oldest undecided block
  entry_t cand;
  logic cand_valid;
  logic cand_from_pq;

  assign cand_from_pq = (pq_count_q != '0);
  assign cand_valid = cand_from_pq || t2_live;

  always_comb begin
    cand = cand_from_pq ? pq_q[pq_rd_q] : t2_entry;
    if (cand_from_pq) begin
      cand.gone = pq_q[pq_rd_q].gone ||
          lines_reported(pq_q[pq_rd_q].start, pq_q[pq_rd_q].line_cross, pq_q[pq_rd_q].line_way);
    end
  end

  // state of the last decided block
  logic prev_valid_q;
  ftq_idx_t prev_idx_q;
  logic prev_hit_q;
  logic prev_taken_q;
  logic prev_skip_q;
  logic [FTQ_DEPTH_MAX-1:0] str_valid_q;
  logic [FTQ_DEPTH_MAX-1:0] str_straddle_q;

  logic new_start;
  logic after_decoded;
  logic entry_sel;
  logic cand_try;
  logic need_str;
  logic str_known;
  logic hit_try;

  assign new_start = !prev_valid_q || prev_taken_q;
  assign after_decoded = !new_start && !prev_hit_q;
  assign entry_sel = new_start ? 1'b0 : (prev_hit_q ? prev_skip_q : 1'b1);
  assign cand_try = cand.hit[entry_sel] && !cand.gone;

  // a decoded fall-through predecessor keeps its successor decoded unless it straddles into it,
  // and only a block that could hit waits for that report
  assign need_str = after_decoded && cand_try;
  assign str_known = str_valid_q[prev_idx_q];
  assign hit_try = cand_try && !(after_decoded && !str_straddle_q[prev_idx_q]);

  // data parity of every stored micro-op of the lines the block uses, kept beside each capture
  // register from the macro output it was loaded from
  logic [1:0][WAYS-1:0][LINE_UOPS-1:0] out_error;
  logic [1:0][WAYS-1:0][LINE_UOPS-1:0] cap_error_q;
  logic data_error;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      for (int way = 0; way < WAYS; way++) begin
        for (int s = 0; s < LINE_UOPS; s++) out_error[bank][way][s] = ^rdata_i[bank][way][s];
      end
    end
    data_error = 1'b0;
    for (int w = 0; w < 2; w++) begin
      logic bank;
      bank = cand.start[5] ^ w[0];
      for (int way = 0; way < WAYS; way++) begin
        for (int s = 0; s < LINE_UOPS; s++) begin
          if (cand.slots[w][way][s] &&
              (cand.cap[w][way] ? cap_error_q[bank][way][s] : out_error[bank][way][s])) begin
            data_error = 1'b1;
          end
        end
      end
    end
  end

  // decision queue toward align
  decision_t [DQ_DEPTH-1:0] dq_q;
  logic [PTR_W-1:0] dq_rd_q;
  logic [PTR_W-1:0] dq_wr_q;
  logic [COUNT_W-1:0] dq_count_q;

  logic load_q;
  logic brec_head;
  ftq_idx_t load_idx_q;
  vaddr_t load_start_q;
  logic load_taken_q;
  vaddr_t load_target_q;
  logic [BLOCK_UOP_W-1:0] load_count_q;
  uoc_pick_t [BLOCK_UOPS-1:0] load_pick_q;
  logic [STREAM_W-1:0][1:0][WAYS-1:0][LINE_UOPS-1:0] load_take_q;
  logic [STREAM_W-1:0][PAGE_OFF_W-1:0] load_page_off_q;
  logic [STREAM_W-1:0][OFF_W-1:0] load_offset_q;
  logic [1:0][SET_W-1:0] load_set_q;
  way_mask_t [1:0] load_ways_q;
  logic out_space;
  logic decide;
  logic decide_hit;

  assign out_space = (out_count_i + (STREAM_DEPTH_W + 1)'(load_q)) <
      (STREAM_DEPTH_W + 1)'(STREAM_DEPTH);

  // every window that the block uses has been read, and each of its lines is in a capture
  // register or is captured in this cycle
  way_mask_t [1:0] capture;
  logic cand_data;
  logic cand_captured;

  assign cand_data = ((cand.ways[0] == '0) || cand.read[0]) && ((cand.ways[1] == '0) || cand.read[1]);

  always_comb begin
    cand_captured = 1'b1;
    for (int w = 0; w < 2; w++) begin
      if ((cand.ways[w] & ~(cand.cap[w] | capture[cand.start[5]^w[0]])) != '0) begin
        cand_captured = 1'b0;
      end
    end
  end

  assign decide = cand_valid && !flush && (dq_count_q < COUNT_W'(DQ_DEPTH)) &&
      (!need_str || str_known) && (!hit_try || (cand_data && cand_captured && out_space));
  assign decide_hit = hit_try && !data_error;

  // every coverage block is written to the pending queue without waiting for the late decision,
  // which takes it back at once when no older block waits
  logic pq_push;
  logic pq_pop;

  assign pq_pop  = decide;
  assign pq_push = t2_take;

  // each data macro output is loaded into a capture register in the cycle after its read, and the
  // stream stage takes the micro-ops from there. Holders of a macro output share one row, and so
  // do the holders of its capture register
  logic [1:0][WAYS-1:0][DATA_ROW_W-1:0] out_row_q;
  logic [1:0][WAYS-1:0][DATA_ROW_W-1:0] cap_row_q;
  logic load_finish;
  logic [PQ_DEPTH-1:0][PTR_W-1:0] pq_age;
  logic [PQ_DEPTH-1:0] pq_live;
  logic [PQ_DEPTH-1:0][PQ_DEPTH-1:0] pq_older;
  way_mask_t [1:0] cap_stage;
  way_mask_t [PQ_DEPTH:0][1:0] rec_out;
  way_mask_t [PQ_DEPTH:0][1:0] rec_cap;
  way_mask_t [1:0] out_hold;
  way_mask_t [1:0] cap_hold;

  // the hit loaded this cycle frees its registers when the queue takes it whole, and a waiting head
  // when the queue takes its last group
  assign load_finish = load_q && (out_count_i == '0) &&
      (load_count_q <= BLOCK_UOP_W'(STREAM_W)) && out_write_i;

  // ages of the entries, and which entries are older than each
  for (genvar e = 0; e < PQ_DEPTH; e++) begin : g_live
    assign pq_age[e]  = PTR_W'(e) - pq_rd_q;
    assign pq_live[e] = COUNT_W'(pq_age[e]) < pq_count_q;

    for (genvar f = 0; f < PQ_DEPTH; f++) begin : g_older
      assign pq_older[e][f] = pq_live[f] && (pq_age[f] < pq_age[e]);
    end
  end

  // the holder ORs below are written out for four pending entries
  if (PQ_DEPTH != 4) begin : g_depth_check
    $error("nfe_uoc_decide: the holder ORs take exactly four pending entries");
  end

  // holders by entry, the coverage stage last
  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      logic w;
      w = load_start_q[5] ^ bank[0];
      cap_stage[bank] = out_held_i[bank] | (out_write_i ? '0 : out_last_i[bank]) |
          ((load_q && !load_finish) ? load_ways_q[w] : '0);
      for (int e = 0; e < PQ_DEPTH; e++) begin
        logic live;
        w = pq_q[e].start[5] ^ bank[0];
        live = pq_live[e] && pq_q[e].read[w];
        rec_out[e][bank] = live ? (pq_q[e].ways[w] & ~pq_q[e].cap[w]) : '0;
        rec_cap[e][bank] = live ? (pq_q[e].ways[w] & pq_q[e].cap[w]) : '0;
      end
      w = t2_start_q[5] ^ bank[0];
      rec_out[PQ_DEPTH][bank] = (t2_valid_q && t2_read_q[w]) ? (t2_match_q[w] & ~t2_cap_q[w]) : '0;
      rec_cap[PQ_DEPTH][bank] = (t2_valid_q && t2_read_q[w]) ? (t2_match_q[w] & t2_cap_q[w]) : '0;
      out_hold[bank] = ((rec_out[0][bank] | rec_out[1][bank]) |
                        (rec_out[2][bank] | rec_out[3][bank])) | rec_out[PQ_DEPTH][bank];
      cap_hold[bank] = ((rec_cap[0][bank] | rec_cap[1][bank]) |
                        (rec_cap[2][bank] | rec_cap[3][bank])) |
          (rec_cap[PQ_DEPTH][bank] | cap_stage[bank]);
    end
  end

  // every holder of a capture register is older than every holder of the macro output, so an
  // output is captured as soon as no block holds the register
  assign capture = out_hold & ~cap_hold;

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < 2; bank++) begin
      for (int way = 0; way < WAYS; way++) begin
        if (capture[bank][way]) begin
          cap_row_q[bank][way]   <= out_row_q[bank][way];
          cap_error_q[bank][way] <= out_error[bank][way];
        end
      end
    end
  end

  // the oldest pending block that could hit and lacks a window's data reads it. Older holders of
  // another row in a macro output hold it back. Younger holders of another row lose their read and
  // read again later, so that no younger block keeps an older one from its read or its capture.
  // Every entry works out its read as if it were that block, and the oldest one is picked last
  logic [PQ_DEPTH-1:0] want;
  logic [PQ_DEPTH-1:0] late_sel;
  logic [PQ_DEPTH-1:0][1:0] entry_windows;
  way_mask_t [PQ_DEPTH-1:0][1:0] entry_ways;
  logic [PQ_DEPTH-1:0][1:0][DATA_ROW_W-1:0] entry_row;
  way_mask_t [PQ_DEPTH-1:0][1:0] entry_older_out;
  way_mask_t [PQ_DEPTH-1:0][1:0] entry_cap;
  way_mask_t [PQ_DEPTH-1:0][1:0] entry_out;
  way_mask_t [PQ_DEPTH-1:0][1:0] entry_read;
  logic [PQ_DEPTH-1:0] entry_blocked;
  logic [1:0][DATA_ROW_W-1:0] late_row;
  way_mask_t [1:0] late_ways;
  way_mask_t [1:0] late_cap;
  way_mask_t [1:0] late_read;
  logic late_go;
  logic [PQ_DEPTH-1:0] younger;
  logic [PQ_DEPTH:0][1:0] lose;

  always_comb begin
    for (int e = 0; e < PQ_DEPTH; e++) begin
      for (int w = 0; w < 2; w++) begin
        entry_windows[e][w] = (pq_q[e].ways[w] != '0) && !pq_q[e].read[w];
      end
      want[e] = pq_live[e] && (pq_q[e].hit != '0) && !pq_q[e].gone && !pq_q[e].fault &&
          (entry_windows[e] != '0);
    end

    for (int e = 0; e < PQ_DEPTH; e++) late_sel[e] = want[e] && ((want & pq_older[e]) == '0);

    for (int e = 0; e < PQ_DEPTH; e++) begin
      entry_blocked[e] = 1'b0;
      for (int bank = 0; bank < 2; bank++) begin
        logic w;
        w = pq_q[e].start[5] ^ bank[0];
        entry_ways[e][bank] = entry_windows[e][w] ? pq_q[e].ways[w] : '0;
        entry_row[e][bank] = DATA_ROW_W'(pq_q[e].set[w][SET_W-1:1]);
        entry_older_out[e][bank] = '0;
        for (int f = 0; f < PQ_DEPTH; f++) begin
          entry_older_out[e][bank] |= pq_older[e][f] ? rec_out[f][bank] : '0;
        end
        for (int way = 0; way < WAYS; way++) begin
          entry_cap[e][bank][way] = entry_ways[e][bank][way] && cap_hold[bank][way] &&
              !entry_older_out[e][bank][way] && (cap_row_q[bank][way] == entry_row[e][bank]);
          entry_out[e][bank][way] = entry_ways[e][bank][way] && !entry_cap[e][bank][way] &&
              out_hold[bank][way] && (out_row_q[bank][way] == entry_row[e][bank]);
        end
        entry_read[e][bank] = entry_ways[e][bank] & ~entry_cap[e][bank] & ~entry_out[e][bank];
        if ((entry_read[e][bank] & entry_older_out[e][bank] & ~capture[bank]) != '0) begin
          entry_blocked[e] = 1'b1;
        end
      end
    end

    // one-hot select of the oldest
    late_go   = ((late_sel & ~entry_blocked) != '0);
    late_row  = '0;
    late_ways = '0;
    late_cap  = '0;
    late_read = '0;
    for (int e = 0; e < PQ_DEPTH; e++) begin
      late_row |= late_sel[e] ? entry_row[e] : '0;
      late_ways |= late_sel[e] ? entry_ways[e] : '0;
      late_cap |= late_sel[e] ? entry_cap[e] : '0;
      late_read |= late_sel[e] ? entry_read[e] : '0;
    end
  end

  always_comb begin
    for (int e = 0; e < PQ_DEPTH; e++) begin
      younger[e] = 1'b0;
      for (int f = 0; f < PQ_DEPTH; f++) younger[e] |= late_sel[f] && pq_older[e][f];
    end
    for (int k = 0; k <= PQ_DEPTH; k++) begin
      for (int bank = 0; bank < 2; bank++) begin
        lose[k][bank] = late_go && ((k == PQ_DEPTH) || younger[k]) &&
            (((rec_out[k][bank] & late_read[bank]) != '0) ||
             ((rec_cap[k][bank] & late_ways[bank] & ~late_cap[bank]) != '0));
      end
    end
    for (int w = 0; w < 2; w++) t2_revoke[w] = t2_read_q[w] && lose[PQ_DEPTH][t2_start_q[5]^w[0]];
  end

  // the launch shares a register or output held with its row, and reads the other ways of a window
  // when their outputs are free or captured in this cycle. It shares a register only while no
  // block waits on that macro's output, which would otherwise wait behind a younger holder. The
  // way masks come from the holders and the row alone, and the tag match is applied last
  way_mask_t [1:0] share_cap;
  way_mask_t [1:0] share_out;
  way_mask_t [1:0] need_read;
  way_mask_t [1:0] read_stall;
  way_mask_t [1:0] early_cap;
  way_mask_t [1:0] early_out;
  way_mask_t [1:0] early_read;
  logic [1:0] early_blocked;
  logic launch;

  assign launch = lookup.read && !late_go;

  always_comb begin
    for (int w = 0; w < 2; w++) begin
      logic bank;
      bank = lookup.read_start[5] ^ w[0];
      for (int way = 0; way < WAYS; way++) begin
        share_cap[w][way] = cap_hold[bank][way] && !out_hold[bank][way] &&
            (cap_row_q[bank][way] == early_row[bank]);
        share_out[w][way] = !share_cap[w][way] && out_hold[bank][way] &&
            (out_row_q[bank][way] == early_row[bank]);
      end
      need_read[w] = ~share_cap[w] & ~share_out[w];
      read_stall[w] = need_read[w] & out_hold[bank] & ~capture[bank];

      early_cap[w] = early_match[w] & share_cap[w];
      early_out[w] = early_match[w] & share_out[w];
      early_read[w] = early_match[w] & need_read[w];
      early_blocked[w] = ((early_match[w] & read_stall[w]) != '0);
      early_go[w] = launch && (early_match[w] != '0) && !early_blocked[w];
      early_cap_next[w] = early_go[w] ? (early_cap[w] | (early_out[w] & capture[bank])) : '0;
    end
  end

  // the late read wins over the launch
  for (genvar bank = 0; bank < 2; bank++) begin : g_read
    logic w;

    assign w = lookup.read_start[5] ^ bank[0];
    assign rd_row_o[bank] = late_go ? late_row[bank] : early_row[bank];
    assign rd_en_o[bank] = (late_go ? late_read[bank] : '0) |
        ((launch && !early_blocked[w]) ? early_read[w] : '0);

    // busy covers every macro that the late read or the launch would read, blocked or not, which
    // keeps the tag match off the reduction over the ways. The build only uses it to hold a write
    assign data_busy_o[bank] = out_hold[bank] | late_read[bank] |
        (lookup.read ? early_read[w] : '0);
  end

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < 2; bank++) begin
      for (int way = 0; way < WAYS; way++) begin
        if (rd_en_o[bank][way]) out_row_q[bank][way] <= rd_row_o[bank];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || flush) begin
      pq_rd_q <= '0;
      pq_wr_q <= '0;
      pq_count_q <= '0;
    end else begin
      if (pq_push) pq_wr_q <= pq_wr_q + PTR_W'(1);
      if (pq_pop) pq_rd_q <= pq_rd_q + PTR_W'(1);
      pq_count_q <= pq_count_q + COUNT_W'(pq_push) - COUNT_W'(pq_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < PQ_DEPTH; e++) begin
      if (pq_push && (pq_wr_q == PTR_W'(e))) begin
        pq_q[e] <= t2_entry;
        for (int w = 0; w < 2; w++) begin
          if (t2_entry.read[w]) pq_q[e].cap[w] <= t2_entry.cap[w] | capture[t2_start_q[5]^w[0]];
        end
      end else begin
        if (lines_reported(pq_q[e].start, pq_q[e].line_cross, pq_q[e].line_way)) begin
          pq_q[e].gone <= 1'b1;
        end
        for (int w = 0; w < 2; w++) begin
          logic bank;
          bank = pq_q[e].start[5] ^ w[0];
          if (late_go && late_sel[e] && entry_windows[e][w]) begin
            pq_q[e].read[w] <= 1'b1;
            pq_q[e].cap[w]  <= entry_cap[e][bank] | (entry_out[e][bank] & capture[bank]);
          end else if (lose[e][bank]) begin
            pq_q[e].read[w] <= 1'b0;
            pq_q[e].cap[w]  <= '0;
          end else if (pq_q[e].read[w]) begin
            pq_q[e].cap[w] <= pq_q[e].cap[w] | (capture[bank] & pq_q[e].ways[w]);
          end
        end
      end
    end
  end

  // registered decision
  logic [HIT_SEQ_W-1:0] hit_seq_q;
  logic [HIT_SEQ_W-1:0] align_seq_q;
  logic [HIT_SEQ_W-1:0] load_seq_q;
  logic [1:0] data_clr_q;
  logic [1:0][SET_W-1:0] data_clr_set_q;
  way_mask_t [1:0] data_clr_ways_q;

  decision_t made;

  always_comb begin
    made.ftq_idx = cand.ftq_idx;
    made.hit = decide_hit;
    made.skip = !new_start && prev_hit_q && prev_skip_q;
    made.pushed = decide_hit;
    made.brec.ftq_idx = cand.ftq_idx;
    made.brec.start = cand.start;
    made.brec.end_off = cand.end_off;
    made.brec.translated = cand.translated;
    made.brec.asid = cand.asid;
    made.brec.level = cand.level;
    made.brec.global_page = cand.global_page;
    made.brec.line_cross = cand.line_cross;
    made.brec.line_way = cand.line_way;
    made.brec.buildable = !cand.fault && !cand.gone;
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      load_q <= 1'b0;
      data_clr_q <= '0;
    end else begin
      load_q <= decide && decide_hit;
      data_clr_q <= {2{decide && hit_try && data_error}};
    end
  end

  // the fields follow the candidate in every cycle and count only with their valid bits
  always_ff @(posedge clk_i) begin
    load_idx_q <= cand.ftq_idx;
    load_start_q <= cand.start;
    load_taken_q <= cand.taken;
    load_target_q <= cand.target;
    load_count_q <= cand.count[entry_sel];
    load_pick_q <= cand.pick[entry_sel];
    load_set_q <= cand.set;
    load_ways_q <= cand.ways;
    load_seq_q <= hit_seq_q;
    data_clr_set_q <= cand.set;
    data_clr_ways_q <= cand.ways;
  end

  // capture register of each lane of the first group, one-hot, and the lane's place in the page, so
  // that the stream stage presents a hit that passes straight through without a decode or an adder
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < STREAM_W; lane++) begin
      uoc_pick_t pick;
      logic bank;
      logic borrow;
      logic [OFF_W-1:0] offset;
      logic [PAGE_OFF_W-1:OFF_W+1] upper;

      pick = cand.pick[entry_sel][lane];
      bank = cand.start[5] ^ pick.parcel[4];

      // a parcel below the start parcel lies in the next 32 bytes
      {borrow, offset} = {1'b0, pick.parcel[OFF_W-1:0]} - {1'b0, cand.start[OFF_W:1]};
      upper = cand.start[PAGE_OFF_W-1:OFF_W+1] + (PAGE_OFF_W - OFF_W - 1)'(borrow);
      load_offset_q[lane]   <= offset;
      load_page_off_q[lane] <= {upper, pick.parcel[OFF_W-1:0], cand.start[0]};

      for (int b = 0; b < 2; b++) begin
        for (int way = 0; way < WAYS; way++) begin
          for (int s = 0; s < LINE_UOPS; s++) begin
            load_take_q[lane][b][way][s] <= (bank == b[0]) && (pick.way == SLOT_W'(way)) &&
                (pick.slot == SLOT_W'(s));
          end
        end
      end
    end
  end

  // hits are numbered in order, so a predecode correction can keep those that align has taken
  logic pop;

  assign pop = align.dec_pop && (dq_count_q != '0);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      hit_seq_q   <= '0;
      align_seq_q <= '0;
    end else begin
      if (pop && dq_q[dq_rd_q].hit) align_seq_q <= align_seq_q + HIT_SEQ_W'(1);
      if (flush) hit_seq_q <= align_seq_q + HIT_SEQ_W'(pop && dq_q[dq_rd_q].hit);
      else if (decide && decide_hit) hit_seq_q <= hit_seq_q + HIT_SEQ_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || flush) begin
      dq_rd_q <= '0;
      dq_wr_q <= '0;
      dq_count_q <= '0;
    end else begin
      if (decide) dq_wr_q <= dq_wr_q + PTR_W'(1);
      if (pop) dq_rd_q <= dq_rd_q + PTR_W'(1);
      dq_count_q <= dq_count_q + COUNT_W'(decide) - COUNT_W'(pop);
    end
  end

  // decided misses follow the I-cache reports
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < DQ_DEPTH; e++) begin
      if (decide && (dq_wr_q == PTR_W'(e))) begin
        dq_q[e] <= made;
      end else begin
        if (lines_reported(dq_q[e].brec.start, dq_q[e].brec.line_cross, dq_q[e].brec.line_way)) begin
          dq_q[e].brec.buildable <= 1'b0;
        end
        if (brec_head && (dq_rd_q == PTR_W'(e))) dq_q[e].pushed <= 1'b1;
      end
    end
  end

  // predecessor state, and straddle reports by block, which align may give before the pop
  always_ff @(posedge clk_i) begin
    if (rst_i || flush) begin
      prev_valid_q <= 1'b0;
      prev_idx_q   <= '0;
      prev_hit_q   <= 1'b0;
      prev_taken_q <= 1'b0;
      prev_skip_q  <= 1'b0;
      str_valid_q  <= '0;
    end else begin
      if (decide) begin
        prev_valid_q <= 1'b1;
        prev_idx_q   <= cand.ftq_idx;
        prev_hit_q   <= decide_hit;
        prev_taken_q <= cand.taken;
        prev_skip_q  <= decide_hit && cand.skip_next[entry_sel];
      end
      if (lookup.valid) str_valid_q[lookup.ftq_idx] <= 1'b0;
      if (align.str_valid) begin
        str_valid_q[align.str_ftq_idx] <= 1'b1;
        str_straddle_q[align.str_ftq_idx] <= align.str_straddle;
      end
    end
  end

  // decision to align, from registers
  assign align.dec_valid = (dq_count_q != '0);
  assign align.dec_ftq_idx = dq_q[dq_rd_q].ftq_idx;
  assign align.dec_hit = dq_q[dq_rd_q].hit;
  assign align.dec_skip = dq_q[dq_rd_q].skip;

  // a decoded block's record waits until every older block has left align and the registered
  // dec_fix of the last pop is known, because a predecode correction keeps the build records
  logic pop_q;
  logic fix_q;
  logic brec_late_q;
  uoc_brec_t brec_late;

  assign brec_head = (dq_count_q != '0) && !dq_q[dq_rd_q].pushed && !pop_q && !fix_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      pop_q <= 1'b0;
      fix_q <= 1'b0;
      brec_late_q <= 1'b0;
    end else begin
      pop_q <= pop && !flush;
      fix_q <= align.dec_fix && !flush;
      brec_late_q <= pop && !dq_q[dq_rd_q].pushed && !brec_head && !flush;
    end
    if (pop) begin
      brec_late <= dq_q[dq_rd_q].brec;
      if (lines_reported(dq_q[dq_rd_q].brec.start, dq_q[dq_rd_q].brec.line_cross,
                         dq_q[dq_rd_q].brec.line_way)) begin
        brec_late.buildable <= 1'b0;
      end
    end
  end

  assign brec_push_o = brec_late_q || brec_head;
  assign brec_o = brec_late_q ? brec_late : dq_q[dq_rd_q].brec;

  // hit to the stream stage
  assign load_o = load_q;
  assign load_idx_o = load_idx_q;
  assign load_start_o = load_start_q;
  assign load_taken_o = load_taken_q;
  assign load_target_o = load_target_q;
  assign load_count_o = load_count_q;
  assign load_pick_o = load_pick_q;
  assign load_set_o = load_set_q;
  assign load_ways_o = load_ways_q;
  assign load_seq_o = load_seq_q;
  assign load_take_o = load_take_q;
  assign load_page_off_o = load_page_off_q;
  assign load_offset_o = load_offset_q;
  assign align_seq_o = align_seq_q;

  // parity clears, registered
  for (genvar w = 0; w < 2; w++) begin : g_clear
    assign clr_valid_o[w] = tag_clr_q[w];
    assign clr_set_o[w] = tag_clr_set_q[w];
    assign clr_ways_o[w] = tag_clr_ways_q[w];
    assign clr_valid_o[2+w] = data_clr_q[w];
    assign clr_set_o[2+w] = data_clr_set_q[w];
    assign clr_ways_o[2+w] = data_clr_ways_q[w];
  end

  assign capture_o = capture;

  // lines that the coverage stage, the pending blocks and the hit being loaded will read
  always_comb begin
    lock_valid_o[0] = t2_valid_q;
    lock_set_o[0] = t2_set_q;
    lock_ways_o[0] = t2_match_q;
    for (int e = 0; e < PQ_DEPTH; e++) begin
      lock_valid_o[1+e] = pq_live[e];
      lock_set_o[1+e] = pq_q[e].set;
      lock_ways_o[1+e] = pq_q[e].ways;
    end
    lock_valid_o[LOCKS-1] = load_q;
    lock_set_o[LOCKS-1] = load_set_q;
    lock_ways_o[LOCKS-1] = load_ways_q;
  end

  // the straddle report names a decoded block; its ftq index is all that is kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{lookup.line_set, lookup.start, lookup.pred, pq_q[0].level};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
