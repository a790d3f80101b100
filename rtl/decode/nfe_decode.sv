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
  localparam int unsigned UPPER_W = 52;

  // what lane 0 holds in stage 2; stage 1 works out the group for each of them
  localparam int unsigned LEAD_NONE = 0;
  localparam int unsigned LEAD_HELD = 1;
  localparam int unsigned LEAD_FUSED = 2;
  localparam int unsigned LEADS = 3;

  // micro-ops of one block, packed from lane 0
  typedef struct packed {
    logic valid;
    logic [LANES-1:0] v;
    uop_t [LANES-1:0] uop;
    logic [POS_W-1:0] count;
    ftq_idx_t ftq_idx;
    logic block_end;
  } segment_t;

  logic skid_valid_q;
  logic skid_empty_q;
  logic [DECODE_W-1:0] skid_v_q;
  inst_t [DECODE_W-1:0] skid_inst_q;
  ftq_idx_t skid_idx_q;
  logic skid_end_q;
  logic skid_tail_q;
  logic in_take;
  logic load;
  logic group_valid;
  logic [DECODE_W-1:0] group_v;
  inst_t [DECODE_W-1:0] group_inst;
  ftq_idx_t group_idx;
  logic group_block_end;
  logic group_tail;

  uop_t [DECODE_W-1:0] slot_uop;

  logic [DECODE_W-1:0] group_upper;
  logic [DECODE_W-1:0] group_addi;
  logic [DECODE_W-1:0] group_fault;
  logic [DECODE_W-2:0] group_pair;
  logic [DECODE_W-2:0][UPPER_W-1:0] pair_upper;
  uop_t [DECODE_W-1:0] group_uop;
  logic group_first_addi;
  logic [DECODE_W-1:1] group_kept;
  logic [DECODE_W-1:1] group_last;
  logic [DECODE_W-1:1][DECODE_W-2:0] group_rank;
  logic [DECODE_W-1:1][POS_W-1:0] group_before;
  logic group_any;
  logic group_hold_rest;
  logic group_has_fault;
  logic group_tail_fault;
  logic [DECODE_W-1:1] group_send;
  logic group_first_send;
  logic group_lead_send;
  logic [LEADS-1:0] group_hold;
  logic [DECODE_W-1:0] group_hold_pick;
  logic [LEADS-1:0][POS_W-1:0] group_count;
  logic [LEADS-1:0] group_body_valid;
  logic [LEADS-1:0][UOPQ_IN_W-1:1] group_room;
  logic [LEADS-1:0][DECODE_W-1:1][LANES-1:0] group_place;
  logic group_body_end;

  logic stage_valid_q;
  uop_t [DECODE_W-1:0] stage_uop_q;
  ftq_idx_t stage_idx_q;
  logic stage_tail_q;
  logic stage_first_addi_q;
  logic [DECODE_W-1:1] stage_send_q;
  logic [DECODE_W-1:1] stage_front_q;
  logic stage_first_send_q;
  logic stage_lead_send_q;
  logic [DECODE_W-1:1][DECODE_W-2:0] stage_rank_q;
  logic [LEADS-1:0][DECODE_W-1:1][LANES-1:0] stage_place_q;
  logic [LEADS-1:0][POS_W-1:0] stage_count_q;
  logic [LEADS-1:0] stage_body_valid_q;
  logic [LEADS-1:0][UOPQ_IN_W-1:1] stage_room_q;
  logic [LEADS-1:0] stage_hold_q;
  logic [DECODE_W-1:0] stage_hold_pick_q;
  logic stage_fault_q;
  logic stage_body_end_q;
  logic hold_valid_q;
  uop_t hold_uop_q;
  logic [UPPER_W-1:0] hold_lower_q;
  logic fuse_lead_q;
  logic stopped_q;
  segment_t carry_q;
  logic [UOPQ_IN_W-1:0] carry_shift_q;
  logic carry_same_body_q;
  logic carry_same_tail_q;

  logic flush_all;
  logic [LEADS-1:0] lead;
  uop_t lead_uop;
  uop_t [LANES-1:0] lane_uop;
  logic [LANES-1:0] lane_send;
  logic [LANES-1:0] is_tail;
  logic [LANES-1:0] lane_front;
  logic [LANES-1:0][LANES-1:0] front_place;
  logic [LANES-1:0][LANES-1:0] lane_place;
  logic [POS_W-1:0] tail_count;
  logic [POS_W-1:0] body_count;
  logic [LEADS-1:0] lead_fits;
  logic tail_valid;
  logic body_valid;
  logic hold_next;
  logic merge_tail;
  logic merge_body;
  logic stall;
  logic merge;
  logic first_end;
  logic second_end;
  logic stage_out;
  logic [UOPQ_IN_W-1:0] carry_pick;
  logic [UOPQ_IN_W-1:0][LANES-1:0] stage_pick;
  uop_t [UOPQ_IN_W-1:0] stage_part;
  logic carry_tail;
  logic [LANES-1:0] carry_lane;
  segment_t carry_next;
  logic [UOPQ_IN_W-1:0] out_v;
  uop_t [UOPQ_IN_W-1:0] out_uop;
  logic out_valid;
  logic advance;
  logic hold_write;
  uop_t hold_pick_uop;
  logic [UPPER_W-1:0] hold_lower;
  logic unused_hold_carry;
  logic hold_valid_next;
  logic [4:0] hold_rd_next;
  logic first_addi_next;
  logic [4:0] first_rd_next;
  logic carry_valid_next;
  logic [POS_W-1:0] carry_count_next;
  logic [UOPQ_IN_W-1:0] carry_shift_next;
  ftq_idx_t carry_idx_next;
  ftq_idx_t stage_idx_next;
  ftq_idx_t first_idx_next;

  // input skid
  // inst.ready is the skid flop alone, so no path runs from the queue side into nfe_align. A group
  // that arrives while stage 1 cannot load waits here, and stage 1 takes it before the input.
  assign inst.ready = !skid_valid_q;
  assign in_take = inst.valid && !skid_valid_q;

  assign group_valid = skid_valid_q || in_take;
  assign group_v = skid_empty_q ? inst.inst_v : skid_v_q;
  assign group_inst = skid_empty_q ? inst.inst : skid_inst_q;
  assign group_idx = skid_valid_q ? skid_idx_q : inst.ftq_idx;
  assign group_block_end = skid_valid_q ? skid_end_q : inst.block_end;
  assign group_tail = skid_valid_q ? skid_tail_q : inst.tail;

  // an empty stage 1 loads only while the carry register is empty or leaves, so that a waiting
  // write stays the same
  assign load = stopped_q || (!stage_valid_q && !carry_q.valid) || (uop.ready && !stall);

  always_ff @(posedge clk_i) begin
    if (rst_i || flush_all) begin
      skid_valid_q <= 1'b0;
    end else if (skid_valid_q) begin
      skid_valid_q <= !load;
    end else begin
      skid_valid_q <= in_take && !load;
    end
  end

  // An inverted copy of the skid flop selects the instruction lanes, so that the ready to
  // nfe_align does not wait behind the buffers of that wide select.
  always_ff @(posedge clk_i) begin
    if (rst_i || flush_all) begin
      skid_empty_q <= 1'b1;
    end else if (skid_valid_q) begin
      skid_empty_q <= load;
    end else begin
      skid_empty_q <= !in_take || load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_take && !load) begin
      skid_v_q <= inst.inst_v;
      skid_inst_q <= inst.inst;
      skid_idx_q <= inst.ftq_idx;
      skid_end_q <= inst.block_end;
      skid_tail_q <= inst.tail;
    end
  end

  // stage 1: expand and decode
  for (genvar lane = 0; lane < DECODE_W; lane++) begin : g_slot
    nfe_decode_slot u_slot (
        .inst_i(group_inst[lane]),
        .uop_o (slot_uop[lane])
    );
  end

  // Fusion is found from the raw bits. A 32-bit LUI, AUIPC or ADDI is never illegal, so only a
  // fetch fault keeps one of them from fusing.
  always_comb begin
    for (int lane = 0; lane < DECODE_W; lane++) begin
      logic plain;

      plain = group_v[lane] && !group_inst[lane].fault && !group_inst[lane].rvc;
      group_upper[lane] = plain && (group_inst[lane].bits[11:7] != '0) &&
          ((group_inst[lane].bits[6:0] == OPC_LUI) || (group_inst[lane].bits[6:0] == OPC_AUIPC));
      group_addi[lane] = plain && (group_inst[lane].bits[6:0] == OPC_OP_IMM) &&
          (group_inst[lane].bits[14:12] == 3'b000);
      group_fault[lane] = group_v[lane] && slot_uop[lane].fault;
    end
    for (int lane = 0; lane < DECODE_W - 1; lane++) begin
      group_pair[lane] = group_upper[lane] && group_addi[lane+1] && !((lane == 0) && group_tail) &&
          (group_inst[lane+1].bits[11:7] == group_inst[lane].bits[11:7]) &&
          (group_inst[lane+1].bits[19:15] == group_inst[lane].bits[11:7]);
    end
    group_first_addi = group_addi[0] && (group_inst[0].bits[19:15] == group_inst[0].bits[11:7]);
  end

  // the upper immediate of a fused pair less one when the ADDI immediate is negative
  for (genvar lane = 0; lane < DECODE_W - 1; lane++) begin : g_pair_add
    logic [UPPER_W-1:0] upper;
    logic unused_carry;

    assign upper = {{(UPPER_W - 20) {group_inst[lane].bits[31]}}, group_inst[lane].bits[31:12]};

    nfe_sklansky_add #(
        .WIDTH(UPPER_W)
    ) u_upper_add (
        .a_i(upper),
        .b_i({UPPER_W{group_inst[lane+1].bits[31]}}),
        .sum_o(pair_upper[lane]),
        .carry_o(unused_carry)
    );
  end

  // fused pairs of the group
  always_comb begin
    group_uop = slot_uop;
    for (int lane = 0; lane < DECODE_W - 1; lane++) begin
      if (group_pair[lane]) begin
        group_uop[lane].fused = 1'b1;
        group_uop[lane].instr2 = group_inst[lane+1].bits;
        group_uop[lane].imm = {pair_upper[lane], group_inst[lane+1].bits[31:20]};
        group_uop[lane].last = group_inst[lane+1].last;
        group_uop[lane].pred_taken = group_inst[lane+1].pred_taken;
        group_uop[lane].pred_target = group_inst[lane+1].pred_target;
      end
    end
  end

  // lanes after the first kept by stage 2, their ranks and the number kept before them
  always_comb begin
    logic [DECODE_W-1:0] paired;
    logic [POS_W-1:0] count;
    logic above;

    paired = {1'b0, group_pair};
    count  = '0;
    for (int lane = 1; lane < DECODE_W; lane++) begin
      group_kept[lane]   = group_v[lane] && !group_pair[lane-1];
      group_before[lane] = count;
      for (int rank = 0; rank < DECODE_W - 1; rank++) begin
        group_rank[lane][rank] = (count == POS_W'(rank));
      end
      count = count + POS_W'(group_kept[lane]);
    end
    above = 1'b0;
    for (int lane = DECODE_W - 1; lane >= 1; lane--) begin
      group_last[lane] = group_kept[lane] && !above;
      above = above || group_kept[lane];
    end
    group_any = above;
    group_hold_rest = 1'b0;
    for (int lane = 1; lane < DECODE_W; lane++) begin
      group_hold_rest |= group_last[lane] && group_upper[lane] && !paired[lane];
    end
  end

  // Without a fault a trailing LUI or AUIPC waits for the rest of its block. A fault ends the
  // block, so nothing waits, and the lanes after it are dropped. Sizes are found for no fault and
  // for a first fault in each lane, since the fault is the last result of the decoders.
  always_comb begin
    logic seen;
    logic open;
    logic first_hold;
    logic [DECODE_W-1:1] fault_before;
    logic [DECODE_W-1:0] first_fault;
    logic [DECODE_W-1:1] send;
    logic [POS_W-1:0] rest;
    logic first_send;
    logic lead_send;
    logic [LEADS-1:0] hold;
    logic [LEADS-1:0][POS_W-1:0] base;
    logic [LEADS-1:0][POS_W-1:0] fault_base;

    // first fault
    first_fault[0] = group_fault[0];
    seen = group_fault[0];
    for (int lane = 1; lane < DECODE_W; lane++) begin
      fault_before[lane] = seen;
      first_fault[lane] = group_fault[lane] && !seen;
      seen = seen || group_fault[lane];
    end
    group_has_fault = seen;
    group_tail_fault = group_tail && group_fault[0];
    group_body_end = group_block_end || (group_has_fault && !group_tail_fault);

    // no fault, for each lead
    open = !group_block_end;
    first_hold = group_v[0] && group_upper[0] && !group_pair[0] && !group_tail;
    send = group_kept & ~(group_last &{(DECODE_W - 1) {open && group_hold_rest}});
    rest = '0;
    for (int lane = 1; lane < DECODE_W; lane++) begin
      rest = rest + POS_W'(send[lane]);
    end
    first_send = group_v[0] && !(open && !group_any && first_hold);
    lead_send = !(open && !group_any && !group_v[0] && !group_tail);
    hold[LEAD_NONE] = open && (group_any ? group_hold_rest : first_hold);
    hold[LEAD_HELD] = open && (group_any ? group_hold_rest : (group_v[0] ? first_hold : !group_tail));
    hold[LEAD_FUSED] = open && group_any && group_hold_rest;
    base[LEAD_NONE] = POS_W'(first_send);
    base[LEAD_HELD] = POS_W'(lead_send) + POS_W'(first_send);
    base[LEAD_FUSED] = POS_W'(1);
    fault_base[LEAD_NONE] = POS_W'(group_v[0]);
    fault_base[LEAD_HELD] = POS_W'(1) + POS_W'(group_v[0]);
    fault_base[LEAD_FUSED] = POS_W'(1);

    // the first fault picks
    group_send = seen ? (group_kept & ~fault_before) : send;
    group_first_send = seen ? group_v[0] : first_send;
    group_lead_send = seen || lead_send;
    for (int lead_case = 0; lead_case < LEADS; lead_case++) begin
      logic [DECODE_W:0][POS_W-1:0] size;
      logic [DECODE_W:0] pick;

      size[0] = group_tail ? rest : base[lead_case] + rest;
      size[1] = group_tail ? '0 : fault_base[lead_case];
      for (int lane = 1; lane < DECODE_W; lane++) begin
        logic [POS_W-1:0] upto;

        upto = group_before[lane] + POS_W'(group_kept[lane]);
        size[lane+1] = group_tail ? upto : fault_base[lead_case] + upto;
      end
      pick = {first_fault, !seen};
      group_count[lead_case] = '0;
      group_room[lead_case] = '0;
      for (int size_case = 0; size_case <= DECODE_W; size_case++) begin
        group_count[lead_case] |= pick[size_case] ? size[size_case] : '0;
        for (int room = 1; room < UOPQ_IN_W; room++) begin
          group_room[lead_case][room] |= pick[size_case] && (size[size_case] <= POS_W'(room));
        end
      end
      group_hold[lead_case] = !seen && hold[lead_case];
      group_body_valid[lead_case] = seen ? !group_tail_fault : ((size[0] != '0) || group_block_end);
    end
    group_hold_pick = {group_last, !group_any && group_v[0]};
  end

  // places without a tail, for each lead
  always_comb begin
    logic [LEADS-1:0][POS_W-1:0] place_base;

    place_base[LEAD_NONE]  = POS_W'(group_v[0]);
    place_base[LEAD_HELD]  = POS_W'(1) + POS_W'(group_v[0]);
    place_base[LEAD_FUSED] = POS_W'(1);
    for (int lead_case = 0; lead_case < LEADS; lead_case++) begin
      for (int lane = 1; lane < DECODE_W; lane++) begin
        for (int place = 0; place < LANES; place++) begin
          group_place[lead_case][lane][place] = 1'b0;
          for (int rank = 0; rank < DECODE_W - 1; rank++) begin
            group_place[lead_case][lane][place] |= group_rank[lane][rank] &&
                (int'(place_base[lead_case]) + rank == place);
          end
        end
      end
    end
  end

  assign flush_all = redirect.valid && redirect.flush_all;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      stage_valid_q <= 1'b0;
      stage_idx_q   <= '0;
      stage_tail_q  <= 1'b0;
    end else if (flush_all) begin
      stage_valid_q <= 1'b0;
    end else if (load) begin
      stage_valid_q <= group_valid && !stopped_q && !(advance && stage_fault_q);
      stage_idx_q   <= group_idx;
      stage_tail_q  <= group_tail;
    end
  end

  always_ff @(posedge clk_i) begin
    if (group_valid && load) begin
      stage_uop_q <= group_uop;
      stage_first_addi_q <= group_first_addi;
      stage_send_q <= group_send;
      stage_front_q <= group_send & {(DECODE_W - 1) {!group_tail}};
      stage_first_send_q <= group_first_send;
      stage_lead_send_q <= group_lead_send;
      stage_rank_q <= group_rank;
      stage_place_q <= group_place;
      stage_count_q <= group_count;
      stage_body_valid_q <= group_body_valid;
      stage_room_q <= group_room;
      stage_hold_q <= group_hold;
      stage_hold_pick_q <= group_hold_pick;
      stage_fault_q <= group_has_fault;
      stage_body_end_q <= group_body_end;
    end
  end

  // stage 2: lane 0
  assign lead[LEAD_NONE]  = !hold_valid_q;
  assign lead[LEAD_HELD]  = hold_valid_q && !fuse_lead_q;
  assign lead[LEAD_FUSED] = fuse_lead_q;

  // the held lane's immediate has no low bits, so the sum needs only its upper part less one
  always_comb begin
    lead_uop = hold_uop_q;
    if (fuse_lead_q) begin
      lead_uop.fused = 1'b1;
      lead_uop.instr2 = stage_uop_q[0].instr;
      lead_uop.imm = {
        stage_uop_q[0].instr[31] ? hold_lower_q : hold_uop_q.imm[63:12], stage_uop_q[0].instr[31:20]
      };
      lead_uop.last = stage_uop_q[0].last;
      lead_uop.pred_taken = stage_uop_q[0].pred_taken;
      lead_uop.pred_target = stage_uop_q[0].pred_target;
    end
  end

  assign lane_uop = {stage_uop_q, lead_uop};

  // the held lane and the straddler belong to the older block of a group with a tail
  assign is_tail = {{(LANES - 2) {1'b0}}, {2{stage_tail_q}}};

  assign lane_send = {
    stage_send_q,
    stage_first_send_q && !fuse_lead_q,
    hold_valid_q && (fuse_lead_q || stage_lead_send_q)
  };

  // Places of the lanes in their own segment, one-hot. The lanes after the first leave in this
  // cycle's write only without a tail, so their places there need no tail select.
  always_comb begin
    front_place = '0;
    front_place[0][0] = 1'b1;
    front_place[1] = hold_valid_q ? LANES'(2) : LANES'(1);
    for (int lane = 1; lane < DECODE_W; lane++) begin
      for (int lead_case = 0; lead_case < LEADS; lead_case++) begin
        front_place[lane+1] |= lead[lead_case] ? stage_place_q[lead_case][lane] : '0;
      end
    end
    lane_place = front_place;
    for (int lane = 1; lane < DECODE_W; lane++) begin
      if (stage_tail_q) begin
        lane_place[lane+1] = LANES'(stage_rank_q[lane]);
      end
    end
  end

  assign tail_count = POS_W'(lane_send[0]) + POS_W'(lane_send[1]);

  always_comb begin
    body_count = '0;
    body_valid = 1'b0;
    hold_next  = 1'b0;
    for (int lead_case = 0; lead_case < LEADS; lead_case++) begin
      body_count |= lead[lead_case] ? stage_count_q[lead_case] : '0;
      body_valid |= lead[lead_case] && stage_valid_q && stage_body_valid_q[lead_case];
      hold_next |= lead[lead_case] && stage_hold_q[lead_case];
      lead_fits[lead_case] = 1'b0;
      for (int shift = 1; shift < UOPQ_IN_W; shift++) begin
        lead_fits[lead_case] |= carry_shift_q[shift] && stage_room_q[lead_case][UOPQ_IN_W-shift];
      end
    end
  end

  // one block per write; the body behind a tail waits in the carry register for the next cycle
  assign tail_valid = stage_valid_q && stage_tail_q;
  assign merge_tail = carry_q.valid && tail_valid && !carry_q.block_end && carry_same_tail_q;
  assign merge_body = carry_q.valid && !tail_valid && body_valid && !carry_q.block_end &&
      carry_same_body_q && ((lead & lead_fits) != '0);
  assign stall = carry_q.valid && !merge_tail && tail_valid && body_valid;

  always_comb begin
    merge = 1'b0;
    second_end = merge_tail ? 1'b1 : stage_body_end_q;
    first_end = carry_q.valid ? carry_q.block_end : (stage_tail_q || stage_body_end_q);
    if (carry_q.valid) begin
      merge = merge_tail || merge_body;
    end
  end

  // The lanes of stage 2 that leave in this write follow the carry register, or start the write
  // when it is empty. Their slots come from registered places and shifts alone, and the merge
  // decision gates them last, because it is the latest select.
  assign lane_front = {stage_front_q, lane_send[1:0]};
  assign stage_out  = !carry_q.valid || merge;

  always_comb begin
    for (int slot = 0; slot < UOPQ_IN_W; slot++) begin
      carry_pick[slot] = (slot < LANES) && carry_q.valid && carry_q.v[slot%LANES];
      for (int lane = 0; lane < LANES; lane++) begin
        logic at_slot;

        at_slot = 1'b0;
        for (int shift = 0; shift <= slot; shift++) begin
          if (slot - shift < LANES) begin
            at_slot |= carry_shift_q[shift] && front_place[lane][(slot-shift)%LANES];
          end
        end
        stage_pick[slot][lane] = lane_front[lane] && at_slot;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < UOPQ_IN_W; slot++) begin
      stage_part[slot] = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        stage_part[slot] |= stage_pick[slot][lane] ? lane_uop[lane] : '0;
      end
      out_v[slot] = carry_pick[slot] || (stage_out && (stage_pick[slot] != '0));
      out_uop[slot] = (carry_pick[slot] ? carry_q.uop[slot%LANES] : '0) |
          (stage_out ? stage_part[slot] : '0);
    end
  end

  // a write in the cycle of a flushing redirect is dropped by the queue side, which sees the same
  // redirect, so the redirect stays off the valid
  assign out_valid = carry_q.valid || tail_valid || body_valid;
  assign advance = stage_valid_q && uop.ready && !stall;

  assign uop.valid = out_valid;
  assign uop.uop_v = out_v;
  assign uop.uop = out_uop;
  assign uop.ftq_idx = carry_q.valid ? carry_q.ftq_idx :
      stage_tail_q ? stage_uop_q[0].ftq_idx : stage_idx_q;
  assign uop.block_end = merge ? second_end : first_end;

  // carry register: the tail when it cannot join the carried block, else the body
  assign carry_tail = carry_q.valid && tail_valid && !merge_tail;
  assign carry_lane = lane_send & (carry_tail ? is_tail : ~is_tail);

  always_comb begin
    carry_next = '0;
    if (carry_q.valid) begin
      carry_next.valid = carry_tail ? !stall : (!merge_body && body_valid);
    end else begin
      carry_next.valid = tail_valid && body_valid;
    end
    carry_next.count = carry_tail ? tail_count : body_count;
    carry_next.ftq_idx = carry_tail ? stage_uop_q[0].ftq_idx : stage_idx_q;
    carry_next.block_end = carry_tail || stage_body_end_q;
    for (int slot = 0; slot < LANES; slot++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (carry_lane[lane] && lane_place[lane][slot]) begin
          carry_next.v[slot] = 1'b1;
        end
        carry_next.uop[slot] |= (carry_lane[lane] && lane_place[lane][slot]) ? lane_uop[lane] : '0;
      end
    end
  end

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

  // The shift of the stage lanes and the block compares of the merge are registered. They are
  // found from the next values of the carry register and stage 1.
  assign carry_valid_next = !rst_i && !flush_all && (uop.ready ? carry_next.valid : carry_q.valid);
  assign carry_count_next = (uop.ready && carry_next.valid) ? carry_next.count : carry_q.count;
  assign carry_idx_next   = (uop.ready && carry_next.valid) ? carry_next.ftq_idx : carry_q.ftq_idx;
  assign stage_idx_next   = rst_i ? '0 : (!flush_all && load) ? group_idx : stage_idx_q;
  assign first_idx_next   = (group_valid && load) ? group_inst[0].ftq_idx : stage_uop_q[0].ftq_idx;

  always_comb begin
    logic [POS_W-1:0] at;

    at = carry_valid_next ? carry_count_next : '0;
    carry_shift_next = '0;
    carry_shift_next[at] = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    carry_shift_q <= carry_shift_next;
    carry_same_body_q <= (carry_idx_next == stage_idx_next);
    carry_same_tail_q <= (carry_idx_next == first_idx_next);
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
      if (stage_fault_q) begin
        stopped_q <= 1'b1;
      end
    end
  end

  // a lane held again with nothing behind it keeps its register
  assign hold_write = advance && hold_next && (stage_hold_pick_q != '0);

  always_comb begin
    hold_pick_uop = '0;
    for (int lane = 0; lane < DECODE_W; lane++) begin
      hold_pick_uop |= stage_hold_pick_q[lane] ? stage_uop_q[lane] : '0;
    end
  end

  nfe_sklansky_add #(
      .WIDTH(UPPER_W)
  ) u_hold_add (
      .a_i(hold_pick_uop.imm[63:12]),
      .b_i('1),
      .sum_o(hold_lower),
      .carry_o(unused_hold_carry)
  );

  always_ff @(posedge clk_i) begin
    if (hold_write) begin
      hold_uop_q   <= hold_pick_uop;
      hold_lower_q <= hold_lower;
    end
  end

  // the fusion of lane 0 with the first lane is found for the registers of the next cycle
  assign hold_valid_next = advance ? hold_next : hold_valid_q;
  assign hold_rd_next = hold_write ? hold_pick_uop.instr[11:7] : hold_uop_q.instr[11:7];
  assign first_addi_next = load ?
      (group_valid && !stopped_q && !(advance && stage_fault_q) && group_first_addi) :
      (stage_valid_q && stage_first_addi_q);
  assign first_rd_next = load ? group_inst[0].bits[11:7] : stage_uop_q[0].instr[11:7];

  always_ff @(posedge clk_i) begin
    if (rst_i || flush_all) begin
      fuse_lead_q <= 1'b0;
    end else begin
      fuse_lead_q <= hold_valid_next && first_addi_next && (first_rd_next == hold_rd_next);
    end
  end

endmodule
