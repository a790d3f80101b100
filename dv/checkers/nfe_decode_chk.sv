module nfe_decode_chk
  import nfe_pkg::*;
  import nfe_isa_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    input logic flush_i,
    input logic valid_i,
    input logic ready_i,
    input logic [UOPQ_IN_W-1:0] uop_v_i,
    input uop_t [UOPQ_IN_W-1:0] uop_i,
    input ftq_idx_t ftq_idx_i,
    input logic block_end_i,
    input logic merge_tail_i,
    input logic merge_body_i,
    input logic [3:0] carry_count_i,
    input logic [3:0] tail_count_i,
    input logic [3:0] body_count_i,
    input logic inst_ready_i,
    input logic skid_valid_i,
    input logic skid_empty_i,
    input logic stage_valid_i,
    input logic stage_first_addi_i,
    input uop_t stage_first_uop_i,
    input logic hold_valid_i,
    input uop_t hold_uop_i,
    input logic [51:0] hold_lower_i,
    input logic fuse_lead_i,
    input logic carry_valid_i,
    input ftq_idx_t carry_idx_i,
    input logic [UOPQ_IN_W-1:0] carry_shift_i,
    input logic carry_same_body_i,
    input logic carry_same_tail_i,
    input ftq_idx_t stage_idx_i
);

  localparam int unsigned SPAN_W = OFF_W + 2;

  logic [UOPQ_IN_W-1:0] lane_ok;
  logic [UOPQ_IN_W-1:0] order_ok;
  logic [UOPQ_IN_W-1:0] top_lane;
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
    for (int lane = 0; lane < UOPQ_IN_W; lane++) begin
      top_lane[lane] = uop_v_i[lane] && ((lane == UOPQ_IN_W - 1) || !uop_v_i[lane+1]);
      lane_ok[lane]  = 1'b1;
      if (lane > 0 && uop_v_i[lane] && !uop_v_i[lane-1]) lane_ok[lane] = 1'b0;
      if (uop_v_i[lane]) begin
        if (uop_i[lane].ftq_idx != ftq_idx_i) lane_ok[lane] = 1'b0;
        if (uop_i[lane].last && !(top_lane[lane] && block_end_i)) lane_ok[lane] = 1'b0;
        if (top_lane[lane] && block_end_i && !uop_i[lane].last) lane_ok[lane] = 1'b0;
        if (uop_i[lane].fault && (uop_i[lane].fu != FU_FAULT || uop_i[lane].rd_v ||
                                  uop_i[lane].rs1_v || uop_i[lane].rs2_v || uop_i[lane].rs3_v ||
                                  uop_i[lane].imm != '0 || uop_i[lane].einstr != '0))
          lane_ok[lane] = 1'b0;
        if (uop_i[lane].fused && (uop_i[lane].rvc || uop_i[lane].instr2 == '0))
          lane_ok[lane] = 1'b0;
        if (!uop_i[lane].last && (uop_i[lane].pred_taken || (uop_i[lane].pred_target != '0)))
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
    for (int lane = 0; lane < UOPQ_IN_W; lane++) begin
      order_ok[lane] = 1'b1;
      if (uop_v_i[lane]) begin
        if (run_valid && !run_last) begin
          order_ok[lane] = (uop_i[lane].ftq_idx == run_idx) &&
              (SPAN_W'(uop_i[lane].offset) == run_next);
        end else begin
          order_ok[lane] = (uop_i[lane].offset <= OFF_W'(1));
        end
        run_valid = 1'b1;
        run_last = uop_i[lane].last;
        run_idx = uop_i[lane].ftq_idx;
        run_next = SPAN_W'(uop_i[lane].offset) +
            (uop_i[lane].fused ? SPAN_W'(4) : uop_i[lane].rvc ? SPAN_W'(1) : SPAN_W'(2));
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
  else $error("decode lane rule broken, lanes %b ok %b", uop_v_i, lane_ok);
  assert property (@(posedge clk_i) disable iff (rst_i) valid_i |-> &order_ok)
  else $error("decode offsets not contiguous, lanes %b ok %b", uop_v_i, order_ok);
  assert property (@(posedge clk_i) disable iff (rst_i) valid_i |-> (uop_v_i != '0) || block_end_i);
  assert property (@(posedge clk_i) disable iff (rst_i) !$isunknown(valid_i));

  // a write is held until the queue takes it
  assert property (@(posedge clk_i) disable iff (rst_i)
      valid_i && !ready_i && !flush_i |=> flush_i || (valid_i && $stable(
      uop_v_i
  ) && $stable(
      uop_i
  ) && $stable(
      ftq_idx_i
  ) && $stable(
      block_end_i
  )));

  // the writes of one block are not interleaved with another block
  logic open_q;
  ftq_idx_t open_idx_q;

  always_ff @(posedge clk_i) begin
    if (rst_i || flush_i) begin
      open_q <= 1'b0;
    end else if (valid_i && ready_i) begin
      open_q <= !block_end_i;
      open_idx_q <= ftq_idx_i;
    end
  end

  a_block_contiguous :
  assert property (@(posedge clk_i) disable iff (rst_i)
      valid_i && open_q && !flush_i |-> ftq_idx_i == open_idx_q);

  // the ready to nfe_align is the skid flop alone
  a_ready_from_skid :
  assert property (@(posedge clk_i) disable iff (rst_i) inst_ready_i == !skid_valid_i);

  a_skid_copy :
  assert property (@(posedge clk_i) disable iff (rst_i) skid_empty_i == !skid_valid_i);

  // a straddler and the older micro-ops of its block fit one write
  a_merge_fits :
  assert property (@(posedge clk_i) disable iff (rst_i)
      valid_i && (merge_tail_i || merge_body_i) |->
      carry_count_i + (merge_tail_i ? tail_count_i : body_count_i) <= 4'(UOPQ_IN_W));

  // the held lane is a plain LUI or AUIPC, which the second stage fuses without looking again
  a_hold_upper :
  assert property (@(posedge clk_i) disable iff (rst_i)
      hold_valid_i |-> !hold_uop_i.fault && !hold_uop_i.rvc && !hold_uop_i.fused &&
      (hold_uop_i.instr[6:0] inside {OPC_LUI, OPC_AUIPC}) && (hold_uop_i.instr[11:7] != '0) &&
      (hold_uop_i.imm[11:0] == '0) && (hold_lower_i == hold_uop_i.imm[63:12] - 52'd1));

  // the registered fusion of lane 0 agrees with the registers it was found for
  a_fuse_lead :
  assert property (@(posedge clk_i) disable iff (rst_i)
      fuse_lead_i == (hold_valid_i && stage_valid_i && stage_first_addi_i &&
      (stage_first_uop_i.instr[11:7] == hold_uop_i.instr[11:7])));

  a_first_addi :
  assert property (@(posedge clk_i) disable iff (rst_i)
      stage_valid_i && stage_first_addi_i |-> !stage_first_uop_i.fault && !stage_first_uop_i.rvc &&
      (stage_first_uop_i.instr[6:0] == OPC_OP_IMM) && (stage_first_uop_i.instr[14:12] == 3'b000) &&
      (stage_first_uop_i.instr[19:15] == stage_first_uop_i.instr[11:7]));

  // the registered shift and block compares of the merge agree with the registers they were
  // found for
  a_carry_shift :
  assert property (@(posedge clk_i) disable iff (rst_i)
      carry_shift_i == (UOPQ_IN_W'(1) << (carry_valid_i ? carry_count_i : 4'd0)));

  a_carry_same :
  assert property (@(posedge clk_i) disable iff (rst_i)
      (carry_same_body_i == (carry_idx_i == stage_idx_i)) &&
      (carry_same_tail_i == (carry_idx_i == stage_first_uop_i.ftq_idx)));

  for (genvar lane = 0; lane < UOPQ_IN_W; lane++) begin : g_known
    assert property (@(posedge clk_i) disable iff (rst_i) valid_i && uop_v_i[lane] |-> !$isunknown(
        uop_i[lane]
    ));
  end

endmodule

bind nfe_decode nfe_decode_chk u_decode_chk (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .flush_i(flush_all),
    .valid_i(uop.valid),
    .ready_i(uop.ready),
    .uop_v_i(uop.uop_v),
    .uop_i(uop.uop),
    .ftq_idx_i(uop.ftq_idx),
    .block_end_i(uop.block_end),
    .merge_tail_i(merge_tail),
    .merge_body_i(merge_body),
    .carry_count_i(4'(carry_q.count)),
    .tail_count_i(4'(tail_count)),
    .body_count_i(4'(body_count)),
    .inst_ready_i(inst.ready),
    .skid_valid_i(skid_valid_q),
    .skid_empty_i(skid_empty_q),
    .stage_valid_i(stage_valid_q),
    .stage_first_addi_i(stage_first_addi_q),
    .stage_first_uop_i(stage_uop_q[0]),
    .hold_valid_i(hold_valid_q),
    .hold_uop_i(hold_uop_q),
    .hold_lower_i(hold_lower_q),
    .fuse_lead_i(fuse_lead_q),
    .carry_valid_i(carry_q.valid),
    .carry_idx_i(carry_q.ftq_idx),
    .carry_shift_i(carry_shift_q),
    .carry_same_body_i(carry_same_body_q),
    .carry_same_tail_i(carry_same_tail_q),
    .stage_idx_i(stage_idx_q)
);
