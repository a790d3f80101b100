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
    input logic keep_i,

    // block taken from the decision this cycle
    input logic load_i,
    input ftq_idx_t load_idx_i,
    input vaddr_t load_start_i,
    input logic load_taken_i,
    input vaddr_t load_target_i,
    input logic [BLOCK_UOP_W-1:0] load_count_i,
    input uoc_pick_t [BLOCK_UOPS-1:0] load_pick_i,
    input logic [1:0][SET_W-1:0] load_set_i,
    input logic [1:0][WAYS-1:0] load_ways_i,

    // macro outputs, held while a block is in this stage
    input uoc_line_t [1:0][WAYS-1:0] rdata_i,

    nfe_uopq_wr_if.producer stream,

    output logic busy_o,
    output logic done_o,
    output logic load_done_o,
    output logic [1:0][SET_W-1:0] set_o,
    output logic [1:0][WAYS-1:0] ways_o
);

  logic busy_q;
  logic group_q;
  ftq_idx_t idx_q;
  vaddr_t start_q;
  logic taken_q;
  vaddr_t target_q;
  logic [BLOCK_UOP_W-1:0] count_q;
  uoc_pick_t [BLOCK_UOPS-1:0] pick_q;
  logic [1:0][SET_W-1:0] set_q;
  logic [1:0][WAYS-1:0] ways_q;

  logic flush;

  assign flush = redirect.valid && !keep_i;

  // block presented this cycle
  logic cur_valid;
  logic cur_group;
  ftq_idx_t cur_idx;
  vaddr_t cur_start;
  logic cur_taken;
  vaddr_t cur_target;
  logic [BLOCK_UOP_W-1:0] cur_count;
  uoc_pick_t [BLOCK_UOPS-1:0] cur_pick;

  // micro-ops of the block taken this cycle, from the macro outputs
  uoc_uop_t [BLOCK_UOPS-1:0] load_data;
  uoc_uop_t [BLOCK_UOPS-1:0] data_q;
  uoc_uop_t [BLOCK_UOPS-1:0] cur_data;

  always_comb begin
    for (int k = 0; k < BLOCK_UOPS; k++) begin
      logic bank;
      bank = load_start_i[5] ^ load_pick_i[k].parcel[4];
      load_data[k] = '0;
      for (int way = 0; way < WAYS; way++) begin
        for (int s = 0; s < LINE_UOPS; s++) begin
          if ((load_pick_i[k].way == SLOT_W'(way)) && (load_pick_i[k].slot == SLOT_W'(s))) begin
            load_data[k] = rdata_i[bank][way][s];
          end
        end
      end
    end
  end

  // a block taken while the stage is busy waits in the registers; one taken into an idle
  // stage goes to the queue in the same cycle
  assign cur_valid = busy_q || load_i;
  assign cur_group = busy_q ? group_q : 1'b0;
  assign cur_idx = busy_q ? idx_q : load_idx_i;
  assign cur_start = busy_q ? start_q : load_start_i;
  assign cur_taken = busy_q ? taken_q : load_taken_i;
  assign cur_target = busy_q ? target_q : load_target_i;
  assign cur_count = busy_q ? count_q : load_count_i;
  assign cur_pick = busy_q ? pick_q : load_pick_i;
  assign cur_data = busy_q ? data_q : load_data;

  // rebuild the micro-ops of one group
  logic [STREAM_W-1:0] lane_v;
  logic [STREAM_W-1:0] parity_unused;
  uop_t [STREAM_W-1:0] lane_uop;
  logic group_end;

  assign group_end = ({1'b0, cur_count} <= {2'b0, cur_group, 3'd0} + 6'(STREAM_W));

  always_comb begin
    for (int lane = 0; lane < STREAM_W; lane++) begin
      logic [BLOCK_UOP_W-1:0] position;
      logic [OFF_W-1:0] parcel;
      uoc_uop_t stored;
      logic [OFF_W-1:0] offset;
      logic [PAGE_OFF_W-1:0] page_off;

      position = {1'b0, cur_group, 3'd0} + BLOCK_UOP_W'(lane);
      parcel = cur_pick[position[3:0]].parcel[3:0];
      stored = cur_data[position[3:0]];
      offset = parcel - cur_start[4:1];
      page_off = cur_start[PAGE_OFF_W-1:0] + PAGE_OFF_W'({offset, 1'b0});

      lane_v[lane] = (position < cur_count) && !position[4];
      lane_uop[lane] = '0;
      lane_uop[lane].pc = {cur_start[VA_W-1:PAGE_OFF_W], page_off};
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
      lane_uop[lane].ftq_idx = cur_idx;
      lane_uop[lane].offset = offset;
      if (position + BLOCK_UOP_W'(1) == cur_count) begin
        lane_uop[lane].last = 1'b1;
        lane_uop[lane].pred_taken = cur_taken;
        lane_uop[lane].pred_target = cur_target;
      end
    end
  end

  // queue credit, from the registers alone while the stage is busy, because a new block is taken
  // on done_o. The free count saturates at a full group.
  logic credit;
  logic full_credit;
  logic [BLOCK_UOP_W-1:0] held_left;
  logic held_write;
  logic load_write;

  assign credit = !redirect.valid && !rst_i && stream.open;
  assign full_credit = (32'(stream.free) >= STREAM_W);
  assign held_left = count_q - {1'b0, group_q, 3'd0};
  assign held_write = busy_q && credit && (idx_q == stream.expect_idx) &&
      (full_credit || (held_left <= BLOCK_UOP_W'(stream.free)));
  assign load_write = load_i && !busy_q && credit && (load_idx_i == stream.expect_idx) &&
      (full_credit || (load_count_i <= BLOCK_UOP_W'(stream.free)));

  assign stream.held = cur_valid && !redirect.valid && !rst_i;
  assign stream.valid = held_write || load_write;
  assign stream.uop_v = lane_v;
  assign stream.uop = lane_uop;
  assign stream.ftq_idx = cur_idx;
  assign stream.block_end = group_end;

  logic accept;

  assign accept = stream.valid;
  assign done_o = held_write && ({1'b0, count_q} <= {2'b0, group_q, 3'd0} + 6'(STREAM_W));
  assign load_done_o = load_i && !busy_q && accept && group_end;

  always_ff @(posedge clk_i) begin
    if (rst_i || flush) begin
      busy_q  <= 1'b0;
      group_q <= 1'b0;
    end else if (busy_q && accept && group_end) begin
      busy_q  <= load_i;
      group_q <= 1'b0;
    end else if (cur_valid) begin
      if (accept) begin
        busy_q  <= !group_end;
        group_q <= !group_end;
      end else begin
        busy_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      data_q <= load_data;
      idx_q <= load_idx_i;
      start_q <= load_start_i;
      taken_q <= load_taken_i;
      target_q <= load_target_i;
      count_q <= load_count_i;
      pick_q <= load_pick_i;
      set_q <= load_set_i;
      ways_q <= load_ways_i;
    end
  end

  // data parity is checked before the decision
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^parity_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign busy_o = busy_q;
  assign set_o  = set_q;
  assign ways_o = ways_q;

endmodule
