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
    input logic [STREAM_W-1:0][1:0][WAYS-1:0][LINE_UOPS-1:0] load_take_i,
    input logic [STREAM_W-1:0][PAGE_OFF_W-1:0] load_page_off_i,
    input logic [STREAM_W-1:0][OFF_W-1:0] load_offset_i,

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

  // each lane takes one capture register through a one-hot select. The select and the place in
  // the page of the head are registered in the cycle before, and those of a new hit come
  // registered from the decision
  logic [STREAM_W-1:0][1:0][WAYS-1:0][LINE_UOPS-1:0] take_q;
  logic [STREAM_W-1:0][1:0][WAYS-1:0][LINE_UOPS-1:0] take_next;
  logic [STREAM_W-1:0][PAGE_OFF_W-1:0] page_off_q;
  logic [STREAM_W-1:0][PAGE_OFF_W-1:0] page_off_next;
  logic [STREAM_W-1:0][OFF_W-1:0] offset_q;
  logic [STREAM_W-1:0][OFF_W-1:0] offset_next;
  logic [STREAM_W-1:0][1:0][WAYS-1:0][LINE_UOPS-1:0] take;
  logic [STREAM_W-1:0][KEPT_W-1:0] selected;

  always_ff @(posedge clk_i) begin
    take_q <= take_next;
    page_off_q <= page_off_next;
    offset_q <= offset_next;
  end

  assign take = waiting ? take_q : load_take_i;

  always_comb begin
    for (int lane = 0; lane < STREAM_W; lane++) begin
      logic [1:0][WAYS-1:0][KEPT_W-1:0] by_way;

      by_way = '0;
      for (int bank = 0; bank < 2; bank++) begin
        for (int way = 0; way < WAYS; way++) begin
          for (int s = 0; s < LINE_UOPS; s++) begin
            by_way[bank][way] |= {KEPT_W{take[lane][bank][way][s]}} & cap_q[bank][way][s];
          end
        end
      end
      selected[lane] = '0;
      for (int bank = 0; bank < 2; bank++) begin
        for (int way = 0; way < WAYS; way++) selected[lane] |= by_way[bank][way];
      end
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
      logic head_v;
      logic head_last;
      logic load_v;
      logic load_last;
      uoc_uop_t stored;

      // the fields of a new hit arrive late, so its lanes are judged apart and chosen last
      position = {1'b0, group_q, 3'd0} + BLOCK_UOP_W'(lane);
      head_v = (position < head.count) && !position[4];
      head_last = (position + BLOCK_UOP_W'(1) == head.count);
      load_v = (BLOCK_UOP_W'(lane) < load_count_i);
      load_last = (BLOCK_UOP_W'(lane + 1) == load_count_i);

      stored = uoc_uop_t'({selected[lane], 1'b0});

      lane_v[lane] = waiting ? head_v : load_v;
      lane_uop[lane] = '0;
      lane_uop[lane].pc = waiting ? {head.start[VA_W-1:PAGE_OFF_W], page_off_q[lane]} :
          {load_start_i[VA_W-1:PAGE_OFF_W], load_page_off_i[lane]};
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
      lane_uop[lane].offset = waiting ? offset_q[lane] : load_offset_i[lane];
      lane_uop[lane].last = waiting ? head_last : load_last;
      lane_uop[lane].pred_taken = waiting ? (head_last && head.taken) : (load_last && load_taken_i);
      lane_uop[lane].pred_target = waiting ? (head_last ? head.target : '0) :
          (load_last ? load_target_i : '0);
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
  logic [STREAM_DEPTH_W-1:0] rd_next;
  logic [STREAM_DEPTH_W-1:0] wr_next;
  logic [STREAM_DEPTH_W:0] count_next;
  logic group_next;

  assign enqueue = load_i && !redirect.valid && !(!waiting && head_done);

  always_comb begin
    rd_next = rd_q;
    wr_next = wr_q;
    group_next = group_q;
    if (correction) begin
      rd_next = rd_q + STREAM_DEPTH_W'(waiting && head_done);
      wr_next = rd_q + STREAM_DEPTH_W'(kept);
      count_next = kept - (STREAM_DEPTH_W + 1)'(waiting && head_done);
      if (head_done) group_next = 1'b0;
      else if (accept && waiting) group_next = 1'b1;
    end else begin
      if (enqueue) wr_next = wr_q + STREAM_DEPTH_W'(1);
      if (waiting && head_done) rd_next = rd_q + STREAM_DEPTH_W'(1);
      count_next = count_q + (STREAM_DEPTH_W + 1)'(enqueue) -
          (STREAM_DEPTH_W + 1)'(waiting && head_done);
      if (head_done) group_next = 1'b0;
      else if (accept) group_next = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || flush_all) begin
      rd_q <= '0;
      wr_q <= '0;
      count_q <= '0;
      group_q <= 1'b0;
    end else begin
      rd_q <= rd_next;
      wr_q <= wr_next;
      count_q <= count_next;
      group_q <= group_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enqueue) hit_q[wr_q] <= load;
  end

  // selects of the head of the next cycle, which is the new hit when it is written to an empty
  // queue
  uoc_pick_t [BLOCK_UOPS-1:0] head_pick_next;
  logic [PAGE_OFF_W-1:0] head_start_next;

  always_comb begin
    head_pick_next  = hit_q[rd_next].pick;
    head_start_next = hit_q[rd_next].start[PAGE_OFF_W-1:0];
    if (enqueue && (wr_q == rd_next)) begin
      head_pick_next  = load.pick;
      head_start_next = load.start[PAGE_OFF_W-1:0];
    end
  end

  always_comb begin
    for (int lane = 0; lane < STREAM_W; lane++) begin
      uoc_pick_t pick;
      logic bank;
      logic borrow;
      logic [PAGE_OFF_W-1:OFF_W+1] upper;

      pick = head_pick_next[{group_next, 3'(lane)}];
      bank = head_start_next[5] ^ pick.parcel[4];

      // a parcel below the start parcel lies in the next 32 bytes
      {borrow, offset_next[lane]} = {1'b0, pick.parcel[OFF_W-1:0]} -
          {1'b0, head_start_next[OFF_W:1]};
      upper = head_start_next[PAGE_OFF_W-1:OFF_W+1] + (PAGE_OFF_W - OFF_W - 1)'(borrow);
      page_off_next[lane] = {upper, pick.parcel[OFF_W-1:0], head_start_next[0]};

      for (int b = 0; b < 2; b++) begin
        for (int way = 0; way < WAYS; way++) begin
          for (int s = 0; s < LINE_UOPS; s++) begin
            take_next[lane][b][way][s] = (bank == b[0]) && (pick.way == SLOT_W'(way)) &&
                (pick.slot == SLOT_W'(s));
          end
        end
      end
    end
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
  assign unused = ^{rdata_i, parity_unused, cur.start, cur.taken, cur.target, cur.pick, cur.set,
                    cur.ways, cur.seq};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
