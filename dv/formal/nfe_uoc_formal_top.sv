module nfe_uoc_formal_top
  import nfe_pkg::*;
  import nfe_uoc_pkg::*;
#(
    // smallest size at which lookups still share sets and compete for ways; the tag holds the
    // window above its low four bits, so fewer than 16 sets would lose address bits
    parameter  int unsigned SETS  = 16,
    parameter  int unsigned WAYS  = 2,
    localparam int unsigned SET_W = $clog2(SETS)
) (
    input logic clk_i,
    input logic rst_i,
    input logic redirect_valid,
    input redirect_cause_e redirect_cause,
    input logic redirect_flush_all,
    input ftq_idx_t redirect_ftq_idx,
    input logic [PC_W-1:0] sfence_vaddr,
    input logic [ASID_W-1:0] sfence_asid,
    input logic sfence_rs1_zero,
    input logic sfence_rs2_zero,
    input logic inval_valid,
    input logic inval_all,
    input logic [IC_SET_W-1:0] inval_set,
    input logic [IC_WAY_W-1:0] inval_way,
    input logic lookup_read,
    input vaddr_t lookup_read_start,
    input logic lookup_valid,
    input pred_t lookup_pred,
    input logic lookup_fault,
    input logic [ASID_W-1:0] lookup_asid,
    input logic lookup_cross,
    input logic [1:0][IC_WAY_W-1:0] lookup_way,
    input logic dec_pop,
    input logic dec_fix,
    input logic str_valid,
    input ftq_idx_t str_id,
    input logic str_straddle,
    input logic build_valid,
    input logic [UOPQ_IN_W-1:0] build_uop_v,
    input uop_t [UOPQ_IN_W-1:0] build_uop,
    input ftq_idx_t build_id,
    input logic build_end,
    input uoc_line_t [1:0][WAYS-1:0] rdata,
    input logic [STREAM_DEPTH_W:0] out_count,
    input logic out_write,
    input logic [1:0][WAYS-1:0] out_held,
    input logic [1:0][WAYS-1:0] out_last,
    input logic [STREAM_DEPTH-1:0] out_valid,
    input logic [STREAM_DEPTH-1:0][1:0][SET_W-1:0] out_set,
    input logic [STREAM_DEPTH-1:0][1:0][WAYS-1:0] out_ways
);

  localparam int unsigned IDS = 64;

  typedef logic [WAYS-1:0] way_mask_t;

  // blocks are numbered in lookup order, so an id comes back only after 64 lookups
  ftq_idx_t lookup_id;

  nfe_redirect_if u_redirect_if ();
  nfe_inval_if u_inval_if ();
  nfe_uoc_lookup_if u_lookup_if ();
  nfe_uoc_align_if u_align_if ();
  nfe_uop_wr_if u_build_if ();

  assign u_redirect_if.valid = redirect_valid;
  assign u_redirect_if.cause = redirect_cause;
  assign u_redirect_if.ftq_idx = redirect_ftq_idx;
  assign u_redirect_if.offset = '0;
  assign u_redirect_if.target = '0;
  assign u_redirect_if.flush_all = redirect_flush_all;
  assign u_redirect_if.inclusive = 1'b1;
  assign u_redirect_if.kind = BR_NONE;
  assign u_redirect_if.taken = 1'b0;
  assign u_redirect_if.rvc = 1'b0;
  assign u_redirect_if.br_target = '0;
  assign u_redirect_if.sfence_vaddr = sfence_vaddr;
  assign u_redirect_if.sfence_asid = sfence_asid;
  assign u_redirect_if.sfence_rs1_zero = sfence_rs1_zero;
  assign u_redirect_if.sfence_rs2_zero = sfence_rs2_zero;
  assign u_redirect_if.halted = 1'b0;

  assign u_inval_if.valid = inval_valid;
  assign u_inval_if.all = inval_all;
  assign u_inval_if.set = inval_set;
  assign u_inval_if.way = inval_way;

  // the tag stage follows the launch by one cycle and names the lines of the launched start
  logic read_q;
  vaddr_t lookup_start;

  always_ff @(posedge clk_i) begin
    read_q <= lookup_read && !rst_i;
    if (lookup_read) lookup_start <= lookup_read_start;
  end

  assume property (@(posedge clk_i) !lookup_valid || read_q);

  assign u_lookup_if.read = lookup_read;
  assign u_lookup_if.read_start = lookup_read_start;
  assign u_lookup_if.valid = lookup_valid;
  assign u_lookup_if.ftq_idx = lookup_id;
  assign u_lookup_if.start = lookup_start;
  assign u_lookup_if.pred = lookup_pred;
  assign u_lookup_if.fault = lookup_fault;
  assign u_lookup_if.translated = 1'b1;
  assign u_lookup_if.asid = lookup_asid;
  assign u_lookup_if.level = 2'd0;
  assign u_lookup_if.global_page = 1'b0;
  assign u_lookup_if.line_cross = lookup_cross;
  assign u_lookup_if.line_set[0] = lookup_start[11:6];
  assign u_lookup_if.line_set[1] = lookup_start[11:6] + IC_SET_W'(1);
  assign u_lookup_if.line_way = lookup_way;

  assign u_align_if.dec_pop = dec_pop;
  assign u_align_if.dec_fix = dec_fix;
  assign u_align_if.str_valid = str_valid;
  assign u_align_if.str_ftq_idx = str_id;
  assign u_align_if.str_straddle = str_straddle;

  assign u_build_if.valid = build_valid;
  assign u_build_if.ready = 1'b1;
  assign u_build_if.uop_v = build_uop_v;
  assign u_build_if.uop = build_uop;
  assign u_build_if.ftq_idx = build_id;
  assign u_build_if.block_end = build_end;

  // the unit without its data macros and stream stage, whose outputs are free inputs here
  logic lk_read;
  logic [1:0][SET_W-1:0] lk_set;
  way_mask_t [1:0] lk_valid;
  way_mask_t [1:0] lk_kill;
  uoc_tag_t [1:0][WAYS-1:0] lk_tag;
  uoc_meta_t [1:0][WAYS-1:0] lk_meta;
  logic [SET_W-1:0] bc_set;
  way_mask_t bc_valid;
  way_mask_t bc_used;
  logic age;
  logic [SET_W-1:0] age_set;
  logic [SLOT_W-1:0] age_way;
  logic fill_rd;
  logic [SET_W-1:0] fill_rd_set;
  logic [SLOT_W-1:0] fill_rd_way;
  uoc_tag_t [WAYS-1:0] bc_tag;
  logic [4:0] clr_valid;
  logic [4:0][SET_W-1:0] clr_set;
  way_mask_t [4:0] clr_ways;
  logic wr_valid;
  logic [SET_W-1:0] wr_set;
  logic [SLOT_W-1:0] wr_way;
  uoc_tag_t wr_tag;
  uoc_meta_t wr_meta;
  uoc_line_t wr_data;
  logic [SETS-1:0][WAYS-1:0] tag_valid;
  uoc_tag_t [SETS-1:0][WAYS-1:0] tag_state;
  way_mask_t [1:0] rd_en;
  logic [1:0][DATA_ROW_W-1:0] rd_row;
  way_mask_t [1:0] capture;
  logic load;
  logic [HIT_SEQ_W-1:0] load_seq;
  logic [HIT_SEQ_W-1:0] align_seq;
  ftq_idx_t load_idx;
  vaddr_t load_start;
  logic load_taken;
  vaddr_t load_target;
  logic [BLOCK_UOP_W-1:0] load_count;
  uoc_pick_t [BLOCK_UOPS-1:0] load_pick;
  logic [1:0][SET_W-1:0] load_set;
  way_mask_t [1:0] load_ways;
  logic brec_push;
  uoc_brec_t brec;
  logic [5:0] lock_valid;
  logic [5:0][1:0][SET_W-1:0] lock_set;
  way_mask_t [5:0][1:0] lock_list;
  way_mask_t lock_ways;
  way_mask_t [1:0] data_busy;

  nfe_uoc_tags #(
      .SETS  (SETS),
      .CLEARS(5),
      .WAYS  (WAYS)
  ) u_tags (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(u_redirect_if.unit),
      .inval(u_inval_if.uoc),
      .lk_read_i(lk_read),
      .lk_set_i(lk_set),
      .lk_valid_o(lk_valid),
      .lk_kill_o(lk_kill),
      .lk_tag_o(lk_tag),
      .lk_meta_o(lk_meta),
      .bc_set_i(bc_set),
      .bc_valid_o(bc_valid),
      .bc_used_o(bc_used),
      .bc_tag_o(bc_tag),
      .use_i(load),
      .use_set_i(load_set),
      .use_ways_i(load_ways),
      .age_i(age),
      .age_set_i(age_set),
      .age_way_i(age_way),
      .clr_valid_i(clr_valid),
      .clr_set_i(clr_set),
      .clr_ways_i(clr_ways),
      .wr_valid_i(wr_valid),
      .wr_set_i(wr_set),
      .wr_way_i(wr_way),
      .wr_tag_i(wr_tag),
      .wr_meta_i(wr_meta),
      .valid_o(tag_valid),
      .tag_o(tag_state)
  );

  nfe_uoc_decide #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_decide (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(u_redirect_if.unit),
      .inval(u_inval_if.uoc),
      .lookup(u_lookup_if.uoc),
      .align(u_align_if.uoc),
      .lk_valid_i(lk_valid),
      .lk_kill_i(lk_kill),
      .lk_tag_i(lk_tag),
      .lk_meta_i(lk_meta),
      .wr_valid_i(wr_valid),
      .wr_set_i(wr_set),
      .wr_way_i(wr_way),
      .clr_valid_o(clr_valid[3:0]),
      .clr_set_o(clr_set[3:0]),
      .clr_ways_o(clr_ways[3:0]),
      .rd_en_o(rd_en),
      .rd_row_o(rd_row),
      .rdata_i(rdata),
      .capture_o(capture),
      .load_o(load),
      .load_idx_o(load_idx),
      .load_start_o(load_start),
      .load_taken_o(load_taken),
      .load_target_o(load_target),
      .load_count_o(load_count),
      .load_pick_o(load_pick),
      .load_set_o(load_set),
      .load_ways_o(load_ways),
      .load_seq_o(load_seq),
      .align_seq_o(align_seq),
      .out_count_i(out_count),
      .out_write_i(out_write),
      .out_held_i(out_held),
      .out_last_i(out_last),
      .brec_push_o(brec_push),
      .brec_o(brec),
      .lock_valid_o(lock_valid),
      .lock_set_o(lock_set),
      .lock_ways_o(lock_list),
      .data_busy_o(data_busy)
  );

  // the build must not replace lines that blocks in flight or waiting hits read
  always_comb begin
    lock_ways = '0;
    for (int e = 0; e < 6; e++) begin
      if (lock_valid[e]) begin
        if (lock_set[e][0] == bc_set) lock_ways = lock_ways | lock_list[e][0];
        if (lock_set[e][1] == bc_set) lock_ways = lock_ways | lock_list[e][1];
      end
    end
    for (int e = 0; e < STREAM_DEPTH; e++) begin
      if (out_valid[e]) begin
        if (out_set[e][0] == bc_set) lock_ways = lock_ways | out_ways[e][0];
        if (out_set[e][1] == bc_set) lock_ways = lock_ways | out_ways[e][1];
      end
    end
  end

  // the tag read of the launched block
  assign lk_read = lookup_read;
  assign lk_set[0] = lookup_read_start[5+:SET_W];
  assign lk_set[1] = SET_W'(lookup_read_start[VA_W-1:5] + WIN_W'(1));

  nfe_uoc_build #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_build (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(u_redirect_if.unit),
      .inval(u_inval_if.uoc),
      .build(u_build_if.monitor),
      .brec_push_i(brec_push),
      .brec_i(brec),
      .bc_set_o(bc_set),
      .bc_valid_i(bc_valid),
      .bc_used_i(bc_used),
      .bc_tag_i(bc_tag),
      .lock_ways_i(lock_ways),
      .data_busy_i(data_busy),
      .wr_valid_o(wr_valid),
      .wr_set_o(wr_set),
      .wr_way_o(wr_way),
      .wr_tag_o(wr_tag),
      .wr_meta_o(wr_meta),
      .wr_data_o(wr_data),
      .clr_valid_o(clr_valid[4]),
      .clr_set_o(clr_set[4]),
      .clr_ways_o(clr_ways[4]),
      .age_o(age),
      .age_set_o(age_set),
      .age_way_o(age_way),
      .fill_rd_o(fill_rd),
      .fill_rd_set_o(fill_rd_set),
      .fill_rd_way_o(fill_rd_way),
      .rdata_i(rdata)
  );

  // the solver starts from an arbitrary state, so the first cycle is held in reset
  // verilator lint_off PROCASSINIT
  logic first_cycle = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) first_cycle <= 1'b0;

  assume property (@(posedge clk_i) !first_cycle || rst_i);

  // ghost of the I-cache reports since each lookup
  logic report_q;
  logic report_all_q;
  logic [IC_SET_W-1:0] report_set_q;
  logic [IC_WAY_W-1:0] report_way_q;
  logic [IDS-1:0] gone_q;
  logic [IDS-1:0][IC_SET_W-1:0] id_set_q;
  logic [IDS-1:0][1:0][IC_WAY_W-1:0] id_way_q;
  logic [IDS-1:0] id_cross_q;
  logic started_q;

  function automatic logic names(logic [IC_SET_W-1:0] set, logic crosses,
                                 logic [1:0][IC_WAY_W-1:0] way);
    return inval_valid && (inval_all || ((inval_set == set) && (inval_way == way[0])) ||
        (crosses && (inval_set == (set + IC_SET_W'(1))) && (inval_way == way[1])));
  endfunction

  always_ff @(posedge clk_i) begin
    if (rst_i) lookup_id <= '0;
    else if (lookup_valid) lookup_id <= lookup_id + ftq_idx_t'(1);
  end

  always_ff @(posedge clk_i) begin
    started_q <= !first_cycle;
    report_q <= inval_valid && !rst_i;
    report_all_q <= inval_all;
    report_set_q <= inval_set;
    report_way_q <= inval_way;
    for (int i = 0; i < IDS; i++) begin
      if (lookup_valid && (lookup_id == ftq_idx_t'(i))) begin
        gone_q[i] <= names(lookup_start[11:6], lookup_cross, lookup_way);
        id_set_q[i] <= lookup_start[11:6];
        id_way_q[i] <= lookup_way;
        id_cross_q[i] <= lookup_cross;
      end else if (names(id_set_q[i], id_cross_q[i], id_way_q[i])) begin
        gone_q[i] <= 1'b1;
      end
    end
  end


  // after a report no valid line names the reported line
  logic named;

  always_comb begin
    named = 1'b0;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        logic [IC_SET_W-1:0] line_set;
        line_set = {tag_state[s][w].vtag[2:0], 3'(s >> 1)};
        if (tag_valid[s][w] && report_q &&
            (report_all_q || ((line_set == report_set_q) && (tag_state[s][w].way_a == report_way_q)) ||
             (tag_state[s][w].has_b && ((line_set + IC_SET_W'(1)) == report_set_q) &&
              (tag_state[s][w].way_b == report_way_q)))) begin
          named = 1'b1;
        end
      end
    end
  end

  logic hit_gone;
  logic hit_gone_q;
  logic write_gone;

  // a hit is decided from reports up to its decision cycle, and loaded in the next cycle
  always_ff @(posedge clk_i) begin
    if (lookup_valid && (lookup_id == u_decide.cand.ftq_idx)) begin
      hit_gone_q <= names(lookup_start[11:6], lookup_cross, lookup_way);
    end else begin
      hit_gone_q <= gone_q[u_decide.cand.ftq_idx] ||
          names(id_set_q[u_decide.cand.ftq_idx], id_cross_q[u_decide.cand.ftq_idx],
                id_way_q[u_decide.cand.ftq_idx]);
    end
  end

  assign hit_gone = u_decide.load_q && hit_gone_q;
  assign write_gone = wr_valid && gone_q[u_build.wrec_q.ftq_idx];

  assert property (@(posedge clk_i) rst_i || !started_q || !named);
  assert property (@(posedge clk_i) rst_i || !started_q || !hit_gone);
  assert property (@(posedge clk_i) rst_i || !started_q || !write_gone);

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{rd_row, capture, load, load_idx, load_start, load_taken, load_target,
                    load_count, load_pick, load_set, load_ways, load_seq, align_seq, wr_data, rd_en,
                    fill_rd, fill_rd_set, fill_rd_way};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
