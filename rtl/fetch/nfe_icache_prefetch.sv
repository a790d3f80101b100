module nfe_icache_prefetch
  import nfe_pkg::*;
#(
    parameter int unsigned LINE_W = PA_W - 6
) (
    input logic clk_i,
    input logic rst_i,
    input logic flush_i,
    input logic stop_i,

    // prefetch pointer of the ftq
    input logic pf_valid_i,
    input vaddr_t pf_start_i,
    input logic [OFF_W-1:0] pf_end_i,
    output logic pf_take_o,

    // demand fetch taking a block
    input logic fetch_take_i,

    nfe_itlb_if.fetch itlb,

    // tag probe of the two lines of the oldest block, the second in the next set
    output logic [LINE_W-1:0] probe_line_o,
    input logic [1:0] probe_present_i,

    // fill buffers
    input logic [IC_FILL_BUFS-1:0] fill_cover_i,
    input logic [IC_FILL_BUFS-1:0][LINE_W-1:0] fill_line_i,
    input logic fill_free_any_i,
    input logic [1:0] demand_alloc_i,
    input logic [1:0][LINE_W-1:0] demand_line_i,
    output logic alloc_o,
    output logic [LINE_W-1:0] alloc_line_o
);

  localparam int unsigned PROBE_DEPTH = 2;
  localparam int unsigned AHEAD_W = $clog2(IC_PREFETCH_LINES + 1);

  // block in translation, answered by the itlb one cycle later
  logic xlate_valid_q;
  logic [IC_SET_W-1:0] xlate_set_q;
  logic xlate_cross_q;

  // translated blocks waiting for their probe
  logic [PROBE_DEPTH-1:0] probe_valid_q;
  logic [PROBE_DEPTH-1:0][LINE_W-1:0] probe_line_q;
  logic [PROBE_DEPTH-1:0] probe_cross_q;

  // blocks walked ahead of fetch, one bit per block set when it spans two lines
  logic [IC_PREFETCH_LINES-1:0] ahead_cross_q;
  logic [AHEAD_W-1:0] ahead_blocks_q;
  logic [AHEAD_W:0] ahead_lines_q;

  // new block
  logic pf_cross;
  logic [AHEAD_W:0] pf_lines;
  logic room_one;
  logic room_two;
  logic [OFF_W-1:0] pf_limit;
  logic take_ready;
  logic take;
  logic push;
  logic probe_done;

  // the end arrives late, so the crossing is a compare with a limit from the start
  assign pf_limit = (pf_start_i[5] && (pf_start_i[11:6] != '1)) ? ~pf_start_i[4:1] : '1;
  assign pf_cross = pf_end_i > pf_limit;
  assign pf_lines = pf_cross ? (AHEAD_W + 1)'(2) : (AHEAD_W + 1)'(1);
  assign room_one = (ahead_lines_q + (AHEAD_W + 1)'(1)) <= (AHEAD_W + 1)'(IC_PREFETCH_LINES);
  assign room_two = (ahead_lines_q + (AHEAD_W + 1)'(2)) <= (AHEAD_W + 1)'(IC_PREFETCH_LINES);

  assign take = pf_take_o && pf_valid_i && !flush_i;

  // a block the itlb cannot translate now, or whose page the pmp denies, is taken and not prefetched
  assign itlb.req = xlate_valid_q;
  assign itlb.vaddr = pf_start_i;
  assign push = xlate_valid_q && itlb.hit && !itlb.fault;

  always_ff @(posedge clk_i) begin
    if (rst_i || flush_i) begin
      xlate_valid_q <= 1'b0;
      xlate_set_q   <= '0;
      xlate_cross_q <= 1'b0;
    end else begin
      xlate_valid_q <= take;
      xlate_set_q   <= pf_start_i[11:6];
      xlate_cross_q <= pf_cross;
    end
  end

  // probe of the oldest block
  logic [1:0][LINE_W-1:0] probe_line;
  logic [1:0] need;
  logic [1:0] filling;
  logic [1:0] uncovered;
  logic [1:0] missing;
  logic alloc_free;
  logic probe_busy;

  assign probe_line[0] = probe_line_q[0];
  assign probe_line[1] = probe_line_q[0] + LINE_W'(1);
  assign probe_line_o  = probe_line_q[0];

  always_comb begin
    need[0] = probe_valid_q[0];
    need[1] = probe_valid_q[0] && probe_cross_q[0];
    for (int k = 0; k < 2; k++) begin
      filling[k] = 1'b0;
      for (int d = 0; d < 2; d++) begin
        if (demand_alloc_i[d] && demand_line_i[d] == probe_line[k]) filling[k] = 1'b1;
      end
      for (int b = 0; b < IC_FILL_BUFS; b++) begin
        if (fill_cover_i[b] && fill_line_i[b] == probe_line[k]) filling[k] = 1'b1;
      end
      uncovered[k] = need[k] && !filling[k];
      missing[k]   = uncovered[k] && !probe_present_i[k];
    end
  end

  // one fill per cycle, demand misses first
  assign alloc_free = fill_free_any_i && !(|demand_alloc_i) && !flush_i;
  assign alloc_o = (|missing) && alloc_free;
  assign alloc_line_o = missing[0] ? probe_line[0] : probe_line[1];
  assign probe_done = probe_valid_q[0] && (!(|missing) || (alloc_o && !(&missing)));

  // A block in translation holds a probe slot, so the take also waits for a probe that stays.
  // The ftq takes only a valid block, so pf_take_o leaves out pf_valid_i and the redirect, which
  // arrive late.
  assign take_ready = !probe_valid_q[PROBE_DEPTH-1] && room_one && !stop_i && !rst_i;
  assign probe_busy = xlate_valid_q && probe_valid_q[0];

  nfe_icache_prefetch_take u_take (
      .end_i       (pf_end_i),
      .limit_i     (pf_limit),
      .ready_i     (take_ready),
      .room_two_i  (room_two),
      .probe_busy_i(probe_busy),
      .uncovered_i (uncovered),
      .present_i   (probe_present_i),
      .alloc_free_i(alloc_free),
      .take_o      (pf_take_o)
  );

  logic [PROBE_DEPTH-1:0] probe_valid_next;
  logic [PROBE_DEPTH-1:0][LINE_W-1:0] probe_line_next;
  logic [PROBE_DEPTH-1:0] probe_cross_next;

  always_comb begin
    probe_valid_next = probe_valid_q;
    probe_line_next  = probe_line_q;
    probe_cross_next = probe_cross_q;
    if (probe_done) begin
      probe_valid_next = {1'b0, probe_valid_q[PROBE_DEPTH-1:1]};
      probe_line_next  = {LINE_W'(0), probe_line_q[PROBE_DEPTH-1:1]};
      probe_cross_next = {1'b0, probe_cross_q[PROBE_DEPTH-1:1]};
    end
    if (push) begin
      if (probe_valid_next[0]) begin
        probe_valid_next[1] = 1'b1;
        probe_line_next[1]  = {itlb.ppn, xlate_set_q};
        probe_cross_next[1] = xlate_cross_q;
      end else begin
        probe_valid_next[0] = 1'b1;
        probe_line_next[0]  = {itlb.ppn, xlate_set_q};
        probe_cross_next[0] = xlate_cross_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || flush_i) begin
      probe_valid_q <= '0;
      probe_line_q  <= '0;
      probe_cross_q <= '0;
    end else begin
      probe_valid_q <= probe_valid_next;
      probe_line_q  <= probe_line_next;
      probe_cross_q <= probe_cross_next;
    end
  end

  // distance ahead of fetch
  logic ahead_pop;
  logic ahead_push;
  logic [AHEAD_W:0] pop_lines;

  assign ahead_pop  = fetch_take_i && (ahead_blocks_q != '0);
  assign ahead_push = take && !(fetch_take_i && (ahead_blocks_q == '0));
  assign pop_lines  = ahead_cross_q[0] ? (AHEAD_W + 1)'(2) : (AHEAD_W + 1)'(1);

  always_ff @(posedge clk_i) begin
    if (rst_i || flush_i) begin
      ahead_cross_q  <= '0;
      ahead_blocks_q <= '0;
      ahead_lines_q  <= '0;
    end else begin
      logic [IC_PREFETCH_LINES-1:0] cross_next;
      logic [AHEAD_W-1:0] blocks_next;
      cross_next  = ahead_cross_q;
      blocks_next = ahead_blocks_q;
      if (ahead_pop) begin
        cross_next  = {1'b0, cross_next[IC_PREFETCH_LINES-1:1]};
        blocks_next = blocks_next - AHEAD_W'(1);
      end
      if (ahead_push) begin
        cross_next[blocks_next[AHEAD_W-2:0]] = pf_cross;
        blocks_next = blocks_next + AHEAD_W'(1);
      end
      ahead_cross_q  <= cross_next;
      ahead_blocks_q <= blocks_next;
      ahead_lines_q  <= ahead_lines_q + (ahead_push ? pf_lines : '0) - (ahead_pop ? pop_lines : '0);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{itlb.cause, itlb.level, itlb.global_page, pf_start_i[VA_W-1:12], pf_start_i[0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
