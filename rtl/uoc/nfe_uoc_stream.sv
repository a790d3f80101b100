module nfe_uoc_stream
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

    // hit decided in the cycle before
    input logic load_i,
    input ftq_idx_t load_idx_i,
    input vaddr_t load_start_i,
    input logic load_taken_i,
    input vaddr_t load_target_i,
    input logic [BLOCK_UOP_W-1:0] load_count_i,
    input uoc_pick_t [BLOCK_UOPS-1:0] load_pick_i,
    input logic [1:0][SET_W-1:0] load_set_i,
    input logic [1:0][WAYS-1:0] load_ways_i,
    input logic [HIT_SEQ_W-1:0] load_seq_i,

    // number of the next hit that align takes
    input logic [HIT_SEQ_W-1:0] align_seq_i,

    // macro outputs, loaded into the capture registers in the cycle after their read
    input uoc_line_t [1:0][WAYS-1:0] rdata_i,
    input logic [1:0][WAYS-1:0] capture_i,

    nfe_uopq_wr_if.producer stream,

    // waiting hits and the capture registers they hold
    output logic [STREAM_DEPTH_W:0] count_o,
    output logic [1:0][WAYS-1:0] held_o,
    output logic [1:0][WAYS-1:0] last_o,
    output logic [STREAM_DEPTH-1:0] valid_o,
    output ftq_idx_t [STREAM_DEPTH-1:0] idx_o,
    output logic [STREAM_DEPTH-1:0][1:0][SET_W-1:0] set_o,
    output logic [STREAM_DEPTH-1:0][1:0][WAYS-1:0] ways_o
);

  typedef struct packed {
    ftq_idx_t idx;
    vaddr_t start;
    logic taken;
    vaddr_t target;
    logic [BLOCK_UOP_W-1:0] count;
    uoc_pick_t [BLOCK_UOPS-1:0] pick;
    logic [1:0][SET_W-1:0] set;
    logic [1:0][WAYS-1:0] ways;
    logic [HIT_SEQ_W-1:0] seq;
  } hit_t;

  hit_t [STREAM_DEPTH-1:0] hit_q;
  logic [STREAM_DEPTH_W-1:0] rd_q;
  logic [STREAM_DEPTH_W-1:0] wr_q;
  logic [STREAM_DEPTH_W:0] count_q;
  logic group_q;

  logic flush_all;
  logic correction;

  assign flush_all  = redirect.valid && redirect.flush_all;
  assign correction = redirect.valid && !redirect.flush_all;

  hit_t load;

  always_comb begin
    load.idx = load_idx_i;
    load.start = load_start_i;
    load.taken = load_taken_i;
    load.target = load_target_i;
    load.count = load_count_i;
    load.pick = load_pick_i;
    load.set = load_set_i;
    load.ways = load_ways_i;
    load.seq = load_seq_i;
  end

  // capture registers, without the parity bit, which is checked before the decision
  localparam int unsigned KEPT_W = $bits(uoc_uop_t) - 1;

  logic [1:0][WAYS-1:0][LINE_UOPS-1:0][KEPT_W-1:0] cap_q;

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < 2; bank++) begin
      for (int way = 0; way < WAYS; way++) begin
        if (capture_i[bank][way]) begin
          for (int s = 0; s < LINE_UOPS; s++) begin
            cap_q[bank][way][s] <= rdata_i[bank][way][s][KEPT_W:1];
          end
        end
      end
    end
  end

  // the oldest waiting hit, or the new one when none waits
  logic waiting;
  logic cur_valid;
  logic cur_group;
  hit_t head;
  hit_t cur;

  assign waiting = (count_q != '0);
  assign cur_valid = waiting || load_i;
  assign cur_group = waiting && group_q;
  assign head = hit_q[rd_q];
  assign cur = waiting ? head : load;

  // selects of each lane, decoded from the head and from the new hit apart and chosen after the
  // decode, because the new hit arrives late
  logic [STREAM_W-1:0][OFF_W-1:0] lane_parcel;
  logic [STREAM_W-1:0] lane_bank;
  logic [STREAM_W-1:0][WAYS-1:0][LINE_UOPS-1:0] take;
  logic [STREAM_W-1:0][KEPT_W-1:0] selected;

  always_comb begin
    for (int lane = 0; lane < STREAM_W; lane++) begin
      uoc_pick_t head_pick;
      uoc_pick_t load_pick;
      logic head_bank;
      logic load_bank;

      head_pick = head.pick[{group_q, 3'(lane)}];
      load_pick = load_pick_i[lane];
      head_bank = head.start[5] ^ head_pick.parcel[4];
      load_bank = load_start_i[5] ^ load_pick.parcel[4];
      lane_parcel[lane] = waiting ? head_pick.parcel[OFF_W-1:0] : load_pick.parcel[OFF_W-1:0];
      lane_bank[lane] = waiting ? head_bank : load_bank;
      for (int way = 0; way < WAYS; way++) begin
        for (int s = 0; s < LINE_UOPS; s++) begin
          logic head_take;
          logic load_take;

          head_take = (head_pick.way == SLOT_W'(way)) && (head_pick.slot == SLOT_W'(s));
          load_take = (load_pick.way == SLOT_W'(way)) && (load_pick.slot == SLOT_W'(s));
          take[lane][way][s] = waiting ? head_take : load_take;
        end
      end
    end
  end

  // capture registers of each lane, bank last
  always_comb begin
    for (int lane = 0; lane < STREAM_W; lane++) begin
      logic [1:0][KEPT_W-1:0] by_bank;

      by_bank = '0;
      for (int bank = 0; bank < 2; bank++) begin
        for (int way = 0; way < WAYS; way++) begin
          for (int s = 0; s < LINE_UOPS; s++) begin
            by_bank[bank] |= {KEPT_W{take[lane][way][s]}} & cap_q[bank][way][s];
          end
        end
      end
      selected[lane] = ({KEPT_W{lane_bank[lane]}} & by_bank[1]) |
          ({KEPT_W{!lane_bank[lane]}} & by_bank[0]);
    end
  end

  // rebuild the micro-ops of one group
  logic [STREAM_W-1:0] lane_v;
  logic [STREAM_W-1:0] parity_unused;
  uop_t [STREAM_W-1:0] lane_uop;
  logic head_end;
  logic load_end;
  logic group_end;

  assign head_end  = ({1'b0, head.count} <= {2'b0, group_q, 3'd0} + 6'(STREAM_W));
  assign load_end  = ({1'b0, load_count_i} <= 6'(STREAM_W));
  assign group_end = waiting ? head_end : load_end;

  always_comb begin
    for (int lane = 0; lane < STREAM_W; lane++) begin
      logic [BLOCK_UOP_W-1:0] position;
      logic [OFF_W-1:0] parcel;
      uoc_uop_t stored;
      logic borrow;
      logic [OFF_W-1:0] offset;
      logic [PAGE_OFF_W-1:OFF_W+1] upper;
      logic [PAGE_OFF_W-1:0] page_off;

      position = {1'b0, cur_group, 3'd0} + BLOCK_UOP_W'(lane);
      parcel = lane_parcel[lane];
      stored = uoc_uop_t'({selected[lane], 1'b0});

      // a parcel below the start parcel lies in the next 32 bytes
      {borrow, offset} = {1'b0, parcel} - {1'b0, cur.start[OFF_W:1]};
      upper = cur.start[PAGE_OFF_W-1:OFF_W+1] + (PAGE_OFF_W - OFF_W - 1)'(borrow);
      page_off = {upper, parcel, cur.start[0]};

      lane_v[lane] = (position < cur.count) && !position[4];
      lane_uop[lane] = '0;
      lane_uop[lane].pc = {cur.start[VA_W-1:PAGE_OFF_W], page_off};
      lane_uop[lane].instr = stored.instr;
      lane_uop[lane].einstr = stored.einstr;
      lane_uop[lane].instr2 = stored.instr2;
      lane_uop[lane].rvc = stored.rvc;
      lane_uop[lane].fused = stored.fused;
      lane_uop[lane].fu = stored.fu;
      lane_uop[lane].br = stored.br;
      lane_uop[lane].rd = stored.rd;
      lane_uop[lane].rd_v = stored.rd_v;
      lane_uop[lane].rd_fp = stored.rd_fp;
      lane_uop[lane].rs1 = stored.rs1;
      lane_uop[lane].rs1_v = stored.rs1_v;
      lane_uop[lane].rs1_fp = stored.rs1_fp;
      lane_uop[lane].rs2 = stored.rs2;
      lane_uop[lane].rs2_v = stored.rs2_v;
      lane_uop[lane].rs2_fp = stored.rs2_fp;
      lane_uop[lane].rs3 = stored.rs3;
      lane_uop[lane].rs3_v = stored.rs3_v;
      lane_uop[lane].imm = stored.imm;
      parity_unused[lane] = stored.parity;
      lane_uop[lane].ftq_idx = cur.idx;
      lane_uop[lane].offset = offset;
      if (position + BLOCK_UOP_W'(1) == cur.count) begin
        lane_uop[lane].last = 1'b1;
        lane_uop[lane].pred_taken = cur.taken;
        lane_uop[lane].pred_target = cur.target;
      end
    end
  end

  // queue credit on the registered hit; the free count saturates at a full group
  logic credit;
  logic full_credit;
  logic [BLOCK_UOP_W-1:0] left;

  assign credit = !flush_all && !rst_i && stream.open;
  assign full_credit = (32'(stream.free) >= STREAM_W);
  assign left = cur.count - {1'b0, cur_group, 3'd0};

  assign stream.held = cur_valid && !flush_all && !rst_i;
  assign stream.valid = cur_valid && credit && (cur.idx == stream.expect_idx) &&
      (full_credit || (left <= BLOCK_UOP_W'(stream.free)));
  assign stream.uop_v = lane_v;
  assign stream.uop = lane_uop;
  assign stream.ftq_idx = cur.idx;
  assign stream.block_end = group_end;

  logic accept;
  logic head_done;

  assign accept = stream.valid;
  assign head_done = accept && group_end;

  // a predecode correction keeps the waiting hits that align has already taken, which are older
  // than the corrected block
  logic [STREAM_DEPTH_W:0] kept;

  always_comb begin
    logic run;
    run  = 1'b1;
    kept = '0;
    for (int k = 0; k < STREAM_DEPTH; k++) begin
      logic [STREAM_DEPTH_W-1:0] at;
      logic [HIT_SEQ_W-1:0] ahead;
      at = rd_q + STREAM_DEPTH_W'(k);
      ahead = align_seq_i - hit_q[at].seq;
      if ((k < int'(count_q)) && (ahead != '0) && !ahead[HIT_SEQ_W-1] && run) begin
        kept = kept + 1'b1;
      end else begin
        run = 1'b0;
      end
    end
  end

  logic enqueue;

  assign enqueue = load_i && !redirect.valid && !(!waiting && head_done);

  always_ff @(posedge clk_i) begin
    if (rst_i || flush_all) begin
      rd_q <= '0;
      wr_q <= '0;
      count_q <= '0;
      group_q <= 1'b0;
    end else if (correction) begin
      rd_q <= rd_q + STREAM_DEPTH_W'(waiting && head_done);
      wr_q <= rd_q + STREAM_DEPTH_W'(kept);
      count_q <= kept - (STREAM_DEPTH_W + 1)'(waiting && head_done);
      if (head_done) group_q <= 1'b0;
      else if (accept && waiting) group_q <= 1'b1;
    end else begin
      if (enqueue) wr_q <= wr_q + STREAM_DEPTH_W'(1);
      if (waiting && head_done) rd_q <= rd_q + STREAM_DEPTH_W'(1);
      count_q <= count_q + (STREAM_DEPTH_W + 1)'(enqueue) -
          (STREAM_DEPTH_W + 1)'(waiting && head_done);
      if (head_done) group_q <= 1'b0;
      else if (accept) group_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enqueue) hit_q[wr_q] <= load;
  end

  // held capture registers by bank, from the registers. A waiting head in its last group is given
  // apart, because it frees its registers in the cycle in which the queue takes that group
  logic head_last;

  assign head_last = waiting && head_end;

  always_comb begin
    held_o = '0;
    last_o = '0;
    for (int e = 0; e < STREAM_DEPTH; e++) begin
      valid_o[e] = (STREAM_DEPTH_W'(STREAM_DEPTH_W'(e) - rd_q) < count_q[STREAM_DEPTH_W-1:0]) ||
          (count_q[STREAM_DEPTH_W] != 1'b0);
      idx_o[e] = hit_q[e].idx;
      set_o[e] = hit_q[e].set;
      ways_o[e] = hit_q[e].ways;
      for (int bank = 0; bank < 2; bank++) begin
        if (valid_o[e] && head_last && (rd_q == STREAM_DEPTH_W'(e))) begin
          last_o[bank] = last_o[bank] | hit_q[e].ways[hit_q[e].start[5]^bank[0]];
        end else if (valid_o[e]) begin
          held_o[bank] = held_o[bank] | hit_q[e].ways[hit_q[e].start[5]^bank[0]];
        end
      end
    end
  end

  assign count_o = count_q;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{rdata_i, parity_unused, cur.pick, cur.set, cur.ways, cur.seq};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
