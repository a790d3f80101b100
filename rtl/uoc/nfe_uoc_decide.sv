module nfe_uoc_decide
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
    nfe_uoc_lookup_if.uoc lookup,
    nfe_uoc_align_if.uoc align,

    // tag reads, and the metadata rows by bank one cycle later
    output logic lk_read_o,
    output logic [1:0][SET_W-1:0] lk_set_o,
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

    // data macro reads
    output logic [1:0][WAYS-1:0] rd_en_o,
    output logic [1:0][DATA_ROW_W-1:0] rd_row_o,
    input uoc_line_t [1:0][WAYS-1:0] rdata_i,

    // hit handed to the stream stage
    output logic load_o,
    output ftq_idx_t load_idx_o,
    output vaddr_t load_start_o,
    output logic load_taken_o,
    output vaddr_t load_target_o,
    output logic [BLOCK_UOP_W-1:0] load_count_o,
    output uoc_pick_t [BLOCK_UOPS-1:0] load_pick_o,
    output logic [1:0][SET_W-1:0] load_set_o,
    output logic [1:0][WAYS-1:0] load_ways_o,
    input logic out_busy_i,
    input logic out_done_i,
    input logic out_load_done_i,
    input logic [1:0][SET_W-1:0] out_set_i,
    input logic [1:0][WAYS-1:0] out_ways_i,
    output logic out_keep_o,

    // decoded block handed to the build buffer
    output logic brec_push_o,
    output uoc_brec_t brec_o,

    // ways that a build write must not replace, and macros it must not write
    input logic [SET_W-1:0] lock_set_i,
    output logic [WAYS-1:0] lock_ways_o,
    output logic [1:0][WAYS-1:0] data_busy_o,

    output logic ev_miss_o
);

  localparam int unsigned DQ_DEPTH = 4;
  localparam int unsigned DQ_PTR_W = 2;
  localparam int unsigned DQ_COUNT_W = 3;

  typedef logic [WAYS-1:0] way_mask_t;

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
    logic [1:0] hit;
    logic [1:0] skip_next;
    logic [1:0][BLOCK_UOP_W-1:0] count;
    uoc_pick_t [1:0][BLOCK_UOPS-1:0] pick;
  } entry_t;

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

  // tag stage
  win_t [1:0] window;
  logic reach_second;
  way_mask_t [1:0] match;

  assign window[0] = lookup.start[VA_W-1:5];
  assign window[1] = window[0] + WIN_W'(1);
  assign reach_second = ({1'b0, lookup.start[4:1]} + 5'(lookup.pred.end_off)) >= 5'd16;
  assign lk_read_o = lookup.valid;

  for (genvar w = 0; w < 2; w++) begin : g_window
    assign lk_set_o[w] = window[w][SET_W-1:0];

    always_comb begin
      for (int way = 0; way < WAYS; way++) begin
        match[w][way] = lk_valid_i[w][way] && !lk_kill_i[w][way] &&
            !(wr_valid_i && (wr_set_i == lk_set_o[w]) && (wr_way_i == SLOT_W'(way))) &&
            tag_matches(lk_tag_i[w][way], window[w], lookup.translated, lookup.asid) &&
            ((w == 0) || reach_second);
      end
    end
  end

  // ways whose data a lookup into an idle decision stage reads at once; the compare leaves out
  // the kill and write terms, which depend on this read through the build buffer
  way_mask_t [1:0] early_match;

  for (genvar w = 0; w < 2; w++) begin : g_early
    always_comb begin
      for (int way = 0; way < WAYS; way++) begin
        early_match[w][way] = lk_valid_i[w][way] &&
            tag_matches(lk_tag_i[w][way], window[w], lookup.translated, lookup.asid) &&
            ((w == 0) || reach_second);
      end
    end
  end

  // coverage stage
  logic t2_valid_q;
  entry_t t2_q;
  way_mask_t [1:0] t2_match_q;
  uoc_tag_t [1:0][WAYS-1:0] t2_tag_q;
  br_kind_e t2_kind_q;

  always_ff @(posedge clk_i) begin
    if (rst_i || flush) begin
      t2_valid_q <= 1'b0;
    end else begin
      t2_valid_q <= lookup.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup.valid) begin
      t2_q.ftq_idx <= lookup.ftq_idx;
      t2_q.start <= lookup.start;
      t2_q.end_off <= lookup.pred.end_off;
      t2_q.taken <= lookup.pred.taken;
      t2_q.target <= lookup.pred.target;
      t2_q.fault <= lookup.fault;
      t2_q.gone <= lines_reported(lookup.start, lookup.line_cross, lookup.line_way);
      t2_q.translated <= lookup.translated;
      t2_q.asid <= lookup.asid;
      t2_q.level <= lookup.level;
      t2_q.global_page <= lookup.global_page;
      t2_q.line_cross <= lookup.line_cross;
      t2_q.line_way <= lookup.line_way;
      t2_q.set <= lk_set_o;
      t2_q.ways <= '0;
      t2_q.hit <= '0;
      t2_q.skip_next <= '0;
      t2_q.count <= '0;
      t2_q.pick <= '0;
      t2_match_q <= match;
      t2_tag_q <= lk_tag_i;
      t2_kind_q <= lookup.pred.slot[lookup.pred.taken_slot].kind;
    end
  end

  logic [1:0] t2_tag_error;
  way_mask_t [1:0] t2_use;
  logic [1:0] t2_hit;
  logic [1:0] t2_skip_next;
  logic [1:0][BLOCK_UOP_W-1:0] t2_count;
  uoc_pick_t [1:0][BLOCK_UOPS-1:0] t2_pick;
  entry_t t2_entry;
  uoc_meta_t [1:0][WAYS-1:0] t2_meta;

  // the metadata rows were read with the tags, each window from the bank of its set
  for (genvar w = 0; w < 2; w++) begin : g_meta
    assign t2_meta[w] = lk_meta_i[t2_q.set[w][0]];
  end

  nfe_uoc_cover #(
      .WAYS(WAYS)
  ) u_cover (
      .first_i(t2_q.start[4:1]),
      .end_off_i(t2_q.end_off),
      .taken_i(t2_q.taken),
      .kind_i(t2_kind_q),
      .match_i(t2_match_q),
      .tag_i(t2_tag_q),
      .meta_i(t2_meta),
      .tag_error_o(t2_tag_error),
      .use_o(t2_use),
      .hit_o(t2_hit),
      .skip_next_o(t2_skip_next),
      .count_o(t2_count),
      .pick_o(t2_pick)
  );

  always_comb begin
    t2_entry = t2_q;
    t2_entry.gone = t2_q.gone || lines_reported(t2_q.start, t2_q.line_cross, t2_q.line_way);
    t2_entry.ways = t2_use;
    t2_entry.hit = t2_hit & {2{!t2_q.fault}};
    t2_entry.skip_next = t2_skip_next;
    t2_entry.count = t2_count;
    t2_entry.pick = t2_pick;
  end

  // a window with a tag parity error is invalidated whole
  for (genvar w = 0; w < 2; w++) begin : g_tag_clear
    assign clr_valid_o[w] = t2_valid_q && t2_tag_error[w] && !flush;
    assign clr_set_o[w]   = t2_q.set[w];
    assign clr_ways_o[w]  = t2_match_q[w];
  end

  // decision queue, head at rd_ptr
  entry_t [DQ_DEPTH-1:0] dq_q;
  logic [DQ_PTR_W-1:0] rd_ptr_q;
  logic [DQ_PTR_W-1:0] wr_ptr_q;
  logic [DQ_COUNT_W-1:0] count_q;
  logic [DQ_PTR_W-1:0] rd_next;

  entry_t head;
  logic head_valid;
  logic pop;
  logic bypass;
  logic early_q;
  way_mask_t [1:0] early_en_q;

  // the coverage stage decides at once when no older block waits
  assign rd_next = rd_ptr_q + DQ_PTR_W'(1);
  assign bypass = (count_q == '0) && t2_valid_q && early_q;
  assign head_valid = (count_q != '0) || bypass;
  assign head = bypass ? t2_entry : dq_q[rd_ptr_q];

  // state of the block before the head
  logic prev_valid_q;
  ftq_idx_t prev_idx_q;
  logic prev_hit_q;
  logic prev_taken_q;
  logic prev_skip_q;
  logic [FTQ_DEPTH_MAX-1:0] str_valid_q;
  logic [FTQ_DEPTH_MAX-1:0] str_straddle_q;

  logic new_start;
  logic need_str;
  logic str_known;
  logic entry_sel;
  logic head_cand;
  logic head_gone;

  assign new_start = !prev_valid_q || prev_taken_q;
  assign need_str = !new_start && !prev_hit_q;
  assign str_known = str_valid_q[prev_idx_q];
  assign entry_sel = new_start ? 1'b0 : (prev_hit_q ? prev_skip_q : 1'b1);
  assign head_gone = head.gone || lines_reported(head.start, head.line_cross, head.line_way);

  // a decoded fall-through predecessor keeps its successor decoded unless it straddles into it
  assign head_cand = head.hit[entry_sel] && !head_gone && !(need_str && !str_straddle_q[prev_idx_q]);

  // data of the head, read one cycle earlier
  logic loaded_q;
  logic [DQ_PTR_W-1:0] loaded_slot_q;
  logic head_loaded;
  logic [1:0][WAYS-1:0][LINE_UOPS-1:0] slot_error;
  logic data_error;

  assign head_loaded = bypass ? early_q : (loaded_q && (loaded_slot_q == rd_ptr_q));

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      for (int way = 0; way < WAYS; way++) begin
        for (int s = 0; s < LINE_UOPS; s++) slot_error[bank][way][s] = ^rdata_i[bank][way][s];
      end
    end
  end

  always_comb begin
    data_error = 1'b0;
    for (int k = 0; k < BLOCK_UOPS; k++) begin
      uoc_pick_t pick;
      logic bank;
      pick = head.pick[entry_sel][k];
      bank = head.start[5] ^ pick.parcel[4];
      if ((BLOCK_UOP_W'(k) < head.count[entry_sel]) && (pick.way < SLOT_W'(WAYS)) &&
          (pick.slot < SLOT_W'(LINE_UOPS)) && slot_error[bank][pick.way][pick.slot]) begin
        data_error = 1'b1;
      end
    end
  end

  // decision to align
  logic head_ready;
  logic pop_hit;

  // a hit is taken into an idle stream stage or one that empties this cycle
  assign head_ready = head_valid && (!need_str || str_known) &&
      (!head_cand || (head_loaded && (!out_busy_i || out_done_i)));

  assign align.dec_valid = head_ready && !flush && !rst_i;
  assign align.dec_ftq_idx = head.ftq_idx;
  assign align.dec_hit = head_cand && !data_error;
  assign align.dec_skip = !new_start && prev_hit_q && prev_skip_q;

  assign pop = align.dec_valid && align.dec_pop;
  assign pop_hit = pop && align.dec_hit;

  assign ev_miss_o = pop && !align.dec_hit;

  // a window whose data fails parity is invalidated, and its block is decoded
  for (genvar w = 0; w < 2; w++) begin : g_data_clear
    assign clr_valid_o[2+w] = pop && head_cand && data_error;
    assign clr_set_o[2+w]   = head.set[w];
    assign clr_ways_o[2+w]  = head.ways[w];
  end

  // hit to the stream stage
  assign load_o = pop_hit;
  assign load_idx_o = head.ftq_idx;
  assign load_start_o = head.start;
  assign load_taken_o = head.taken;
  assign load_target_o = head.target;
  assign load_count_o = head.count[entry_sel];
  assign load_pick_o = head.pick[entry_sel];
  assign load_set_o = head.set;
  assign load_ways_o = head.ways;

  // miss to the build buffer
  assign brec_push_o = pop && !align.dec_hit;

  always_comb begin
    brec_o.ftq_idx = head.ftq_idx;
    brec_o.start = head.start;
    brec_o.end_off = head.end_off;
    brec_o.translated = head.translated;
    brec_o.asid = head.asid;
    brec_o.level = head.level;
    brec_o.global_page = head.global_page;
    brec_o.line_cross = head.line_cross;
    brec_o.line_way = head.line_way;
    brec_o.buildable = !head.fault && !head_gone;
  end

  // next data read: the head, or the entry behind a head that leaves this cycle
  logic out_free_next;
  logic read_from_queue;
  logic [DQ_PTR_W-1:0] read_slot;
  logic read_bank;
  logic [1:0][SET_W-1:0] read_set;
  way_mask_t [1:0] read_ways;
  logic read_want;
  logic read_go;

  // the stream stage keeps its block in registers, so only an unused head read holds the macros
  assign out_free_next = 1'b1;

  always_comb begin
    read_from_queue = 1'b0;
    read_slot = wr_ptr_q;
    read_bank = t2_q.start[5];
    read_set = t2_q.set;
    read_ways = t2_use;
    read_want = t2_valid_q && (t2_entry.hit != '0) && !t2_entry.gone;
    if (bypass) begin
      read_want = !pop && !early_q && (t2_entry.hit != '0) && !t2_entry.gone;
    end else if (head_valid && !pop) begin
      read_from_queue = 1'b1;
      read_slot = rd_ptr_q;
      read_bank = head.start[5];
      read_set = head.set;
      read_ways = head.ways;
      read_want = !head_loaded && (head.hit != '0) && !head_gone;
    end else if (head_valid && pop && (count_q > DQ_COUNT_W'(1))) begin
      read_from_queue = 1'b1;
      read_slot = rd_next;
      read_bank = dq_q[rd_next].start[5];
      read_set = dq_q[rd_next].set;
      read_ways = dq_q[rd_next].ways;
      read_want = (dq_q[rd_next].hit != '0) && !dq_q[rd_next].gone;
    end
  end

  assign read_go = read_want && out_free_next && !flush && !rst_i;

  // a lookup that finds nothing in flight reads its data in the tag cycle, so a hit after a
  // redirect is written to the queue in the next cycle
  logic early_go;
  logic early_keep;

  assign early_go = lookup.valid && (count_q == '0) && !t2_valid_q && !read_go && !flush &&
      !rst_i && (early_match != '0);
  assign early_keep = bypass && early_q && !pop && !flush;

  logic [1:0] bank_window;

  // the first window sits in the bank of its lowest set bit
  assign bank_window[0] = read_go ? read_bank : lookup.start[5];
  assign bank_window[1] = !bank_window[0];

  for (genvar bank = 0; bank < 2; bank++) begin : g_read
    logic w;
    assign w = bank_window[bank];
    assign rd_en_o[bank] = read_go ? read_ways[w] : (early_go ? early_match[w] : '0);
    assign rd_row_o[bank] = read_go ? DATA_ROW_W'(read_set[w][SET_W-1:1]) :
        DATA_ROW_W'(lk_set_o[w][SET_W-1:1]);
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || flush) begin
      loaded_q <= 1'b0;
      loaded_slot_q <= '0;
      early_q <= 1'b0;
      early_en_q <= '0;
    end else begin
      loaded_q <= read_go || early_keep;
      if (read_go) loaded_slot_q <= read_slot;
      else if (early_keep) loaded_slot_q <= wr_ptr_q;
      early_q <= early_go;
      early_en_q <= early_go ? rd_en_o : '0;
    end
  end

  // queue pointers
  logic push;
  logic pull;

  assign push = t2_valid_q && !flush && !(bypass && pop);
  assign pull = pop && !bypass;

  always_ff @(posedge clk_i) begin
    if (rst_i || flush) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= wr_ptr_q + DQ_PTR_W'(1);
      if (pull) rd_ptr_q <= rd_next;
      count_q <= count_q + DQ_COUNT_W'(push) - DQ_COUNT_W'(pull);
    end
  end

  // entries follow the I-cache reports while they wait
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < DQ_DEPTH; e++) begin
      if (push && (wr_ptr_q == DQ_PTR_W'(e))) begin
        dq_q[e] <= t2_entry;
      end else if (lines_reported(dq_q[e].start, dq_q[e].line_cross, dq_q[e].line_way)) begin
        dq_q[e].gone <= 1'b1;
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
      if (pop) begin
        prev_valid_q <= 1'b1;
        prev_idx_q   <= head.ftq_idx;
        prev_hit_q   <= align.dec_hit;
        prev_taken_q <= head.taken;
        prev_skip_q  <= align.dec_hit && head.skip_next[entry_sel];
      end
      if (lookup.valid) str_valid_q[lookup.ftq_idx] <= 1'b0;
      if (align.str_valid) begin
        str_valid_q[align.str_ftq_idx] <= 1'b1;
        str_straddle_q[align.str_ftq_idx] <= align.str_straddle;
      end
    end
  end

  // a predecode correction names the newest decoded block, so a hit waiting in the stream stage
  // is kept when that block was taken after it
  logic last_miss_valid_q;
  ftq_idx_t last_miss_idx_q;
  logic out_older_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      last_miss_valid_q <= 1'b0;
      last_miss_idx_q <= '0;
      out_older_q <= 1'b0;
    end else if (flush) begin
      last_miss_valid_q <= 1'b0;
    end else begin
      if (pop && !align.dec_hit) begin
        last_miss_valid_q <= 1'b1;
        last_miss_idx_q <= head.ftq_idx;
        out_older_q <= out_busy_i && !out_done_i;
      end
      if (pop_hit) out_older_q <= 1'b0;
    end
  end

  assign out_keep_o = redirect.valid && !redirect.flush_all && last_miss_valid_q && out_older_q &&
      (redirect.ftq_idx == last_miss_idx_q);

  // ways that in-flight lookups will read
  function automatic way_mask_t ways_in(logic [1:0][SET_W-1:0] set, way_mask_t [1:0] ways,
                                        logic [SET_W-1:0] query);
    return ((set[0] == query) ? ways[0] : '0) | ((set[1] == query) ? ways[1] : '0);
  endfunction

  always_comb begin
    lock_ways_o = '0;
    if (t2_valid_q) lock_ways_o = lock_ways_o | ways_in(t2_q.set, t2_match_q, lock_set_i);
    for (int e = 0; e < DQ_DEPTH; e++) begin
      if (DQ_COUNT_W'(DQ_PTR_W'(DQ_PTR_W'(e) - rd_ptr_q)) < count_q) begin
        lock_ways_o = lock_ways_o | ways_in(dq_q[e].set, dq_q[e].ways, lock_set_i);
      end
    end
    if (out_busy_i) lock_ways_o = lock_ways_o | ways_in(out_set_i, out_ways_i, lock_set_i);
  end

  // macros whose output register holds data still to be used
  logic loaded_bank;
  way_mask_t [1:0] loaded_ways;

  assign loaded_bank = dq_q[loaded_slot_q].start[5];
  assign loaded_ways = dq_q[loaded_slot_q].ways;

  always_comb begin
    data_busy_o = rd_en_o;
    for (int bank = 0; bank < 2; bank++) begin
      logic w;
      w = loaded_bank ^ bank[0];
      if (loaded_q) data_busy_o[bank] = data_busy_o[bank] | loaded_ways[w];
      if (early_q) data_busy_o[bank] = data_busy_o[bank] | early_en_q[bank];
    end
  end

  // the straddle report names a decoded block; its ftq index is all that is kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{lookup.line_set, lookup.pred, out_load_done_i, t2_q.ways, t2_q.hit, t2_q.skip_next, t2_q.count,
                    t2_q.pick, read_from_queue, dq_q[0].level};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
