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

  uop_t [DECODE_W-1:0] slot_uop;

  logic stage_valid_q;
  logic [DECODE_W-1:0] stage_v_q;
  uop_t [DECODE_W-1:0] stage_uop_q;
  ftq_idx_t stage_idx_q;
  logic stage_end_q;
  logic hold_valid_q;
  uop_t hold_uop_q;
  logic stopped_q;

  logic flush_all;
  logic [LANES-1:0] lane_v;
  uop_t [LANES-1:0] lane_uop;
  logic [LANES-1:0] is_upper;
  logic [LANES-1:0] is_addi;
  logic [LANES-2:0] fuse;
  logic [LANES-2:0][63:0] fused_imm;
  uop_t [LANES-1:0] merged;
  logic [LANES-1:0] fault_before;
  logic [LANES-1:0] keep;
  logic has_fault;
  logic group_end;
  logic hold_next;
  logic [POS_W-1:0] last_lane;
  logic [LANES-1:0] send;
  logic [POS_W-1:0] send_count;
  logic [UOPQ_IN_W-1:0] out_v;
  uop_t [UOPQ_IN_W-1:0] out_uop;
  logic out_valid;
  logic advance;

  // stage 1: expand and decode
  for (genvar lane = 0; lane < DECODE_W; lane++) begin : g_slot
    nfe_decode_slot u_slot (
        .inst_i(inst.inst[lane]),
        .uop_o (slot_uop[lane])
    );
  end

  // the skid ready is a flop, so stage 2 moves only with it and the ready path stops here
  assign flush_all  = redirect.valid && redirect.flush_all;
  assign inst.ready = flush_all || stopped_q || !stage_valid_q || uop.ready;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      stage_valid_q <= 1'b0;
      stage_v_q <= '0;
      stage_idx_q <= '0;
      stage_end_q <= 1'b0;
    end else if (flush_all) begin
      stage_valid_q <= 1'b0;
      stage_v_q <= '0;
    end else if (stopped_q || !stage_valid_q || advance) begin
      stage_valid_q <= inst.valid && !stopped_q && !(advance && has_fault);
      stage_v_q <= inst.inst_v;
      stage_idx_q <= inst.ftq_idx;
      stage_end_q <= inst.block_end;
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

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      is_upper[lane] = lane_v[lane] && !lane_uop[lane].fault && !lane_uop[lane].rvc &&
          ((lane_uop[lane].instr[6:0] == OPC_LUI) || (lane_uop[lane].instr[6:0] == OPC_AUIPC)) &&
          (lane_uop[lane].instr[11:7] != '0);
      is_addi[lane] = lane_v[lane] && !lane_uop[lane].fault && !lane_uop[lane].rvc &&
          (lane_uop[lane].instr[6:0] == OPC_OP_IMM) && (lane_uop[lane].instr[14:12] == 3'b000);
    end
    for (int lane = 0; lane < LANES - 1; lane++) begin
      fuse[lane] = is_upper[lane] && is_addi[lane+1] &&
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
    for (int lane = 0; lane < LANES; lane++) begin
      fault_before[lane] = seen;
      seen = seen || (lane_v[lane] && lane_uop[lane].fault);
    end
    has_fault = seen;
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
        hold_next = keep[lane] && is_upper[lane] && !fuse[lane];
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

  // pack from lane 0
  always_comb begin
    logic [POS_W-1:0] position;

    position = '0;
    out_v = '0;
    out_uop = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (send[lane]) begin
        out_v[position] = 1'b1;
        out_uop[position] = merged[lane];
        position = position + POS_W'(1);
      end
    end
    send_count = position;
  end

  assign out_valid = stage_valid_q && !flush_all && ((send_count != '0) || group_end);
  assign advance = stage_valid_q && uop.ready;

  assign uop.valid = out_valid;
  assign uop.uop_v = out_v;
  assign uop.uop = out_uop;
  assign uop.ftq_idx = stage_idx_q;
  assign uop.block_end = group_end;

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
