module nfe_decode
  import nfe_pkg::*;
  import nfe_isa_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    nfe_redirect_if.unit redirect,
    nfe_inst_if.decode inst,
    nfe_uop_wr_if.producer uop
);

  // lane 0 holds a LUI or AUIPC kept back from the previous group of its block
  localparam int unsigned LANES = DECODE_W + 1;
  localparam int unsigned POS_W = $clog2(LANES + 1);
  localparam int unsigned OUT_W = $clog2(UOPQ_IN_W + 1);

  // micro-ops of one block, packed from lane 0
  typedef struct packed {
    logic valid;
    logic [LANES-1:0] v;
    uop_t [LANES-1:0] uop;
    logic [POS_W-1:0] count;
    ftq_idx_t ftq_idx;
    logic block_end;
  } segment_t;

  uop_t [DECODE_W-1:0] slot_uop;

  logic stage_valid_q;
  logic [DECODE_W-1:0] stage_v_q;
  uop_t [DECODE_W-1:0] stage_uop_q;
  ftq_idx_t stage_idx_q;
  logic stage_end_q;
  logic stage_tail_q;
  logic hold_valid_q;
  uop_t hold_uop_q;
  logic stopped_q;
  segment_t carry_q;

  logic flush_all;
  logic [LANES-1:0] lane_v;
  logic [LANES-1:0] is_tail;
  uop_t [LANES-1:0] lane_uop;
  logic [LANES-1:0] is_upper;
  logic [LANES-1:0] is_addi;
  logic [LANES-2:0] fuse;
  logic [LANES-2:0][63:0] fused_imm;
  uop_t [LANES-1:0] merged;
  logic [LANES-1:0] fault_before;
  logic [LANES-1:0] keep;
  logic has_fault;
  logic tail_fault;
  logic body_fault;
  logic group_end;
  logic hold_next;
  logic [POS_W-1:0] last_lane;
  logic [LANES-1:0] send;
  segment_t tail_seg;
  segment_t body_seg;
  logic merge_tail;
  logic merge_body;
  logic stall;
  segment_t first_seg;
  logic [LANES-1:0] second_v;
  uop_t [LANES-1:0] second_uop;
  logic second_end;
  logic merge;
  segment_t carry_next;
  logic [UOPQ_IN_W-1:0] out_v;
  uop_t [UOPQ_IN_W-1:0] out_uop;
  logic out_valid;
  logic advance;

  function automatic segment_t pack(logic [LANES-1:0] pick, uop_t [LANES-1:0] uops);
    segment_t seg;
    logic [POS_W-1:0] position;

    seg = '0;
    position = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (pick[lane]) begin
        seg.v[position] = 1'b1;
        seg.uop[position] = uops[lane];
        position = position + POS_W'(1);
      end
    end
    seg.count = position;
    return seg;
  endfunction

  // stage 1: expand and decode
  for (genvar lane = 0; lane < DECODE_W; lane++) begin : g_slot
    nfe_decode_slot u_slot (
        .inst_i(inst.inst[lane]),
        .uop_o (slot_uop[lane])
    );
  end

  // the ready of the queue register comes from flops, so the ready path stops at stage 2
  assign flush_all = redirect.valid && redirect.flush_all;
  // an empty stage fills only while the carry register is empty or leaves, so that a waiting write
  // stays the same
  assign inst.ready = flush_all || stopped_q || (!stage_valid_q && !carry_q.valid) ||
      (uop.ready && !stall);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      stage_valid_q <= 1'b0;
      stage_v_q <= '0;
      stage_idx_q <= '0;
      stage_end_q <= 1'b0;
      stage_tail_q <= 1'b0;
    end else if (flush_all) begin
      stage_valid_q <= 1'b0;
      stage_v_q <= '0;
    end else if (inst.ready) begin
      stage_valid_q <= inst.valid && !stopped_q && !(advance && has_fault);
      stage_v_q <= inst.inst_v;
      stage_idx_q <= inst.ftq_idx;
      stage_end_q <= inst.block_end;
      stage_tail_q <= inst.tail;
    end
  end

  always_ff @(posedge clk_i) begin
    if (inst.valid && inst.ready) begin
      stage_uop_q <= slot_uop;
    end
  end

  // stage 2: fusion
  assign lane_v   = {stage_v_q & {DECODE_W{stage_valid_q}}, hold_valid_q};
  assign lane_uop = {stage_uop_q, hold_uop_q};

  // the held lane and the straddler belong to the older block of a group with a tail
  assign is_tail  = {{(LANES - 2) {1'b0}}, {2{stage_tail_q}}};

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      is_upper[lane] = lane_v[lane] && !lane_uop[lane].fault && !lane_uop[lane].rvc &&
          ((lane_uop[lane].instr[6:0] == OPC_LUI) || (lane_uop[lane].instr[6:0] == OPC_AUIPC)) &&
          (lane_uop[lane].instr[11:7] != '0);
      is_addi[lane] = lane_v[lane] && !lane_uop[lane].fault && !lane_uop[lane].rvc &&
          (lane_uop[lane].instr[6:0] == OPC_OP_IMM) && (lane_uop[lane].instr[14:12] == 3'b000);
    end
    for (int lane = 0; lane < LANES - 1; lane++) begin
      fuse[lane] = is_upper[lane] && is_addi[lane+1] && (is_tail[lane] == is_tail[lane+1]) &&
          (lane_uop[lane+1].instr[11:7] == lane_uop[lane].instr[11:7]) &&
          (lane_uop[lane+1].instr[19:15] == lane_uop[lane].instr[11:7]);
    end
  end

  for (genvar lane = 0; lane < LANES - 1; lane++) begin : g_fuse_add
    logic unused_carry;

    nfe_sklansky_add #(
        .WIDTH(64)
    ) u_imm_add (
        .a_i(lane_uop[lane].imm),
        .b_i(imm_i(lane_uop[lane+1].instr)),
        .sum_o(fused_imm[lane]),
        .carry_o(unused_carry)
    );
  end

  always_comb begin
    merged = lane_uop;
    for (int lane = 0; lane < LANES - 1; lane++) begin
      if (fuse[lane]) begin
        merged[lane].fused = 1'b1;
        merged[lane].instr2 = lane_uop[lane+1].instr;
        merged[lane].imm = fused_imm[lane];
        merged[lane].last = lane_uop[lane+1].last;
        merged[lane].pred_taken = lane_uop[lane+1].pred_taken;
        merged[lane].pred_target = lane_uop[lane+1].pred_target;
      end
    end
  end

  // a fault ends its block, and later lanes are dropped
  always_comb begin
    logic seen;

    seen = 1'b0;
    tail_fault = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      fault_before[lane] = seen;
      seen = seen || (lane_v[lane] && lane_uop[lane].fault);
      tail_fault = tail_fault || (is_tail[lane] && lane_v[lane] && lane_uop[lane].fault);
    end
    has_fault  = seen;
    body_fault = has_fault && !tail_fault;
  end

  always_comb begin
    keep[0] = lane_v[0];
    for (int lane = 1; lane < LANES; lane++) begin
      keep[lane] = lane_v[lane] && !fuse[lane-1] && !fault_before[lane];
    end
  end

  assign group_end = stage_end_q || has_fault;

  // hold a trailing LUI or AUIPC until the rest of its block arrives
  always_comb begin
    last_lane = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (keep[lane]) begin
        last_lane = POS_W'(lane);
      end
    end
  end

  always_comb begin
    hold_next = 1'b0;
    for (int lane = 0; lane < LANES - 1; lane++) begin
      if (POS_W'(lane) == last_lane) begin
        hold_next = keep[lane] && is_upper[lane] && !fuse[lane] && !is_tail[lane];
      end
    end
    if (last_lane == POS_W'(LANES - 1)) begin
      hold_next = keep[LANES-1] && is_upper[LANES-1];
    end
    hold_next = hold_next && !group_end;
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      send[lane] = keep[lane] && !(hold_next && (POS_W'(lane) == last_lane));
    end
  end

  // tail and body of the group
  always_comb begin
    tail_seg = pack(send & is_tail, merged);
    tail_seg.valid = stage_valid_q && stage_tail_q;
    tail_seg.ftq_idx = lane_uop[1].ftq_idx;
    tail_seg.block_end = 1'b1;

    body_seg = pack(send & ~is_tail, merged);
    body_seg.valid = stage_valid_q && !tail_fault &&
        ((body_seg.count != '0) || stage_end_q || body_fault);
    body_seg.ftq_idx = stage_idx_q;
    body_seg.block_end = stage_end_q || body_fault;
  end

  // one block per write; the body behind a tail waits in the carry register for the next cycle
  assign merge_tail = carry_q.valid && tail_seg.valid && !carry_q.block_end &&
      (carry_q.ftq_idx == tail_seg.ftq_idx);
  assign merge_body = carry_q.valid && !tail_seg.valid && body_seg.valid && !carry_q.block_end &&
      (carry_q.ftq_idx == body_seg.ftq_idx) &&
      (OUT_W'(carry_q.count) + OUT_W'(body_seg.count) <= OUT_W'(UOPQ_IN_W));
  assign stall = carry_q.valid && !merge_tail && tail_seg.valid && body_seg.valid;

  always_comb begin
    merge = 1'b0;
    second_v = merge_tail ? tail_seg.v : body_seg.v;
    second_uop = merge_tail ? tail_seg.uop : body_seg.uop;
    second_end = merge_tail ? tail_seg.block_end : body_seg.block_end;
    carry_next = '0;
    if (carry_q.valid) begin
      first_seg = carry_q;
      merge = merge_tail || merge_body;
      if (merge_tail || !tail_seg.valid) begin
        carry_next = merge_body ? '0 : body_seg;
      end else if (!stall) begin
        carry_next = tail_seg;
      end
    end else if (tail_seg.valid) begin
      first_seg  = tail_seg;
      carry_next = body_seg;
    end else begin
      first_seg = body_seg;
    end
  end

  always_comb begin
    out_v   = '0;
    out_uop = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      out_v[lane]   = first_seg.v[lane];
      out_uop[lane] = first_seg.uop[lane];
    end
    if (merge) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int slot = 0; slot < UOPQ_IN_W; slot++) begin
          if (second_v[lane] && (OUT_W'(first_seg.count) + OUT_W'(lane) == OUT_W'(slot))) begin
            out_v[slot]   = 1'b1;
            out_uop[slot] = second_uop[lane];
          end
        end
      end
    end
  end

  assign out_valid = first_seg.valid && !flush_all;
  assign advance = stage_valid_q && uop.ready && !stall;

  assign uop.valid = out_valid;
  assign uop.uop_v = out_v;
  assign uop.uop = out_uop;
  assign uop.ftq_idx = first_seg.ftq_idx;
  assign uop.block_end = merge ? second_end : first_seg.block_end;

  always_ff @(posedge clk_i) begin
    if (rst_i || flush_all) begin
      carry_q.valid <= 1'b0;
    end else if (uop.ready) begin
      carry_q.valid <= carry_next.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (uop.ready && carry_next.valid) begin
      carry_q.v <= carry_next.v;
      carry_q.uop <= carry_next.uop;
      carry_q.count <= carry_next.count;
      carry_q.ftq_idx <= carry_next.ftq_idx;
      carry_q.block_end <= carry_next.block_end;
    end
  end

  // held lane and stop after a fault
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      hold_valid_q <= 1'b0;
      stopped_q <= 1'b0;
    end else if (flush_all) begin
      hold_valid_q <= 1'b0;
      stopped_q <= 1'b0;
    end else if (advance) begin
      hold_valid_q <= hold_next;
      if (has_fault) begin
        stopped_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && hold_next) begin
      hold_uop_q <= merged[last_lane];
    end
  end

endmodule
