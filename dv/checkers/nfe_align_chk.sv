module nfe_align_chk
  import nfe_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    input logic flush_i,
    input logic valid_i,
    input logic ready_i,
    input logic [DECODE_W-1:0] inst_v_i,
    input inst_t [DECODE_W-1:0] inst_i,
    input ftq_idx_t ftq_idx_i,
    input logic block_end_i,
    input logic tail_i,
    input logic blk_valid_i,
    input logic blk_ready_i,
    input ftq_idx_t blk_ftq_idx_i,
    input logic correction_valid_i,
    input logic redirect_i,
    input logic dec_valid_i,
    input ftq_idx_t dec_ftq_idx_i,
    input logic dec_hit_i,
    input logic dec_skip_i,
    input logic dec_pop_i,
    input logic dec_fix_i,
    input logic str_valid_i,
    input ftq_idx_t str_ftq_idx_i,
    input logic part_valid_i,
    input logic paired_i,
    input logic load_group_i,
    input ftq_idx_t group_idx_i,
    input logic lookup_valid_i,
    input logic [2:0] pred_count_i,
    input logic bypass_i,
    input logic [15:0] next_parcel_i,
    input logic [15:0] blk_parcel_i,
    input logic blk_fault_i,
    input logic [OFF_W-1:0] blk_fault_off_i,
    input logic [DECODE_W-1:0] group_v_i
);

  localparam int unsigned SPAN_W = OFF_W + 2;
  localparam int unsigned PRED_DEPTH = 4;

  logic [DECODE_W-1:0] lane_ok;
  logic [DECODE_W-1:0] order_ok;
  logic [DECODE_W-1:0] top_lane;
  logic run_valid_q;
  logic run_last_q;
  ftq_idx_t run_idx_q;
  logic [SPAN_W-1:0] run_next_q;
  logic run_valid;
  logic run_last;
  ftq_idx_t run_idx;
  logic [SPAN_W-1:0] run_next;

  // lane rules
  always_comb begin
    for (int lane = 0; lane < DECODE_W; lane++) begin
      top_lane[lane] = inst_v_i[lane] && ((lane == DECODE_W - 1) || !inst_v_i[lane+1]);
      lane_ok[lane]  = 1'b1;
      if (lane > 0 && inst_v_i[lane] && !inst_v_i[lane-1]) lane_ok[lane] = 1'b0;
      if (inst_v_i[lane] && tail_i && (lane == 0)) begin
        // the straddler ends the block before the rest of the group
        if (!inst_i[lane].last || (inst_i[lane].ftq_idx == ftq_idx_i)) lane_ok[lane] = 1'b0;
      end else if (inst_v_i[lane]) begin
        if (inst_i[lane].ftq_idx != ftq_idx_i) lane_ok[lane] = 1'b0;
        if (inst_i[lane].last && !(top_lane[lane] && block_end_i)) lane_ok[lane] = 1'b0;
        if (top_lane[lane] && block_end_i && !inst_i[lane].last) lane_ok[lane] = 1'b0;
        if (!inst_i[lane].last && (inst_i[lane].pred_taken || (inst_i[lane].pred_target != '0)))
          lane_ok[lane] = 1'b0;
      end
    end
  end

  // offsets run on without a gap inside a block
  always_comb begin
    run_valid = run_valid_q;
    run_last  = run_last_q;
    run_idx   = run_idx_q;
    run_next  = run_next_q;
    for (int lane = 0; lane < DECODE_W; lane++) begin
      order_ok[lane] = 1'b1;
      if (inst_v_i[lane]) begin
        if (run_valid && !run_last) begin
          order_ok[lane] = (inst_i[lane].ftq_idx == run_idx) &&
              (SPAN_W'(inst_i[lane].offset) == run_next);
        end else begin
          order_ok[lane] = (inst_i[lane].offset <= OFF_W'(1));
        end
        run_valid = 1'b1;
        run_last  = inst_i[lane].last;
        run_idx   = inst_i[lane].ftq_idx;
        run_next  = SPAN_W'(inst_i[lane].offset) + (inst_i[lane].rvc ? SPAN_W'(1) : SPAN_W'(2));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || flush_i) begin
      run_valid_q <= 1'b0;
      run_last_q  <= 1'b0;
      run_idx_q   <= '0;
      run_next_q  <= '0;
    end else if (valid_i && ready_i) begin
      run_valid_q <= run_valid;
      run_last_q  <= run_last;
      run_idx_q   <= run_idx;
      run_next_q  <= run_next;
    end
  end

  assert property (@(posedge clk_i) disable iff (rst_i) valid_i |-> &lane_ok)
  else $error("align lane rule broken, lanes %b ok %b", inst_v_i, lane_ok);
  assert property (@(posedge clk_i) disable iff (rst_i) valid_i |-> &order_ok)
  else $error("align offsets not contiguous, lanes %b ok %b", inst_v_i, order_ok);
  assert property (@(posedge clk_i) disable iff (rst_i) valid_i |-> (inst_v_i != '0) || block_end_i);
  a_tail_in_lane0 :
  assert property (@(posedge clk_i) disable iff (rst_i) valid_i && tail_i |-> inst_v_i[0]);

  // a group is held until decode takes it
  assert property (@(posedge clk_i) disable iff (rst_i)
      valid_i && !ready_i && !flush_i |=> valid_i && $stable(
      inst_v_i
  ) && $stable(
      inst_i
  ) && $stable(
      ftq_idx_i
  ) && $stable(
      block_end_i
  ) && $stable(
      tail_i
  ));

  for (genvar lane = 0; lane < DECODE_W; lane++) begin : g_known
    assert property (@(posedge clk_i) disable iff (rst_i) valid_i && inst_v_i[lane] |-> !$isunknown(
        inst_i[lane]
    ));
  end

  assert property (@(posedge clk_i) disable iff (rst_i) !$isunknown(
      {valid_i, blk_ready_i, correction_valid_i, dec_pop_i, str_valid_i}
  ));
  assert property (@(posedge clk_i) disable iff (rst_i) blk_valid_i |-> !$isunknown(blk_ready_i));

  // decision handshake: a block and its decision leave together
  logic decoding_q;

  always_ff @(posedge clk_i) begin
    if (rst_i || redirect_i || dec_pop_i) begin
      decoding_q <= 1'b0;
    end else if (load_group_i && paired_i && !dec_hit_i) begin
      decoding_q <= 1'b1;
    end
  end

  a_pop_with_block :
  assert property (@(posedge clk_i) disable iff (rst_i) dec_pop_i == (blk_valid_i && blk_ready_i));
  // align holds every block while it waits for a correction, and the micro-op cache holds the
  // build records of younger blocks meanwhile
  a_no_pop_while_fixing :
  assert property (@(posedge clk_i) disable iff (rst_i) dec_fix_i |-> !dec_pop_i);
  a_pop_matching_decision :
  assert property (@(posedge clk_i) disable iff (rst_i)
      dec_pop_i |-> dec_valid_i && (dec_ftq_idx_i == blk_ftq_idx_i));
  a_skip_without_partial :
  assert property (@(posedge clk_i) disable iff (rst_i) paired_i && dec_skip_i |-> !part_valid_i);

  // a hit block delivers nothing of its own, at most the straddler of the block before it
  a_hit_no_group :
  assert property (@(posedge clk_i) disable iff (rst_i)
      dec_pop_i && dec_hit_i && !part_valid_i |-> !load_group_i);
  a_hit_no_own_uop :
  assert property (@(posedge clk_i) disable iff (rst_i)
      dec_pop_i && dec_hit_i && load_group_i |-> group_idx_i != blk_ftq_idx_i);

  // without its decision a block gives only its first parcel, to the straddler before it
  a_undecided_straddler_only :
  assert property (@(posedge clk_i) disable iff (rst_i)
      load_group_i && !paired_i |-> part_valid_i && (group_idx_i != blk_ftq_idx_i) && !dec_pop_i);

  // a block that align has begun to decode never turns into a hit
  a_no_hit_after_groups :
  assert property (@(posedge clk_i) disable iff (rst_i) paired_i && decoding_q |-> !dec_hit_i);

  // the straddle report of a decoded block comes once, no later than its pop
  logic reported_q;

  always_ff @(posedge clk_i) begin
    if (rst_i || redirect_i || dec_pop_i) begin
      reported_q <= 1'b0;
    end else if (str_valid_i) begin
      reported_q <= 1'b1;
    end
  end

  a_str_once :
  assert property (@(posedge clk_i) disable iff (rst_i) str_valid_i |-> !reported_q && !dec_hit_i);
  a_str_by_pop :
  assert property (@(posedge clk_i) disable iff (rst_i)
      dec_pop_i && !dec_hit_i |-> reported_q || str_valid_i);
  a_str_for_head :
  assert property (@(posedge clk_i) disable iff (rst_i)
      str_valid_i |-> str_ftq_idx_i == blk_ftq_idx_i);

  // a straddler completed from the tag stage goes alone, with the first parcel that the next block
  // brings, and that block has no fault on it
  logic bypassed_q;
  logic [15:0] bypassed_parcel_q;

  always_ff @(posedge clk_i) begin
    if (rst_i || redirect_i) begin
      bypassed_q <= 1'b0;
    end else if (bypass_i) begin
      bypassed_q <= 1'b1;
    end else if (blk_valid_i) begin
      bypassed_q <= 1'b0;
    end
    if (bypass_i) begin
      bypassed_parcel_q <= next_parcel_i;
    end
  end

  a_bypass_alone :
  assert property (@(posedge clk_i) disable iff (rst_i)
      bypass_i |-> load_group_i && dec_pop_i && !dec_hit_i && (group_v_i == DECODE_W'(1)) &&
      (group_idx_i == blk_ftq_idx_i));
  a_bypass_parcel :
  assert property (@(posedge clk_i) disable iff (rst_i)
      bypassed_q && blk_valid_i && !redirect_i |->
      (blk_parcel_i == bypassed_parcel_q) && !(blk_fault_i && (blk_fault_off_i == '0)));
  a_bypass_known :
  assert property (@(posedge clk_i) disable iff (rst_i) bypass_i |-> !$isunknown(next_parcel_i));

  // the prediction queue follows the I-cache output queue
  a_pred_room :
  assert property (@(posedge clk_i) disable iff (rst_i)
      lookup_valid_i && !dec_pop_i |-> pred_count_i < 3'(PRED_DEPTH));

endmodule

bind nfe_align nfe_align_chk u_align_chk (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .flush_i(flush_all),
    .valid_i(inst.valid),
    .ready_i(inst.ready),
    .inst_v_i(inst.inst_v),
    .inst_i(inst.inst),
    .ftq_idx_i(inst.ftq_idx),
    .block_end_i(inst.block_end),
    .tail_i(inst.tail),
    .blk_valid_i(blk.valid),
    .blk_ready_i(blk.ready),
    .blk_ftq_idx_i(blk.ftq_idx),
    .correction_valid_i(correction.valid),
    .redirect_i(redirect.valid),
    .dec_valid_i(uoc.dec_valid),
    .dec_ftq_idx_i(uoc.dec_ftq_idx),
    .dec_hit_i(uoc.dec_hit),
    .dec_skip_i(uoc.dec_skip),
    .dec_pop_i(uoc.dec_pop),
    .dec_fix_i(uoc.dec_fix),
    .str_valid_i(uoc.str_valid),
    .str_ftq_idx_i(uoc.str_ftq_idx),
    .part_valid_i(part_valid_q),
    .paired_i(paired),
    .load_group_i(load_group),
    .group_idx_i(group_idx),
    .lookup_valid_i(lookup.valid),
    .pred_count_i(pred_count_q),
    .bypass_i(bypass),
    .next_parcel_i(blk.next_parcel),
    .blk_parcel_i(blk.data[15:0]),
    .blk_fault_i(blk.fault),
    .blk_fault_off_i(blk.fault_off),
    .group_v_i(group_v)
);
