module nfe_uoc_chk
  import nfe_pkg::*;
  import nfe_uoc_pkg::*;
#(
    parameter int unsigned SETS = 64,
    parameter int unsigned WAYS = UOC_WAYS,
    localparam int unsigned SET_W = $clog2(SETS)
) (
    input logic clk_i,
    input logic rst_i,

    input logic redirect_valid_i,
    input logic redirect_flush_all_i,
    input redirect_cause_e redirect_cause_i,

    input logic inval_valid_i,
    input logic inval_all_i,
    input logic [IC_SET_W-1:0] inval_set_i,
    input logic [IC_WAY_W-1:0] inval_way_i,

    input logic lookup_read_i,
    input logic lookup_valid_i,
    input ftq_idx_t lookup_idx_i,
    input vaddr_t lookup_start_i,
    input logic lookup_cross_i,
    input logic [1:0][IC_WAY_W-1:0] lookup_way_i,

    input logic dec_valid_i,
    input logic dec_pop_i,
    input logic dec_hit_i,
    input ftq_idx_t dec_idx_i,

    input logic stream_valid_i,
    input logic stream_write_i,
    input logic [UOPQ_IN_W-1:0] stream_uop_v_i,
    input uop_t [UOPQ_IN_W-1:0] stream_uop_i,
    input ftq_idx_t stream_idx_i,
    input logic stream_block_end_i,
    input logic [STREAM_DEPTH-1:0] out_valid_i,
    input ftq_idx_t [STREAM_DEPTH-1:0] out_idx_i,
    input logic [STREAM_DEPTH-1:0][1:0][SET_W-1:0] out_set_i,
    input logic [STREAM_DEPTH-1:0][1:0][WAYS-1:0] out_ways_i,

    input logic decide_i,
    input logic decide_hit_i,
    input ftq_idx_t decide_idx_i,
    input logic load_i,
    input ftq_idx_t load_idx_i,
    input logic [1:0][SET_W-1:0] load_set_i,
    input logic [1:0][WAYS-1:0] load_ways_i,
    input logic [1:0][WAYS-1:0][DATA_ROW_W-1:0] cap_row_i,
    input logic [1:0][WAYS-1:0] capture_i,
    input logic stream_waiting_i,
    input logic stream_head_done_i,
    input logic [STREAM_DEPTH_W-1:0] stream_rd_i,
    input vaddr_t stream_start_i,
    input uoc_pick_t [BLOCK_UOPS-1:0] stream_pick_i,
    input logic stream_group_i,
    input logic [STREAM_W-1:0][1:0][WAYS-1:0][LINE_UOPS-1:0] stream_take_i,

    input logic ev_miss_i,

    input logic [SETS-1:0][WAYS-1:0] tag_valid_i,
    input uoc_tag_t [SETS-1:0][WAYS-1:0] tag_i,

    input logic t2_valid_i,
    input vaddr_t t2_start_i,
    input logic [1:0][IC_WAY_W-1:0] t2_line_way_i,
    input logic [1:0][SET_W-1:0] t2_set_i,
    input logic [1:0][WAYS-1:0] t2_use_i,
    input uoc_tag_t [1:0][WAYS-1:0] t2_tag_i,

    input logic [2:0] dq_count_i,
    input logic [2:0] pq_count_i,
    input logic brec_push_i,
    input logic [3:0] brec_count_i,

    input logic [1:0][WAYS-1:0] rd_en_i,
    input logic wr_valid_i,
    input logic [SET_W-1:0] wr_set_i,
    input logic [SLOT_W-1:0] wr_way_i,
    input logic [IC_WAY_W-1:0] wr_way_a_i,
    input logic wr_has_b_i,
    input logic [IC_WAY_W-1:0] wr_way_b_i,

    input logic fill_rd_i,
    input logic [SET_W-1:0] fill_rd_set_i,
    input logic [SLOT_W-1:0] fill_rd_way_i,
    input logic fill_i,
    input logic [IC_WAY_W-1:0] fill_old_way_a_i
);

  localparam int unsigned IDS = 64;

  // line reports of the last cycle
  logic report_q;
  logic report_all_q;
  logic [IC_SET_W-1:0] report_set_q;
  logic [IC_WAY_W-1:0] report_way_q;
  logic fence_q;

  always_ff @(posedge clk_i) begin
    report_q <= !rst_i && inval_valid_i;
    report_all_q <= inval_all_i;
    report_set_q <= inval_set_i;
    report_way_q <= inval_way_i;
    fence_q <= !rst_i && redirect_valid_i && (redirect_cause_i == CAUSE_FENCE_I);
  end

  // inclusion: after a report no valid line names the reported I-cache line
  logic named_after_report;
  logic valid_after_fence;

  always_comb begin
    named_after_report = 1'b0;
    valid_after_fence  = 1'b0;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        logic [IC_SET_W-1:0] line_set;
        line_set = {tag_i[s][w].vtag[2:0], 3'(s >> 1)};
        if (tag_valid_i[s][w] && report_q && !report_all_q &&
            (((line_set == report_set_q) && (tag_i[s][w].way_a == report_way_q)) ||
             (tag_i[s][w].has_b && ((line_set + IC_SET_W'(1)) == report_set_q) &&
              (tag_i[s][w].way_b == report_way_q)))) begin
          named_after_report = 1'b1;
        end
        if (tag_valid_i[s][w] && ((report_q && report_all_q) || fence_q)) valid_after_fence = 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (rst_i) !named_after_report)
  else $error("nfe_uoc: a valid window names an I-cache line reported last cycle");

  assert property (@(posedge clk_i) disable iff (rst_i) !valid_after_fence)
  else $error("nfe_uoc: a window is valid after FENCE.I or an invalidate-all report");

  // inclusion: a hit never names a line reported since its lookup
  logic [IDS-1:0] gone_q;
  logic [IDS-1:0][IC_SET_W-1:0] line_set_q;
  logic [IDS-1:0][1:0][IC_WAY_W-1:0] line_way_q;
  logic [IDS-1:0] cross_q;

  function automatic logic reported(logic [IC_SET_W-1:0] set, logic crosses,
                                    logic [1:0][IC_WAY_W-1:0] way);
    return inval_valid_i && (inval_all_i || ((inval_set_i == set) && (inval_way_i == way[0])) ||
        (crosses && (inval_set_i == (set + IC_SET_W'(1))) && (inval_way_i == way[1])));
  endfunction

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < IDS; i++) begin
      if (lookup_valid_i && (lookup_idx_i == ftq_idx_t'(i))) begin
        gone_q[i] <= reported(lookup_start_i[11:6], lookup_cross_i, lookup_way_i);
        line_set_q[i] <= lookup_start_i[11:6];
        line_way_q[i] <= lookup_way_i;
        cross_q[i] <= lookup_cross_i;
      end else if (reported(line_set_q[i], cross_q[i], line_way_q[i])) begin
        gone_q[i] <= 1'b1;
      end
    end
  end

  logic pop;

  // a block can be decided in the cycle of its lookup
  logic decide_gone;

  always_comb begin
    if (lookup_valid_i && (lookup_idx_i == decide_idx_i)) begin
      decide_gone = reported(lookup_start_i[11:6], lookup_cross_i, lookup_way_i);
    end else begin
      decide_gone = gone_q[decide_idx_i] ||
          reported(line_set_q[decide_idx_i], cross_q[decide_idx_i], line_way_q[decide_idx_i]);
    end
  end

  assert property (@(posedge clk_i) disable iff (rst_i) decide_i && decide_hit_i |-> !decide_gone)
  else $error("nfe_uoc: hit on a block whose I-cache line was reported since its lookup");

  // align takes a decision that was registered in an earlier cycle, unchanged
  logic [IDS-1:0] decided_q;
  logic [IDS-1:0] decided_hit_q;

  always_ff @(posedge clk_i) begin
    if (rst_i || redirect_valid_i) begin
      decided_q <= '0;
    end else begin
      if (pop) decided_q[dec_idx_i] <= 1'b0;
      if (decide_i) begin
        decided_q[decide_idx_i] <= 1'b1;
        decided_hit_q[decide_idx_i] <= decide_hit_i;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (rst_i)
      dec_valid_i |-> decided_q[dec_idx_i] && (decided_hit_q[dec_idx_i] == dec_hit_i))
  else $error("nfe_uoc: align reads a decision for block %0d that was not registered before", dec_idx_i);

  // a matching window names the lines that the block's own I-cache read found
  logic way_mismatch;

  always_comb begin
    way_mismatch = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      if (t2_use_i[0][w] && (t2_tag_i[0][w].way_a != t2_line_way_i[0])) way_mismatch = 1'b1;
      if (t2_use_i[1][w] &&
          (t2_tag_i[1][w].way_a != (t2_start_i[5] ? t2_line_way_i[1] : t2_line_way_i[0]))) begin
        way_mismatch = 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (rst_i) t2_valid_i |-> !way_mismatch)
  else $error("nfe_uoc: a matching window names another I-cache way than the block's lookup");

  // a line written in the cycle of its lookup read the metadata row from before the write, so the
  // coverage stage must not use it
  logic wr_valid_q;
  logic [SET_W-1:0] wr_set_q;
  logic [SLOT_W-1:0] wr_way_q;
  logic stale_use;

  always_ff @(posedge clk_i) begin
    wr_valid_q <= !rst_i && wr_valid_i && lookup_read_i;
    wr_set_q <= wr_set_i;
    wr_way_q <= wr_way_i;
  end

  always_comb begin
    stale_use = 1'b0;
    for (int w = 0; w < 2; w++) begin
      for (int way = 0; way < WAYS; way++) begin
        if (wr_valid_q && (t2_set_i[w] == wr_set_q) && (SLOT_W'(way) == wr_way_q) &&
            t2_use_i[w][way]) begin
          stale_use = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (rst_i) t2_valid_i |-> !stale_use)
  else $error("nfe_uoc: the coverage stage uses a line written in the cycle of its lookup");

  // decisions in lookup order
  ftq_idx_t order_q[$];

  assign pop = dec_valid_i && dec_pop_i;

  always_ff @(posedge clk_i) begin
    if (rst_i || redirect_valid_i) begin
      order_q.delete();
    end else begin
      if (pop) begin
        assert (order_q.size() > 0 && order_q[0] == dec_idx_i)
        else $error("nfe_uoc: decision for block %0d out of lookup order", dec_idx_i);
        if (order_q.size() > 0) void'(order_q.pop_front());
      end
      if (lookup_valid_i) order_q.push_back(lookup_idx_i);
    end
  end

  // no stream write without a hit decision; a predecode correction keeps the hits that the stream
  // stage still holds after it
  logic [IDS-1:0] open_q;
  logic correction_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      open_q <= '0;
      correction_q <= 1'b0;
    end else begin
      correction_q <= redirect_valid_i && !redirect_flush_all_i;
      if (redirect_valid_i && redirect_flush_all_i) begin
        open_q <= '0;
      end else if (correction_q) begin
        for (int i = 0; i < IDS; i++) begin
          logic kept;
          kept = 1'b0;
          for (int e = 0; e < STREAM_DEPTH; e++) begin
            if (out_valid_i[e] && (out_idx_i[e] == ftq_idx_t'(i))) kept = 1'b1;
          end
          if (!kept) open_q[i] <= 1'b0;
        end
      end else begin
        if (load_i && !redirect_valid_i) open_q[load_idx_i] <= 1'b1;
        if (stream_write_i && stream_block_end_i) open_q[stream_idx_i] <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (rst_i)
      stream_valid_i && !redirect_valid_i && !correction_q |->
      open_q[stream_idx_i] || (load_i && (load_idx_i == stream_idx_i)))
  else $error("nfe_uoc: stream write of block %0d without a hit decision", stream_idx_i);

  // the one-hot selects and the places in the page, registered in the cycle before for the head
  // or in the decision for a new hit, follow the picks of the group that the stream stage presents
  logic [STREAM_W-1:0][1:0][WAYS-1:0][LINE_UOPS-1:0] take_expected;
  logic [STREAM_W-1:0] place_wrong;

  always_comb begin
    take_expected = '0;
    place_wrong   = '0;
    for (int lane = 0; lane < STREAM_W; lane++) begin
      uoc_pick_t pick;
      logic borrow;
      logic [OFF_W-1:0] offset;
      logic [PAGE_OFF_W-1:OFF_W+1] upper;
      pick = stream_pick_i[{stream_group_i, 3'(lane)}];
      take_expected[lane][stream_start_i[5]^pick.parcel[4]][pick.way][pick.slot] = 1'b1;
      {borrow, offset} = {1'b0, pick.parcel[OFF_W-1:0]} - {1'b0, stream_start_i[OFF_W:1]};
      upper = stream_start_i[PAGE_OFF_W-1:OFF_W+1] + (PAGE_OFF_W - OFF_W - 1)'(borrow);
      if (stream_uop_v_i[lane] &&
          ((stream_uop_i[lane].pc != {stream_start_i[VA_W-1:PAGE_OFF_W], upper,
                                      pick.parcel[OFF_W-1:0], stream_start_i[0]}) ||
           (stream_uop_i[lane].offset != offset))) begin
        place_wrong[lane] = 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (rst_i)
      stream_valid_i |-> (stream_take_i == take_expected))
  else $error("nfe_uoc: stream lane selects differ from the picks of block %0d", stream_idx_i);

  assert property (@(posedge clk_i) disable iff (rst_i) stream_valid_i |-> (place_wrong == '0))
  else $error("nfe_uoc: stream lane pc or offset differ from the picks of block %0d", stream_idx_i);

  // stream lanes packed from lane 0, at least one micro-op per write
  assert property (@(posedge clk_i) disable iff (rst_i)
      stream_valid_i |-> (stream_uop_v_i != '0) && ((stream_uop_v_i & (stream_uop_v_i + 1'b1)) == '0))
  else $error("nfe_uoc: stream lanes not packed");

  assert property (@(posedge clk_i) disable iff (rst_i) !$isunknown(stream_valid_i));
  assert property (@(posedge clk_i) disable iff (rst_i) !$isunknown(dec_valid_i));

  // a streamed write waits for the queue unchanged
  assert property (@(posedge clk_i) disable iff (rst_i)
      stream_valid_i && !stream_write_i && !redirect_valid_i |=> stream_valid_i || redirect_valid_i)
  else $error("nfe_uoc: stream write withdrawn");

  assert property (@(posedge clk_i) disable iff (rst_i) ev_miss_i == (pop && !dec_hit_i));

  // queues never overflow
  assert property (@(posedge clk_i) disable iff (rst_i) dq_count_i <= 3'd4)
  else $error("nfe_uoc: decision queue overflow");
  assert property (@(posedge clk_i) disable iff (rst_i) pq_count_i <= 3'd4)
  else $error("nfe_uoc: pending block queue overflow");
  assert property (@(posedge clk_i) disable iff (rst_i) brec_count_i <= 4'd8)
  else $error("nfe_uoc: build record queue overflow");
  cover property (@(posedge clk_i) disable iff (rst_i) brec_push_i && brec_count_i == 4'd8);

  // a data macro is never read and written in one cycle
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar way = 0; way < WAYS; way++) begin : g_way
      assert property (@(posedge clk_i) disable iff (rst_i)
          !(rd_en_i[bank][way] && wr_valid_i && (wr_set_i[0] == bank[0]) &&
            (wr_way_i == SLOT_W'(way))))
      else $error("nfe_uoc: read and write of one data macro");

      assert property (@(posedge clk_i) disable iff (rst_i)
          !(fill_rd_i && (fill_rd_set_i[0] == bank[0]) && (fill_rd_way_i == SLOT_W'(way)) &&
            (rd_en_i[bank][way] || (wr_valid_i && (wr_set_i[0] == bank[0]) &&
                                    (wr_way_i == SLOT_W'(way))))))
      else $error("nfe_uoc: build read of a data macro that a lookup reads or a line write takes");
    end
  end

  // every hit in the stream stage finds the rows of its lines in their capture registers, so no
  // capture replaced a register that a waiting hit holds
  function automatic logic rows_captured(logic [1:0][SET_W-1:0] set, logic [1:0][WAYS-1:0] ways);
    for (int w = 0; w < 2; w++) begin
      for (int way = 0; way < WAYS; way++) begin
        if (ways[w][way] && (cap_row_i[set[w][0]][way] != DATA_ROW_W'(set[w][SET_W-1:1]))) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  logic stream_rows_ok;

  always_comb begin
    stream_rows_ok = !load_i || rows_captured(load_set_i, load_ways_i);
    for (int e = 0; e < STREAM_DEPTH; e++) begin
      if (out_valid_i[e] && !rows_captured(out_set_i[e], out_ways_i[e])) stream_rows_ok = 1'b0;
    end
  end

  assert property (@(posedge clk_i) disable iff (rst_i) stream_rows_ok)
  else $error("nfe_uoc: a hit in the stream stage lost a line from its capture register");

  // the row check above misses a reload of the same row, which would replace micro-ops that a
  // waiting hit has checked for parity. Only the hit whose last group the queue takes frees its
  // registers in that cycle
  logic [1:0][WAYS-1:0] stream_holds;

  always_comb begin
    stream_holds = '0;
    if (load_i && !(!stream_waiting_i && stream_head_done_i)) begin
      for (int w = 0; w < 2; w++) stream_holds[load_set_i[w][0]] |= load_ways_i[w];
    end
    for (int e = 0; e < STREAM_DEPTH; e++) begin
      if (out_valid_i[e] &&
          !(stream_waiting_i && stream_head_done_i && (stream_rd_i == STREAM_DEPTH_W'(e)))) begin
        for (int w = 0; w < 2; w++) stream_holds[out_set_i[e][w][0]] |= out_ways_i[e][w];
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (rst_i) (capture_i & stream_holds) == '0)
  else $error("nfe_uoc: a capture loaded a register that a hit in the stream stage holds");

  // a filled line is rewritten in place from the read two cycles before, and its bytes stay in
  // the I-cache line that its tag already names
  assert property (@(posedge clk_i) disable iff (rst_i)
      fill_i |-> $past(fill_rd_i, 2) && (wr_way_i == $past(fill_rd_way_i, 2)) &&
      (wr_set_i == $past(fill_rd_set_i, 2)) && (wr_way_a_i == fill_old_way_a_i))
  else $error("nfe_uoc: line fill without the read of its line");

  // the second I-cache way of a line is zero unless the line holds bytes of that line, so that no
  // stale way from another tag reaches a written one
  assert property (@(posedge clk_i) disable iff (rst_i)
      (wr_valid_i && !wr_has_b_i) |-> (wr_way_b_i == '0))
  else $error("nfe_uoc: line written with a second I-cache way but no bytes in that line");

endmodule

bind nfe_uoc nfe_uoc_chk #(
    .SETS(UOC_SETS),
    .WAYS(WAYS)
) u_uoc_chk (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .redirect_valid_i(redirect.valid),
    .redirect_flush_all_i(redirect.flush_all),
    .redirect_cause_i(redirect.cause),
    .inval_valid_i(inval.valid),
    .inval_all_i(inval.all),
    .inval_set_i(inval.set),
    .inval_way_i(inval.way),
    .lookup_read_i(lookup.read),
    .lookup_valid_i(lookup.valid),
    .lookup_idx_i(lookup.ftq_idx),
    .lookup_start_i(lookup.start),
    .lookup_cross_i(lookup.line_cross),
    .lookup_way_i(lookup.line_way),
    .dec_valid_i(align.dec_valid),
    .dec_pop_i(align.dec_pop),
    .dec_hit_i(align.dec_hit),
    .dec_idx_i(align.dec_ftq_idx),
    .stream_valid_i(stream.held),
    .stream_write_i(stream.valid),
    .stream_uop_v_i(stream.uop_v),
    .stream_uop_i(stream.uop),
    .stream_idx_i(stream.ftq_idx),
    .stream_block_end_i(stream.block_end),
    .out_valid_i(out_valid),
    .out_idx_i(out_idx),
    .out_set_i(out_set),
    .out_ways_i(out_ways),
    .decide_i(u_decide.decide),
    .decide_hit_i(u_decide.decide_hit),
    .decide_idx_i(u_decide.cand.ftq_idx),
    .load_i(load),
    .load_idx_i(load_idx),
    .load_set_i(load_set),
    .load_ways_i(load_ways),
    .cap_row_i(u_decide.cap_row_q),
    .capture_i(capture),
    .stream_waiting_i(u_stream.waiting),
    .stream_head_done_i(u_stream.head_done),
    .stream_rd_i(u_stream.rd_q),
    .stream_start_i(u_stream.cur.start),
    .stream_pick_i(u_stream.cur.pick),
    .stream_group_i(u_stream.cur_group),
    .stream_take_i(u_stream.take),
    .ev_miss_i(ev_miss_o),
    .tag_valid_i(tag_valid),
    .tag_i(tag_state),
    .t2_valid_i(u_decide.t2_live),
    .t2_start_i(u_decide.t2_start_q),
    .t2_line_way_i(lookup.line_way),
    .t2_set_i(u_decide.t2_set_q),
    .t2_use_i(u_decide.t2_use),
    .t2_tag_i(u_decide.t2_tag_q),
    .dq_count_i(u_decide.dq_count_q),
    .pq_count_i(u_decide.pq_count_q),
    .brec_push_i(u_build.brec_push_i),
    .brec_count_i(u_build.rec_count_q),
    .rd_en_i(rd_en),
    .wr_valid_i(wr_valid),
    .wr_set_i(wr_set),
    .wr_way_i(wr_way),
    .wr_way_a_i(wr_tag.way_a),
    .wr_has_b_i(wr_tag.has_b),
    .wr_way_b_i(wr_tag.way_b),
    .fill_rd_i(fill_rd),
    .fill_rd_set_i(fill_rd_set),
    .fill_rd_way_i(fill_rd_way),
    .fill_i(u_build.fill),
    .fill_old_way_a_i(u_build.last_tag.way_a)
);
