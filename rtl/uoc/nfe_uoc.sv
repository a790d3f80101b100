module nfe_uoc
  import nfe_pkg::*;
  import nfe_uoc_pkg::*;
#(
    // the build size overrides the package default of the same name
    // verilator lint_off VARHIDDEN
    parameter int unsigned UOC_SETS = nfe_pkg::UOC_SETS,
    // verilator lint_on VARHIDDEN
    parameter int unsigned WAYS = UOC_WAYS
) (
    input logic clk_i,
    input logic rst_i,
    nfe_csr_if.unit csr,
    nfe_redirect_if.unit redirect,
    nfe_inval_if.uoc inval,
    nfe_uoc_lookup_if.uoc lookup,
    nfe_uoc_align_if.uoc align,
    nfe_uop_wr_if.monitor build,
    nfe_uopq_wr_if.producer stream,
    output logic ev_miss_o
);

  localparam int unsigned SET_W = $clog2(UOC_SETS);
  localparam int unsigned CLEARS = 5;

  typedef logic [WAYS-1:0] way_mask_t;

  // tags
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
  logic load;
  logic [1:0][SET_W-1:0] load_set;
  way_mask_t [1:0] load_ways;
  uoc_tag_t [WAYS-1:0] bc_tag;
  logic [CLEARS-1:0] clr_valid;
  logic [CLEARS-1:0][SET_W-1:0] clr_set;
  way_mask_t [CLEARS-1:0] clr_ways;
  logic wr_valid;
  logic [SET_W-1:0] wr_set;
  logic [SLOT_W-1:0] wr_way;
  uoc_tag_t wr_tag;
  uoc_meta_t wr_meta;
  uoc_line_t wr_data;
  logic [UOC_SETS-1:0][WAYS-1:0] tag_valid;
  uoc_tag_t [UOC_SETS-1:0][WAYS-1:0] tag_state;

  nfe_uoc_tags #(
      .SETS  (UOC_SETS),
      .CLEARS(CLEARS),
      .WAYS  (WAYS)
  ) u_tags (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(redirect),
      .inval(inval),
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

  // decisions and the stream stage
  way_mask_t [1:0] rd_en;
  logic [1:0][DATA_ROW_W-1:0] rd_row;
  uoc_line_t [1:0][WAYS-1:0] rdata;
  way_mask_t [1:0] capture;
  ftq_idx_t load_idx;
  vaddr_t load_start;
  logic load_taken;
  vaddr_t load_target;
  logic [BLOCK_UOP_W-1:0] load_count;
  uoc_pick_t [BLOCK_UOPS-1:0] load_pick;
  logic [HIT_SEQ_W-1:0] load_seq;
  logic [STREAM_W-1:0][1:0][WAYS-1:0][LINE_UOPS-1:0] load_take;
  logic [STREAM_W-1:0][PAGE_OFF_W-1:0] load_page_off;
  logic [STREAM_W-1:0][OFF_W-1:0] load_offset;
  logic [HIT_SEQ_W-1:0] align_seq;
  logic [STREAM_DEPTH_W:0] out_count;
  way_mask_t [1:0] out_held;
  way_mask_t [1:0] out_last;
  logic [STREAM_DEPTH-1:0] out_valid;
  ftq_idx_t [STREAM_DEPTH-1:0] out_idx;
  logic [STREAM_DEPTH-1:0][1:0][SET_W-1:0] out_set;
  way_mask_t [STREAM_DEPTH-1:0][1:0] out_ways;
  logic brec_push;
  uoc_brec_t brec;
  localparam int unsigned LOCKS = 6;

  logic [LOCKS-1:0] lock_valid;
  logic [LOCKS-1:0][1:0][SET_W-1:0] lock_set;
  way_mask_t [LOCKS-1:0][1:0] lock_list;
  way_mask_t lock_ways;
  way_mask_t [1:0] data_busy;

  nfe_uoc_decide #(
      .SETS(UOC_SETS),
      .WAYS(WAYS)
  ) u_decide (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(redirect),
      .inval(inval),
      .lookup(lookup),
      .align(align),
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
      .load_take_o(load_take),
      .load_page_off_o(load_page_off),
      .load_offset_o(load_offset),
      .align_seq_o(align_seq),
      .out_count_i(out_count),
      .out_write_i(stream.valid),
      .out_held_i(out_held),
      .out_last_i(out_last),
      .brec_push_o(brec_push),
      .brec_o(brec),
      .lock_valid_o(lock_valid),
      .lock_set_o(lock_set),
      .lock_ways_o(lock_list),
      .data_busy_o(data_busy)
  );

  nfe_uoc_stream #(
      .SETS(UOC_SETS),
      .WAYS(WAYS)
  ) u_stream (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(redirect),
      .load_i(load),
      .load_idx_i(load_idx),
      .load_start_i(load_start),
      .load_taken_i(load_taken),
      .load_target_i(load_target),
      .load_count_i(load_count),
      .load_pick_i(load_pick),
      .load_set_i(load_set),
      .load_ways_i(load_ways),
      .load_seq_i(load_seq),
      .load_take_i(load_take),
      .load_page_off_i(load_page_off),
      .load_offset_i(load_offset),
      .align_seq_i(align_seq),
      .rdata_i(rdata),
      .capture_i(capture),
      .stream(stream),
      .count_o(out_count),
      .held_o(out_held),
      .last_o(out_last),
      .valid_o(out_valid),
      .idx_o(out_idx),
      .set_o(out_set),
      .ways_o(out_ways)
  );

  // ways of the build's set that blocks in flight or waiting hits will read
  function automatic way_mask_t ways_in(logic [1:0][SET_W-1:0] set, way_mask_t [1:0] ways,
                                        logic [SET_W-1:0] query);
    return ((set[0] == query) ? ways[0] : '0) | ((set[1] == query) ? ways[1] : '0);
  endfunction

  always_comb begin
    lock_ways = '0;
    for (int e = 0; e < LOCKS; e++) begin
      if (lock_valid[e]) lock_ways = lock_ways | ways_in(lock_set[e], lock_list[e], bc_set);
    end
    for (int e = 0; e < STREAM_DEPTH; e++) begin
      if (out_valid[e]) lock_ways = lock_ways | ways_in(out_set[e], out_ways[e], bc_set);
    end
  end

  // the tag read of the launched block
  assign lk_read = lookup.read;

  assign lk_set[0] = lookup.read_start[5+:SET_W];
  assign lk_set[1] = lookup.read_start[5+:SET_W] + SET_W'(1);

  // the miss event marks the decoded blocks that align takes
  assign ev_miss_o = align.dec_pop && !align.dec_hit;

  // build buffer
  nfe_uoc_build #(
      .SETS(UOC_SETS),
      .WAYS(WAYS)
  ) u_build (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(redirect),
      .inval(inval),
      .build(build),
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

  // micro-op data, one macro per bank and way; a write never meets a read of its macro, and the
  // build reads a line only from a macro that no lookup uses or holds
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar way = 0; way < WAYS; way++) begin : g_way
      logic write;
      logic fill_read;
      logic [DATA_ROW_W-1:0] row;
      logic [LINE_BITS-1:0] line_out;

      assign write = wr_valid && (wr_set[0] == bank[0]) && (wr_way == SLOT_W'(way));
      assign fill_read = fill_rd && (fill_rd_set[0] == bank[0]) && (fill_rd_way == SLOT_W'(way));

      always_comb begin
        row = rd_row[bank];
        if (write) row = DATA_ROW_W'(wr_set[SET_W-1:1]);
        else if (fill_read) row = DATA_ROW_W'(fill_rd_set[SET_W-1:1]);
      end

      nfe_ram_1rw #(
          .DEPTH(DATA_ROWS),
          .WIDTH(LINE_BITS)
      ) u_data (
          .clk_i(clk_i),
          .en_i(rd_en[bank][way] || write || fill_read),
          .we_i(write),
          .addr_i(row),
          .wdata_i(wr_data),
          .rdata_o(line_out)
      );

      assign rdata[bank][way] = line_out;
    end
  end

  // fetch control and translation reach the unit through the lookup, and the state ports serve the
  // bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{csr.enable, csr.boot_addr, csr.satp, csr.priv, csr.pmpcfg, csr.pmpaddr,
                    tag_valid, tag_state, out_idx};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
