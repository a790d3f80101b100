module nfe_icache
  import nfe_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    nfe_csr_if.unit csr,
    nfe_redirect_if.unit redirect,
    nfe_ftq_fetch_if.fetch ftq,
    nfe_ftq_rd_if.reader ftq_rd,
    nfe_itlb_if.fetch itlb_fetch,
    nfe_itlb_if.fetch itlb_prefetch,
    nfe_axi_rd_if.master axi,
    nfe_fetch_block_if.icache blk,
    nfe_inval_if.icache inval,
    nfe_uoc_lookup_if.icache uoc_lookup,
    output logic ev_miss_o
);

  localparam int unsigned LINE_W = PA_W - 6;
  localparam int unsigned HALF_W = IC_LINE_BYTES * 4;
  localparam int unsigned WORDS = HALF_W / 32;
  localparam int unsigned PEND_DEPTH = 4;
  localparam int unsigned PEND_COUNT_W = $clog2(PEND_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned HIGH_W = PC_W - VA_W;
  localparam int unsigned INSTALL_HOLD = 4;
  localparam int unsigned HOLD_W = $clog2(INSTALL_HOLD + 1);

  typedef logic [LINE_W-1:0] line_t;

  typedef struct packed {
    ftq_idx_t ftq_idx;
    vaddr_t start;
    logic [BLOCK_BITS-1:0] data;
    logic wide;
    logic crosses;
    logic [1:0] fault;
    logic [1:0][CAUSE_W-1:0] cause;
    logic [1:0][OFF_W-1:0] fault_off;
    logic [IC_SET_W-1:0] line_set;
    logic [1:0][IC_WAY_W-1:0] line_way;
  } out_t;

  // wide marks the redirect target whose bits 63 to 41 were lost
  typedef struct packed {
    ftq_idx_t idx;
    vaddr_t   start;
    logic     wide;
  } pend_t;

  function automatic logic [IC_WAY_W-1:0] way_index(logic [IC_WAYS-1:0] onehot);
    logic [IC_WAY_W-1:0] index;
    index = '0;
    for (int w = 0; w < IC_WAYS; w++) begin
      index = index | ({IC_WAY_W{onehot[w]}} & IC_WAY_W'(w));
    end
    return index;
  endfunction

  function automatic logic [IC_WAYS-1:0] lowest(logic [IC_WAYS-1:0] bits);
    return bits & (~bits + IC_WAYS'(1));
  endfunction

  // redirects
  logic flush;
  logic fence_i;
  logic translate;

  assign flush = redirect.valid;
  assign fence_i = redirect.valid && (redirect.cause == CAUSE_FENCE_I);
  assign translate = (csr.satp[63:60] == SATP_SV39) && (csr.priv != PRIV_M);

  // upper target bits of the last redirect, for the first block it starts
  logic wide_pending_q;
  logic [HIGH_W-1:0] wide_high_q;

  // fill buffers
  logic [1:0] demand_alloc;
  logic [1:0][LINE_W-1:0] demand_line;
  logic prefetch_alloc;
  line_t prefetch_line;
  logic fill_free_any;
  logic fill_free_two;
  logic [1:0][AXI_ID_W-1:0] fill_free_id;
  logic [IC_FILL_BUFS-1:0] fill_cover;
  logic [IC_FILL_BUFS-1:0][LINE_W-1:0] fill_line;
  logic install_valid;
  logic install_take;
  line_t install_line;
  logic [IC_LINE_BYTES*8-1:0] install_data;
  logic [IC_FILL_BUFS-1:0] fill_release;
  logic [IC_FILL_BUFS-1:0] fill_release_error;

  nfe_icache_fill #(
      .LINE_W(LINE_W)
  ) u_fill (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .fence_i(fence_i),
      .user_i(csr.priv == PRIV_U),
      .demand_alloc_i(demand_alloc),
      .demand_line_i(demand_line),
      .prefetch_alloc_i(prefetch_alloc),
      .prefetch_line_i(prefetch_line),
      .free_any_o(fill_free_any),
      .free_two_o(fill_free_two),
      .free_id_o(fill_free_id),
      .cover_o(fill_cover),
      .line_o(fill_line),
      .install_valid_o(install_valid),
      .install_line_o(install_line),
      .install_data_o(install_data),
      .install_ready_i(install_take),
      .release_o(fill_release),
      .release_error_o(fill_release_error),
      .axi(axi)
  );

  // install hold after a redirect
  logic miss_busy;
  logic [HOLD_W-1:0] hold_left_q;
  logic [HOLD_W-1:0] hold_count_q;
  logic install_hold;

  // An install waits in its fill buffer in the cycles after a redirect, so that its
  // data macro write cannot send the first blocks back to read again. A waiting
  // demand miss lets it through, and it waits at most INSTALL_HOLD cycles in a row
  // except in the cycle after a redirect, which launches the first block.
  assign install_hold = (hold_left_q == HOLD_W'(INSTALL_HOLD))
      || ((hold_left_q != '0) && !miss_busy && (hold_count_q < HOLD_W'(INSTALL_HOLD)));
  assign install_take = install_valid && !install_hold;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      hold_left_q  <= '0;
      hold_count_q <= '0;
    end else begin
      if (redirect.valid) hold_left_q <= HOLD_W'(INSTALL_HOLD);
      else if (hold_left_q != '0) hold_left_q <= hold_left_q - 1'b1;

      if (!(install_valid && install_hold)) hold_count_q <= '0;
      else if (hold_count_q < HOLD_W'(INSTALL_HOLD)) hold_count_q <= hold_count_q + 1'b1;
    end
  end

  // tags, valid bits and replacement
  logic [IC_SET_W-1:0] launch_set;
  logic [1:0][IC_WAYS-1:0] row_valid;
  logic [1:0][IC_WAYS-1:0][PPN_W-1:0] row_tag;
  logic [1:0][IC_WAYS-1:0] row_parity;
  logic install_write;
  logic install_replace;
  logic [IC_WAY_W-1:0] install_way;
  logic [IC_SET_W-1:0] install_set;
  logic drop_valid;
  logic [IC_SET_W-1:0] drop_set;
  logic [IC_WAY_W-1:0] drop_way;
  logic [1:0] touch_valid;
  logic [1:0][IC_SET_W-1:0] touch_set;
  logic [1:0][IC_WAY_W-1:0] touch_way;
  line_t probe_line;
  logic [1:0] probe_present;

  assign install_set = install_line[IC_SET_W-1:0];

  nfe_icache_tags #(
      .LINE_W(LINE_W)
  ) u_tags (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .fence_i(fence_i),
      .read_set_i(launch_set),
      .read_valid_o(row_valid),
      .read_tag_o(row_tag),
      .read_parity_o(row_parity),
      .install_valid_i(install_take),
      .install_line_i(install_line),
      .install_write_o(install_write),
      .install_replace_o(install_replace),
      .install_way_o(install_way),
      .drop_valid_i(drop_valid),
      .drop_set_i(drop_set),
      .drop_way_i(drop_way),
      .touch_valid_i(touch_valid),
      .touch_set_i(touch_set),
      .touch_way_i(touch_way),
      .probe_line_i(probe_line),
      .probe_present_o(probe_present)
  );

  // line replacement, parity drops and fence.i go to the micro-op cache in the same cycle; set
  // and way count only without fence.i, so the late drop does not select them
  assign inval.all = fence_i;

  // blocks taken from the ftq and not yet handed on
  pend_t [1:0] pend_peek;
  logic pend_full;
  logic pend_empty;
  logic [PEND_COUNT_W-1:0] pend_count;
  logic stopped_q;

  // tag stage
  logic f2_valid_q;
  ftq_idx_t f2_idx_q;
  vaddr_t f2_start_q;
  logic [IC_SET_W-1:0] f2_set_next_q;
  logic [OFF_W-1:0] f2_end_limit_q;
  logic f2_wide_q;
  logic [1:0][IC_WAYS-1:0] f2_row_valid_q;
  logic [1:0][IC_WAYS-1:0][PPN_W-1:0] f2_row_tag_q;
  logic [1:0][IC_WAYS-1:0] f2_row_parity_q;
  logic [IC_WAYS-1:0] f2_blocked_q;
  logic f2_installed_q;
  line_t f2_installed_line_q;

  // output queue, entry 0 is the head
  out_t [OUT_DEPTH-1:0] out_q;
  logic [OUT_CNT_W-1:0] out_count_q;


  // take from the ftq, which advances only on a valid block, so f_take leaves out the late f_valid
  logic fetch_take;

  assign ftq.f_take = !stopped_q && !rst_i && !pend_full;
  assign fetch_take = ftq.f_valid && ftq.f_take && !flush;

  // launch of the data and tag reads and the translation; the tag stage resolves the block next
  logic launch_queued;
  pend_t launch_pend;
  ftq_idx_t launch_idx;
  vaddr_t launch_start;
  logic launch_wide;
  logic launch_room;
  logic launch;
  vaddr_t port_start;
  logic [IC_SET_W-1:0] launch_set_half0;
  logic f2_done;
  logic f2_next;
  logic stop;

  assign launch_queued = pend_count > PEND_COUNT_W'(f2_valid_q);
  assign launch_pend = pend_peek[f2_valid_q];
  assign launch_idx = launch_queued ? launch_pend.idx : ftq.f_idx;
  assign launch_start = launch_queued ? launch_pend.start : ftq.f_start;
  assign launch_wide = launch_queued ? launch_pend.wide : wide_pending_q;

  assign launch_room = !stopped_q && !miss_busy &&
      ((out_count_q + OUT_CNT_W'(f2_valid_q)) < OUT_CNT_W'(OUT_DEPTH));
  assign launch = (launch_queued || fetch_take) && !flush && launch_room;

  // a launch behind a block that has to be read again is dropped
  assign f2_next = launch && !(f2_valid_q && !f2_done) && !stop;

  // half 0 comes from the next line when the block starts in half 1
  assign launch_set = launch_start[11:6];
  assign launch_set_half0 = launch_start[5] ? launch_set + IC_SET_W'(1) : launch_set;

  // the match runs on the launch start; a lost target starts no walk
  assign itlb_fetch.vaddr = port_start;
  assign itlb_fetch.req = f2_valid_q && !f2_wide_q;

  // data and data parity, one macro per way and half; an install takes the macros of its way only
  logic [IC_WAYS-1:0] install_ways;
  logic [IC_WAYS-1:0][1:0][HALF_W-1:0] read_data;
  logic [IC_WAYS-1:0][1:0][WORDS-1:0] read_check;
  logic [IC_WAYS-1:0][1:0] read_error;

  for (genvar way = 0; way < IC_WAYS; way++) begin : g_way
    assign install_ways[way] = install_write && (install_way == IC_WAY_W'(way));

    for (genvar half = 0; half < 2; half++) begin : g_half
      logic [HALF_W-1:0] write_data;
      logic [WORDS-1:0] write_check;
      logic [IC_SET_W-1:0] address;
      logic enable;

      assign write_data = install_data[half*HALF_W+:HALF_W];
      assign address = install_ways[way] ? install_set :
          ((half == 0) ? launch_set_half0 : launch_set);
      // read whenever a launch may come, to keep the late take off the macro pins
      assign enable = launch_room || install_ways[way];

      // even parity per 32-bit word
      always_comb begin
        logic error;
        error = 1'b0;
        for (int word = 0; word < WORDS; word++) begin
          write_check[word] = ^write_data[word*32+:32];
          error = error || (^{read_check[way][half][word], read_data[way][half][word*32+:32]});
        end
        read_error[way][half] = error;
      end

      nfe_ram_1rw #(
          .DEPTH(IC_SETS),
          .WIDTH(HALF_W)
      ) u_data (
          .clk_i(clk_i),
          .en_i(enable),
          .we_i(install_ways[way]),
          .addr_i(address),
          .wdata_i(write_data),
          .rdata_o(read_data[way][half])
      );

      nfe_ram_1rw #(
          .DEPTH(IC_SETS),
          .WIDTH(WORDS)
      ) u_check (
          .clk_i(clk_i),
          .en_i(enable),
          .we_i(install_ways[way]),
          .addr_i(address),
          .wdata_i(write_check),
          .rdata_o(read_check[way][half])
      );
    end
  end

  // tag stage registers, loaded in every cycle because only a launch sets f2_valid_q; an enable
  // would put the late take of a bypassed block on every bit
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      f2_valid_q <= 1'b0;
      f2_idx_q <= '0;
      f2_start_q <= '0;
      f2_set_next_q <= '0;
      f2_end_limit_q <= '1;
      f2_wide_q <= 1'b0;
      f2_row_valid_q <= '0;
      f2_blocked_q <= '0;
      f2_installed_q <= 1'b0;
      f2_installed_line_q <= '0;
    end else begin
      f2_valid_q <= f2_next;
      f2_idx_q <= launch_idx;
      f2_start_q <= launch_start;
      f2_set_next_q <= launch_start[11:6] + IC_SET_W'(1);
      f2_end_limit_q <= (launch_start[5] && (launch_start[11:6] != '1)) ? ~launch_start[4:1] : '1;
      f2_wide_q <= launch_wide;
      f2_row_valid_q <= row_valid;
      f2_blocked_q <= install_ways;
      f2_installed_q <= install_write;
      f2_installed_line_q <= install_line;
    end
  end

  always_ff @(posedge clk_i) begin
    f2_row_tag_q <= row_tag;
    f2_row_parity_q <= row_parity;
  end

  // tag compare against the registered translation
  logic [PPN_W-1:0] f2_ppn;
  logic [IC_SET_W-1:0] f2_set;
  logic [IC_SET_W-1:0] f2_set_next;
  logic [1:0][IC_WAYS-1:0] f2_tag_bad;
  logic [1:0][IC_WAYS-1:0] f2_row_good;
  logic [1:0][IC_WAYS-1:0] f2_hits;
  logic [1:0] f2_hit;
  logic [1:0] f2_blocked_hit;
  logic [1:0][IC_WAY_W-1:0] f2_way;
  line_t [1:0] f2_line;
  logic f2_cross;
  logic port_cross;
  logic [IC_SET_W-1:0] port_line_set;
  logic [IC_WAY_W-1:0] port_line_way;

  assign f2_ppn = itlb_fetch.ppn;
  assign f2_set = f2_start_q[11:6];
  assign f2_set_next = f2_set_next_q;
  assign f2_line[0] = {f2_ppn, f2_set};
  assign f2_line[1] = {f2_ppn, f2_set_next};

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      for (int w = 0; w < IC_WAYS; w++) begin
        f2_tag_bad[r][w] = f2_row_valid_q[r][w] && !f2_blocked_q[w] &&
            (^{f2_row_parity_q[r][w], f2_row_tag_q[r][w]});
        f2_row_good[r][w] = f2_row_valid_q[r][w] && !(^{f2_row_parity_q[r][w], f2_row_tag_q[r][w]});
      end
    end
  end

  nfe_icache_match u_match (
      .ppn_i        (f2_ppn),
      .row_good_i   (f2_row_good),
      .row_tag_i    (f2_row_tag_q),
      .blocked_i    (f2_blocked_q),
      .hits_o       (f2_hits),
      .hit_o        (f2_hit),
      .blocked_hit_o(f2_blocked_hit),
      .way_o        (f2_way)
  );

  // The final end reaches the tag stage late, through the s1 bypass of the ftq read port. The
  // stage is therefore resolved for a block that stays in its line and for one that crosses,
  // and the crossing picks one answer at the end. It is computed twice, as a compare with the
  // registered limit in nfe_icache_port for the ports and as a sum here for the queue, the
  // misses and the drops, so that the port copy stays apart and its fanout small.
  logic f2_may_cross;

  assign f2_may_cross = f2_start_q[5] && (f2_set != '1);
  assign f2_cross = f2_may_cross && (({1'b0, f2_start_q[4:1]} + {1'b0, ftq_rd.pred.end_off}) >= 5'd16);

  typedef struct packed {
    logic done;
    logic [1:0] miss;
    logic drop;
    logic drop_next;
    logic [IC_WAYS-1:0] drop_ways;
    logic [IC_WAY_W-1:0] drop_way;
    logic fault;
    logic [CAUSE_W-1:0] cause;
    logic [OFF_W-1:0] fault_off;
  } f2_result_t;

  // error responses and lines installed beside the launch
  logic [1:0] f2_error_line;
  logic [1:0] f2_installed_line;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      f2_installed_line[r] = f2_installed_q && (f2_installed_line_q == f2_line[r]);
    end
  end

  f2_result_t [1:0] f2_result;
  logic [1:0][1:0] f2_result_data_bad;
  logic [1:0][1:0][IC_WAYS-1:0] f2_result_tag_error;

  for (genvar crossing = 0; crossing < 2; crossing++) begin : g_result
    logic two_lines;

    assign two_lines = (crossing == 1) && f2_may_cross;

    // data parity of the halves that the block reads, per way ahead of the way select
    always_comb begin
      logic first_bad;
      logic second_bad;
      first_bad  = 1'b0;
      second_bad = 1'b0;
      for (int w = 0; w < IC_WAYS; w++) begin
        first_bad = first_bad || (f2_hits[0][w] && read_error[w][f2_start_q[5]]);
        second_bad = second_bad || (f2_start_q[5] ?
            (two_lines && f2_hits[1][w] && read_error[w][0]) : (f2_hits[0][w] && read_error[w][1]));
      end
      f2_result_data_bad[crossing][0] = first_bad || (!f2_start_q[5] && second_bad);
      f2_result_data_bad[crossing][1] = f2_start_q[5] && second_bad;
    end

    assign f2_result_tag_error[crossing][0] = f2_tag_bad[0];
    assign f2_result_tag_error[crossing][1] = two_lines ? f2_tag_bad[1] : '0;

    always_comb begin
      f2_result_t outcome;
      outcome.done = 1'b0;
      outcome.miss = '0;
      outcome.drop = 1'b0;
      outcome.drop_next = 1'b0;
      outcome.drop_ways = lowest(f2_result_tag_error[crossing][0]);
      outcome.fault = 1'b0;
      outcome.cause = EXC_INSTR_ACCESS_FAULT;
      outcome.fault_off = '0;
      if (!f2_valid_q) begin
        outcome.done = 1'b0;
      end else if (f2_wide_q) begin
        outcome.done  = 1'b1;
        outcome.fault = 1'b1;
        outcome.cause = translate ? EXC_INSTR_PAGE_FAULT : EXC_INSTR_ACCESS_FAULT;
      end else if (itlb_fetch.hit && itlb_fetch.fault) begin
        outcome.done  = 1'b1;
        outcome.fault = 1'b1;
        outcome.cause = itlb_fetch.cause;
      end else if (!itlb_fetch.hit) begin
        outcome.done = 1'b0;
      end else if (|f2_result_tag_error[crossing]) begin
        // one way per cycle leaves, and the block is read again
        outcome.drop = 1'b1;
        if (!(|f2_result_tag_error[crossing][0])) begin
          outcome.drop_next = 1'b1;
          outcome.drop_ways = lowest(f2_result_tag_error[crossing][1]);
        end
      end else if (f2_blocked_hit[0] || (two_lines && f2_blocked_hit[1])) begin
        outcome.done = 1'b0;
      end else if (!f2_hit[0]) begin
        if (f2_error_line[0]) begin
          outcome.done  = 1'b1;
          outcome.fault = 1'b1;
        end else if (!f2_installed_line[0]) begin
          outcome.miss[0] = 1'b1;
          outcome.miss[1] = two_lines && !f2_hit[1] && !f2_error_line[1] && !f2_installed_line[1];
        end
      end else if (two_lines && !f2_hit[1]) begin
        if (f2_error_line[1]) begin
          outcome.done = 1'b1;
          outcome.fault = 1'b1;
          outcome.fault_off = OFF_W'(6'd32 - {1'b0, f2_start_q[5:1]});
        end else if (!f2_installed_line[1]) begin
          outcome.miss[1] = 1'b1;
        end
      end else if (|f2_result_data_bad[crossing]) begin
        // the line leaves and is fetched again, unless the invalidation port is taken
        outcome.drop = 1'b1;
        outcome.drop_ways = f2_hits[0];
        if (!f2_result_data_bad[crossing][0]) begin
          outcome.drop_next = 1'b1;
          outcome.drop_ways = f2_hits[1];
        end
        outcome.miss = f2_result_data_bad[crossing] & {2{!fence_i && !install_replace}};
        if (f2_result_data_bad[crossing][0]) outcome.miss[1] = 1'b0;
      end else begin
        outcome.done = 1'b1;
      end
      outcome.drop_way = way_index(outcome.drop_ways);
      f2_result[crossing] = outcome;
    end
  end

  // outcome of the tag stage
  logic [1:0] f2_miss;
  logic drop_request;
  logic f2_fault;

  assign f2_done = f2_result[f2_cross].done;
  assign f2_miss = f2_result[f2_cross].miss;
  assign drop_request = f2_result[f2_cross].drop;
  assign drop_set = f2_result[f2_cross].drop_next ? f2_set_next : f2_set;
  assign f2_fault = f2_result[f2_cross].fault;

  assign drop_valid = drop_request && !fence_i && !install_replace;
  assign drop_way = f2_result[f2_cross].drop_way;

  // The ports that follow the final end are answered for each crossing, and the crossing
  // compare of nfe_icache_port selects the answer right at the port.
  logic [1:0] port_done;
  logic [1:0] port_fault;
  logic [1:0] port_drop;
  logic [1:0][IC_SET_W-1:0] port_drop_set;
  logic [1:0][IC_WAY_W-1:0] port_drop_way;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      port_done[c] = f2_result[c].done;
      port_fault[c] = f2_result[c].fault;
      port_drop[c] = f2_result[c].drop;
      port_drop_set[c] = f2_result[c].drop_next ? f2_set_next : f2_set;
      port_drop_way[c] = f2_result[c].drop_way;
    end
  end

  nfe_icache_port u_port (
      .launch_queued_i  (launch_queued),
      .queued_start_i   (launch_pend.start),
      .fetch_start_i    (ftq.f_start),
      .launch_start_o   (port_start),
      .end_off_i        (ftq_rd.pred.end_off),
      .end_limit_i      (f2_end_limit_q),
      .flush_i          (flush),
      .done_i           (port_done),
      .fault_i          (port_fault),
      .line_set_i       ({f2_set_next, f2_set}),
      .line_way_i       (f2_way),
      .drop_i           (port_drop),
      .drop_set_i       (port_drop_set),
      .drop_way_i       (port_drop_way),
      .fence_i          (fence_i),
      .install_replace_i(install_replace),
      .install_set_i    (install_set),
      .install_way_i    (install_way),
      .cross_o          (port_cross),
      .lookup_valid_o   (uoc_lookup.valid),
      .lookup_fault_o   (uoc_lookup.fault),
      .line_set_o       (port_line_set),
      .line_way_o       (port_line_way),
      .inval_valid_o    (inval.valid),
      .inval_set_o      (inval.set),
      .inval_way_o      (inval.way)
  );

  // way select and alignment of the block to its first parcel
  logic [HALF_W-1:0] half_first;
  logic [HALF_W-1:0] half_second;
  logic [2*HALF_W-1:0] window;
  out_t f2_out;

  always_comb begin
    half_first  = '0;
    half_second = '0;
    for (int w = 0; w < IC_WAYS; w++) begin
      half_first = half_first | ({HALF_W{f2_hits[0][w]}} & read_data[w][f2_start_q[5]]);
      half_second = half_second | (f2_start_q[5] ? ({HALF_W{f2_hits[1][w]}} & read_data[w][0]) :
          ({HALF_W{f2_hits[0][w]}} & read_data[w][1]));
    end
    window = {half_second, half_first};

    f2_out.ftq_idx = f2_idx_q;
    f2_out.start = f2_start_q;
    f2_out.data = BLOCK_BITS'(window >> {f2_start_q[4:1], 4'b0});
    f2_out.wide = f2_wide_q;
    f2_out.crosses = f2_cross;
    for (int c = 0; c < 2; c++) begin
      f2_out.fault[c] = f2_result[c].fault;
      f2_out.cause[c] = f2_result[c].cause;
      f2_out.fault_off[c] = f2_result[c].fault_off;
    end
    f2_out.line_set = f2_set;
    f2_out.line_way = f2_way;
  end


  // pending blocks
  logic out_push;
  logic out_pop;

  assign out_push = f2_done && !flush;
  assign stop = out_push && f2_fault;

  // replacement state follows the lines that a block reads
  assign touch_valid[0] = (f2_cross ? (f2_result[1].done && !f2_result[1].fault) :
                                      (f2_result[0].done && !f2_result[0].fault)) && !flush;
  assign touch_valid[1] = f2_cross && f2_result[1].done && !f2_result[1].fault && !flush;
  assign touch_set[0] = f2_set;
  assign touch_set[1] = f2_set_next;
  assign touch_way[0] = f2_way[0];
  assign touch_way[1] = f2_way[1];

  // every launch is looked up in the micro-op cache, and the lookup counts when the block leaves
  // the tag stage in the next cycle; a block that reads again is looked up again
  assign uoc_lookup.read = launch;
  assign uoc_lookup.read_start = port_start;
  assign uoc_lookup.ftq_idx = f2_idx_q;
  assign uoc_lookup.start = f2_start_q;
  assign uoc_lookup.pred = ftq_rd.pred;
  assign uoc_lookup.translated = translate;
  assign uoc_lookup.asid = csr.satp[59:44];
  assign uoc_lookup.level = itlb_fetch.level;
  assign uoc_lookup.global_page = itlb_fetch.global_page;
  assign uoc_lookup.line_cross = port_cross;
  assign uoc_lookup.line_set = {port_line_set, f2_set};
  assign uoc_lookup.line_way = {port_line_way, f2_way[0]};

  assign ftq_rd.idx = f2_idx_q;

  // the head stays queued until its tag stage is done, so a launch reads the entry behind it
  nfe_fifo #(
      .WIDTH($bits(pend_t)),
      .DEPTH(PEND_DEPTH),
      .PEEK (2)
  ) u_pend (
      .clk_i  (clk_i),
      .rst_i  (rst_i),
      .clear_i(flush || stop),
      .push_i (fetch_take),
      .data_i ({ftq.f_idx, ftq.f_start, wide_pending_q}),
      .pop_i  (out_push),
      .data_o (pend_peek),
      .full_o (pend_full),
      .empty_o(pend_empty),
      .count_o(pend_count)
  );

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      stopped_q <= 1'b0;
    end else if (flush) begin
      stopped_q <= 1'b0;
    end else if (stop) begin
      stopped_q <= 1'b1;
    end
  end

  // the first block after a redirect starts at its target
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      wide_pending_q <= 1'b0;
      wide_high_q <= '0;
    end else if (flush) begin
      wide_pending_q <= redirect.target_wide;
      wide_high_q <= redirect.target_high;
    end else if (fetch_take) begin
      wide_pending_q <= 1'b0;
    end
  end

  // demand misses to fill buffers
  nfe_icache_miss #(
      .LINE_W(LINE_W)
  ) u_miss (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .flush_i(flush),
      .fence_i(fence_i),
      .stop_i(stop),
      .miss_i(f2_miss),
      .miss_line_i(f2_line),
      .install_valid_i(install_take),
      .install_line_i(install_line),
      .cover_i(fill_cover),
      .line_i(fill_line),
      .release_i(fill_release),
      .release_error_i(fill_release_error),
      .free_any_i(fill_free_any),
      .free_two_i(fill_free_two),
      .free_id_i(fill_free_id),
      .alloc_o(demand_alloc),
      .alloc_line_o(demand_line),
      .check_line_i(f2_line),
      .error_o(f2_error_line),
      .busy_o(miss_busy)
  );

  assign ev_miss_o = miss_busy;

  // output queue
  always_ff @(posedge clk_i) begin
    if (rst_i || flush) begin
      out_count_q <= '0;
    end else begin
      out_count_q <= out_count_q + OUT_CNT_W'(out_push) - OUT_CNT_W'(out_pop);
    end
  end

  // The tag stage writes the slot behind the queue in every cycle it holds a block, and only the
  // count takes out_push, which keeps the late final end off the enables of the entries. The
  // crossing is kept with both answers and picked at the head for the same reason.
  always_ff @(posedge clk_i) begin
    out_t [OUT_DEPTH-1:0] entries;
    entries = out_q;
    if (out_pop) begin
      for (int i = 0; i < OUT_DEPTH - 1; i++) entries[i] = entries[i+1];
    end
    if (f2_valid_q) entries[out_count_q-OUT_CNT_W'(out_pop)] = f2_out;
    out_q <= entries;
  end

  assign out_pop = blk.valid && blk.ready;

  // trap value, the full target for a lost one
  logic [PAGE_OFF_W-1:0] fault_page_off;

  logic head_cross;
  logic [OFF_W-1:0] head_fault_off;

  assign head_cross = out_q[0].crosses;
  assign head_fault_off = out_q[0].fault_off[head_cross];
  assign fault_page_off = out_q[0].start[PAGE_OFF_W-1:0] + PAGE_OFF_W'({head_fault_off, 1'b0});

  assign blk.valid = (out_count_q != '0) && !flush && !rst_i;
  assign blk.ftq_idx = out_q[0].ftq_idx;
  assign blk.start = out_q[0].start;
  assign blk.data = out_q[0].data;
  assign blk.fault = out_q[0].fault[head_cross];
  assign blk.cause = out_q[0].cause[head_cross];
  assign blk.fault_off = head_fault_off;
  assign blk.fault_tval = {
    out_q[0].wide ? wide_high_q : {HIGH_W{out_q[0].start[VA_W-1]}},
    out_q[0].start[VA_W-1:PAGE_OFF_W],
    fault_page_off
  };
  assign blk.line_set[0] = out_q[0].line_set;
  assign blk.line_way[0] = out_q[0].line_way[0];
  assign blk.line_set[1] = out_q[0].line_set + IC_SET_W'(head_cross);
  assign blk.line_way[1] = out_q[0].line_way[head_cross];

  // The first parcel of the block in the tag stage goes to nfe_align while the head is the only
  // block ahead of it, so that a straddler of the head completes in the cycle the head leaves.
  // The parcel is selected per way before the hit. It counts only for a block that is a clean hit
  // both as one line and as two, built from the hits, parity and translation rather than from
  // f2_result, which keeps this load off the nets that the final end selects.
  logic [15:0] next_parcel;
  logic f2_clean;

  always_comb begin
    next_parcel = '0;
    for (int w = 0; w < IC_WAYS; w++) begin
      next_parcel = next_parcel | ({16{f2_hits[0][w]}} &
          read_data[w][f2_start_q[5]][{f2_start_q[4:1], 4'b0}+:16]);
    end
  end

  assign f2_clean = f2_valid_q && !f2_wide_q && itlb_fetch.hit && !itlb_fetch.fault &&
      (f2_tag_bad[0] == '0) && !f2_blocked_hit[0] && f2_hit[0] && (f2_result_data_bad == '0) &&
      (!f2_may_cross || ((f2_tag_bad[1] == '0) && !f2_blocked_hit[1] && f2_hit[1]));

  assign blk.next_valid = (out_count_q == OUT_CNT_W'(1)) && !flush && f2_clean;
  assign blk.next_parcel = next_parcel;

  // prefetch
  nfe_icache_prefetch #(
      .LINE_W(LINE_W)
  ) u_prefetch (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .flush_i(flush),
      .stop_i(stopped_q),
      .pf_valid_i(ftq.pf_valid),
      .pf_start_i(ftq.pf_start),
      .pf_end_i(ftq.pf_pred.end_off),
      .pf_take_o(ftq.pf_take),
      .fetch_take_i(fetch_take),
      .itlb(itlb_prefetch),
      .probe_line_o(probe_line),
      .probe_present_i(probe_present),
      .fill_cover_i(fill_cover),
      .fill_line_i(fill_line),
      .fill_free_any_i(fill_free_any),
      .demand_alloc_i(demand_alloc),
      .demand_line_i(demand_line),
      .alloc_o(prefetch_alloc),
      .alloc_line_o(prefetch_line)
  );

  // pc tag of the ftq entry is not needed, and the redirect fields other than valid, cause and
  // target belong to prediction and translation
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{
    csr.enable,
    csr.boot_addr,
    csr.satp[43:0],
    csr.pmpcfg,
    csr.pmpaddr,
    redirect.ftq_idx,
    redirect.offset,
    redirect.target,
    redirect.flush_all,
    redirect.kind,
    redirect.taken,
    redirect.rvc,
    redirect.br_target,
    redirect.sfence_vaddr,
    redirect.sfence_asid,
    redirect.sfence_rs1_zero,
    redirect.sfence_rs2_zero,
    redirect.halted,
    ftq_rd.start,
    ftq.pf_idx,
    ftq.pf_pred,
    pend_empty,
    f2_start_q[0]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
