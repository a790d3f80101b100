module nfe_icache
  import nfe_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    nfe_csr_if.unit csr,
    nfe_redirect_if.unit redirect,
    nfe_ftq_fetch_if.fetch ftq,
    nfe_ftq_rd_if.reader ftq_rd,
    nfe_itlb_if.fetch itlb_fetch,
    nfe_itlb_if.fetch itlb_prefetch,
    nfe_axi_rd_if.master axi,
    nfe_fetch_block_if.icache blk,
    nfe_inval_if.icache inval,
    nfe_uoc_lookup_if.icache uoc_lookup,
    output logic ev_miss_o
);

  localparam int unsigned LINE_W = PA_W - 6;
  localparam int unsigned HALF_W = IC_LINE_BYTES * 4;
  localparam int unsigned PLRU_W = IC_WAYS - 1;
  localparam int unsigned PEND_DEPTH = 4;
  localparam int unsigned PEND_COUNT_W = $clog2(PEND_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [LINE_W-1:0] line_t;

  typedef struct packed {
    ftq_idx_t ftq_idx;
    vaddr_t start;
    logic [BLOCK_BITS-1:0] data;
    logic fault;
    logic [CAUSE_W-1:0] cause;
    logic [OFF_W-1:0] fault_off;
    logic [1:0][IC_SET_W-1:0] line_set;
    logic [1:0][IC_WAY_W-1:0] line_way;
  } out_t;

  typedef struct packed {
    ftq_idx_t idx;
    vaddr_t   start;
  } pend_t;

  // tree plru, a node bit points to the half holding the victim
  function automatic logic [PLRU_W-1:0] plru_touch(logic [PLRU_W-1:0] bits,
                                                   logic [IC_WAY_W-1:0] way);
    logic [PLRU_W-1:0] next;
    next = bits;
    next[0] = !way[2];
    if (way[2]) next[2] = !way[1];
    else next[1] = !way[1];
    case (way[2:1])
      2'd0: next[3] = !way[0];
      2'd1: next[4] = !way[0];
      2'd2: next[5] = !way[0];
      default: next[6] = !way[0];
    endcase
    return next;
  endfunction

  function automatic logic [IC_WAY_W-1:0] plru_victim(logic [PLRU_W-1:0] bits);
    logic top;
    logic middle;
    logic bottom;
    top = bits[0];
    middle = top ? bits[2] : bits[1];
    case ({
      top, middle
    })
      2'd0: bottom = bits[3];
      2'd1: bottom = bits[4];
      2'd2: bottom = bits[5];
      default: bottom = bits[6];
    endcase
    return {top, middle, bottom};
  endfunction

  function automatic logic [IC_WAY_W-1:0] way_index(logic [IC_WAYS-1:0] onehot);
    logic [IC_WAY_W-1:0] index;
    index = '0;
    for (int w = 0; w < IC_WAYS; w++) begin
      if (onehot[w]) index = index | IC_WAY_W'(w);
    end
    return index;
  endfunction

  function automatic logic [IC_WAYS-1:0] tag_hits(
      logic [IC_WAYS-1:0] valid, logic [IC_WAYS-1:0][PPN_W-1:0] tags, logic [PPN_W-1:0] ppn);
    logic [IC_WAYS-1:0] hits;
    for (int w = 0; w < IC_WAYS; w++) hits[w] = valid[w] && (tags[w] == ppn);
    return hits;
  endfunction

  // redirects
  logic flush;
  logic fence_i;

  assign flush   = redirect.valid;
  assign fence_i = redirect.valid && (redirect.cause == CAUSE_FENCE_I);

  // tags, valid bits and plru in flops
  logic [IC_SETS-1:0][IC_WAYS-1:0] tag_valid_q;
  logic [IC_SETS-1:0][IC_WAYS-1:0][PPN_W-1:0] tag_q;
  logic [IC_SETS-1:0][PLRU_W-1:0] plru_q;

  // fill buffers
  logic demand_alloc;
  line_t demand_line;
  logic prefetch_alloc;
  line_t prefetch_line;
  logic fill_free_any;
  logic [AXI_ID_W-1:0] fill_free_id;
  logic [IC_FILL_BUFS-1:0] fill_busy;
  logic [IC_FILL_BUFS-1:0][LINE_W-1:0] fill_line;
  logic install_valid;
  line_t install_line;
  logic [IC_LINE_BYTES*8-1:0] install_data;
  logic [IC_FILL_BUFS-1:0] fill_release;
  logic [IC_FILL_BUFS-1:0] fill_release_error;

  nfe_icache_fill #(
      .LINE_W(LINE_W)
  ) u_fill (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .fence_i(fence_i),
      .user_i(csr.priv == PRIV_U),
      .demand_alloc_i(demand_alloc),
      .demand_line_i(demand_line),
      .prefetch_alloc_i(prefetch_alloc),
      .prefetch_line_i(prefetch_line),
      .free_any_o(fill_free_any),
      .free_id_o(fill_free_id),
      .busy_o(fill_busy),
      .line_o(fill_line),
      .install_valid_o(install_valid),
      .install_line_o(install_line),
      .install_data_o(install_data),
      .release_o(fill_release),
      .release_error_o(fill_release_error),
      .axi(axi)
  );

  // install of a completed fill
  logic [IC_SET_W-1:0] install_set;
  logic [PPN_W-1:0] install_tag;
  logic install_present;
  logic install_write;
  logic [IC_WAYS-1:0] install_free;
  logic [IC_WAY_W-1:0] install_way;

  assign install_set = install_line[IC_SET_W-1:0];
  assign install_tag = install_line[LINE_W-1:IC_SET_W];
  assign install_present = |tag_hits(tag_valid_q[install_set], tag_q[install_set], install_tag);
  assign install_write = install_valid && !install_present && !fence_i;

  always_comb begin
    install_free = ~tag_valid_q[install_set];
    install_way  = plru_victim(plru_q[install_set]);
    for (int w = IC_WAYS - 1; w >= 0; w--) begin
      if (install_free[w]) install_way = IC_WAY_W'(w);
    end
  end

  // line replacement and fence.i go to the micro-op cache in the same cycle
  always_comb begin
    inval.valid = 1'b0;
    inval.all   = 1'b0;
    inval.set   = install_set;
    inval.way   = install_way;
    if (fence_i) begin
      inval.valid = 1'b1;
      inval.all   = 1'b1;
    end else if (install_write && !install_free[install_way]) begin
      inval.valid = 1'b1;
    end
  end

  // line installed last cycle, not yet seen by a miss raised before it
  logic  last_install_valid_q;
  line_t last_install_line_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      last_install_valid_q <= 1'b0;
      last_install_line_q  <= '0;
    end else begin
      last_install_valid_q <= install_valid && !fence_i;
      last_install_line_q  <= install_line;
    end
  end

  // blocks taken from the ftq and not yet handed on
  pend_t [1:0] pend_peek;
  logic pend_full;
  logic pend_empty;
  logic [PEND_COUNT_W-1:0] pend_count;
  logic stopped_q;

  // tag stage
  logic f2_valid_q;
  ftq_idx_t f2_idx_q;
  vaddr_t f2_start_q;

  // output queue, entry 0 is the head
  out_t [OUT_DEPTH-1:0] out_q;
  logic [OUT_CNT_W-1:0] out_count_q;

  // demand miss, its fill buffer and an error on that line
  logic miss_valid_q;
  line_t miss_line_q;
  logic wait_valid_q;
  logic [AXI_ID_W-1:0] wait_id_q;
  line_t wait_line_q;
  logic error_valid_q;
  line_t error_line_q;

  // take from the ftq
  logic fetch_take;

  assign fetch_take = ftq.f_valid && !stopped_q && !flush && !rst_i && !pend_full;
  assign ftq.f_take = fetch_take;

  // launch of the data reads; the tag stage resolves the block one cycle later
  logic launch_queued;
  pend_t launch_pend;
  ftq_idx_t launch_idx;
  vaddr_t launch_start;
  logic launch;
  logic [IC_SET_W-1:0] launch_set;
  logic [IC_SET_W-1:0] launch_set_half0;

  assign launch_queued = pend_count > PEND_COUNT_W'(f2_valid_q);
  assign launch_pend = pend_peek[f2_valid_q];
  assign launch_idx = launch_queued ? launch_pend.idx : ftq.f_idx;
  assign launch_start = launch_queued ? launch_pend.start : ftq.f_start;

  // fill writes take the macros, so a launch waits for a cycle without an install
  assign launch = (launch_queued || fetch_take) && !flush && !stopped_q && !install_valid &&
      !miss_valid_q && !wait_valid_q &&
      ((out_count_q + OUT_CNT_W'(f2_valid_q)) < OUT_CNT_W'(OUT_DEPTH));

  // half 0 comes from the next line when the block starts in half 1
  assign launch_set = launch_start[11:6];
  assign launch_set_half0 = launch_start[5] ? launch_set + IC_SET_W'(1) : launch_set;

  // data macros, one per way and half
  logic [IC_WAYS-1:0][1:0][HALF_W-1:0] read_data;

  for (genvar way = 0; way < IC_WAYS; way++) begin : g_way
    for (genvar half = 0; half < 2; half++) begin : g_half
      logic write;
      assign write = install_write && (install_way == IC_WAY_W'(way));

      nfe_ram_1rw #(
          .DEPTH(IC_SETS),
          .WIDTH(HALF_W)
      ) u_data (
          .clk_i(clk_i),
          .en_i(launch || write),
          .we_i(write),
          .addr_i(write ? install_set : ((half == 0) ? launch_set_half0 : launch_set)),
          .wdata_i(install_data[half*HALF_W+:HALF_W]),
          .rdata_o(read_data[way][half])
      );
    end
  end

  // tag stage lookups
  logic [IC_SET_W-1:0] f2_set;
  logic [IC_SET_W-1:0] f2_set_next;
  logic [PPN_W-1:0] f2_ppn;
  logic [IC_WAYS-1:0] f2_hit;
  logic [IC_WAYS-1:0] f2_hit_next;
  logic [IC_WAY_W-1:0] f2_way;
  logic [IC_WAY_W-1:0] f2_way_next;
  logic f2_cross;
  line_t f2_line;
  line_t f2_line_next;

  assign itlb_fetch.req = f2_valid_q && !flush;
  assign itlb_fetch.vaddr = f2_start_q;
  assign ftq_rd.idx = f2_idx_q;

  assign f2_set = f2_start_q[11:6];
  assign f2_set_next = f2_set + IC_SET_W'(1);
  assign f2_ppn = itlb_fetch.ppn;
  assign f2_hit = tag_hits(tag_valid_q[f2_set], tag_q[f2_set], f2_ppn);
  assign f2_hit_next = tag_hits(tag_valid_q[f2_set_next], tag_q[f2_set_next], f2_ppn);
  assign f2_way = way_index(f2_hit);
  assign f2_way_next = way_index(f2_hit_next);
  assign f2_line = {f2_ppn, f2_set};
  assign f2_line_next = {f2_ppn, f2_set_next};

  // the final end decides whether the tail in the next line is needed
  assign f2_cross = f2_start_q[5] && (f2_set != '1) &&
      (({1'b0, f2_start_q[5:1]} + 6'(ftq_rd.pred.end_off)) >= 6'd32);

  // outcome of the tag stage
  logic f2_done;
  logic f2_miss;
  line_t f2_miss_line;
  logic f2_fault;
  logic [CAUSE_W-1:0] f2_cause;
  logic [OFF_W-1:0] f2_fault_off;

  always_comb begin
    f2_done = 1'b0;
    f2_miss = 1'b0;
    f2_miss_line = f2_line;
    f2_fault = 1'b0;
    f2_cause = EXC_INSTR_ACCESS_FAULT;
    f2_fault_off = '0;
    if (!f2_valid_q) begin
      f2_done = 1'b0;
    end else if (itlb_fetch.hit && itlb_fetch.fault) begin
      f2_done  = 1'b1;
      f2_fault = 1'b1;
      f2_cause = itlb_fetch.cause;
    end else if (!itlb_fetch.hit) begin
      f2_done = 1'b0;
    end else if (!(|f2_hit)) begin
      if (error_valid_q && (error_line_q == f2_line)) begin
        f2_done  = 1'b1;
        f2_fault = 1'b1;
      end else begin
        f2_miss = 1'b1;
      end
    end else if (f2_cross && !(|f2_hit_next)) begin
      if (error_valid_q && (error_line_q == f2_line_next)) begin
        f2_done = 1'b1;
        f2_fault = 1'b1;
        f2_fault_off = OFF_W'(6'd32 - {1'b0, f2_start_q[5:1]});
      end else begin
        f2_miss = 1'b1;
        f2_miss_line = f2_line_next;
      end
    end else begin
      f2_done = 1'b1;
    end
  end

  // way select and alignment of the block to its first parcel
  logic [HALF_W-1:0] half_first;
  logic [HALF_W-1:0] half_second;
  logic [2*HALF_W-1:0] window;
  out_t f2_out;

  always_comb begin
    half_first  = '0;
    half_second = '0;
    for (int w = 0; w < IC_WAYS; w++) begin
      if (f2_hit[w]) half_first = half_first | read_data[w][f2_start_q[5]];
      if (f2_start_q[5]) begin
        if (f2_hit_next[w]) half_second = half_second | read_data[w][0];
      end else begin
        if (f2_hit[w]) half_second = half_second | read_data[w][1];
      end
    end
    window = {half_second, half_first};

    f2_out.ftq_idx = f2_idx_q;
    f2_out.start = f2_start_q;
    f2_out.data = BLOCK_BITS'(window >> {f2_start_q[4:1], 4'b0});
    f2_out.fault = f2_fault;
    f2_out.cause = f2_cause;
    f2_out.fault_off = f2_fault_off;
    f2_out.line_set[0] = f2_set;
    f2_out.line_way[0] = f2_way;
    f2_out.line_set[1] = f2_cross ? f2_set_next : f2_set;
    f2_out.line_way[1] = f2_cross ? f2_way_next : f2_way;
  end

  // pending blocks
  logic out_push;
  logic out_pop;
  logic stop;

  assign out_push = f2_done && !flush;
  assign stop = out_push && f2_fault;

  // every block that leaves the tag stage is looked up in the micro-op cache
  assign uoc_lookup.valid = out_push;
  assign uoc_lookup.ftq_idx = f2_idx_q;
  assign uoc_lookup.start = f2_start_q;
  assign uoc_lookup.pred = ftq_rd.pred;
  assign uoc_lookup.fault = f2_fault;
  assign uoc_lookup.translated = (csr.satp[63:60] == SATP_SV39) && (csr.priv != PRIV_M);
  assign uoc_lookup.asid = csr.satp[59:44];
  assign uoc_lookup.level = itlb_fetch.level;
  assign uoc_lookup.global_page = itlb_fetch.global_page;
  assign uoc_lookup.line_cross = f2_cross;
  assign uoc_lookup.line_set = f2_out.line_set;
  assign uoc_lookup.line_way = f2_out.line_way;

  // the head stays queued until its tag stage is done, so a launch reads the entry behind it
  nfe_fifo #(
      .WIDTH($bits(pend_t)),
      .DEPTH(PEND_DEPTH),
      .PEEK (2)
  ) u_pend (
      .clk_i  (clk_i),
      .rst_i  (rst_i),
      .clear_i(flush || stop),
      .push_i (fetch_take),
      .data_i ({ftq.f_idx, ftq.f_start}),
      .pop_i  (out_push),
      .data_o (pend_peek),
      .full_o (pend_full),
      .empty_o(pend_empty),
      .count_o(pend_count)
  );

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      stopped_q <= 1'b0;
    end else if (flush) begin
      stopped_q <= 1'b0;
    end else if (stop) begin
      stopped_q <= 1'b1;
    end
  end

  // a block that fails the tag stage is read again from the pending queue
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      f2_valid_q <= 1'b0;
      f2_idx_q   <= '0;
      f2_start_q <= '0;
    end else begin
      f2_valid_q <= launch && !(f2_valid_q && !f2_done) && !stop;
      if (launch) begin
        f2_idx_q   <= launch_idx;
        f2_start_q <= launch_start;
      end
    end
  end

  // plru updates from hits and installs
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      plru_q <= '0;
    end else begin
      for (int s = 0; s < IC_SETS; s++) begin
        logic [PLRU_W-1:0] bits;
        bits = plru_q[s];
        if (out_push && !f2_fault && (f2_set == IC_SET_W'(s))) bits = plru_touch(bits, f2_way);
        if (out_push && !f2_fault && f2_cross && (f2_set_next == IC_SET_W'(s))) begin
          bits = plru_touch(bits, f2_way_next);
        end
        if (install_write && (install_set == IC_SET_W'(s))) bits = plru_touch(bits, install_way);
        plru_q[s] <= bits;
      end
    end
  end

  // tags and valid bits
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      tag_valid_q <= '0;
    end else if (fence_i) begin
      tag_valid_q <= '0;
    end else if (install_write) begin
      tag_valid_q[install_set][install_way] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (install_write) tag_q[install_set][install_way] <= install_tag;
  end

  // demand miss to fill buffer
  logic [IC_FILL_BUFS-1:0] miss_match;
  logic miss_matched;
  logic [AXI_ID_W-1:0] miss_match_id;
  logic miss_installed;

  always_comb begin
    miss_match_id = '0;
    for (int b = 0; b < IC_FILL_BUFS; b++) begin
      miss_match[b] = fill_busy[b] && (fill_line[b] == miss_line_q);
      if (miss_match[b]) miss_match_id = AXI_ID_W'(b);
    end
    miss_matched = |miss_match;
  end

  assign miss_installed = last_install_valid_q && (last_install_line_q == miss_line_q);
  assign demand_alloc = miss_valid_q && !miss_installed && !miss_matched && fill_free_any && !flush;
  assign demand_line = miss_line_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      miss_valid_q <= 1'b0;
      miss_line_q <= '0;
      wait_valid_q <= 1'b0;
      wait_id_q <= '0;
      wait_line_q <= '0;
      error_valid_q <= 1'b0;
      error_line_q <= '0;
    end else if (flush) begin
      miss_valid_q  <= 1'b0;
      wait_valid_q  <= 1'b0;
      error_valid_q <= 1'b0;
    end else begin
      if (f2_miss) begin
        miss_valid_q <= 1'b1;
        miss_line_q  <= f2_miss_line;
      end else if (miss_valid_q) begin
        if (miss_installed) begin
          miss_valid_q <= 1'b0;
        end else if (miss_matched) begin
          miss_valid_q <= 1'b0;
          if (fill_release[miss_match_id]) begin
            if (fill_release_error[miss_match_id]) begin
              error_valid_q <= 1'b1;
              error_line_q  <= miss_line_q;
            end
          end else begin
            wait_valid_q <= 1'b1;
            wait_id_q <= miss_match_id;
            wait_line_q <= miss_line_q;
          end
        end else if (demand_alloc) begin
          miss_valid_q <= 1'b0;
          wait_valid_q <= 1'b1;
          wait_id_q <= fill_free_id;
          wait_line_q <= miss_line_q;
        end
      end

      if (wait_valid_q && fill_release[wait_id_q]) begin
        wait_valid_q <= 1'b0;
        if (fill_release_error[wait_id_q]) begin
          error_valid_q <= 1'b1;
          error_line_q  <= wait_line_q;
        end
      end

      if (stop) error_valid_q <= 1'b0;
    end
  end

  assign ev_miss_o = miss_valid_q || wait_valid_q;

  // output queue
  always_ff @(posedge clk_i) begin
    if (rst_i || flush) begin
      out_count_q <= '0;
    end else begin
      out_count_q <= out_count_q + OUT_CNT_W'(out_push) - OUT_CNT_W'(out_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    out_t [OUT_DEPTH-1:0] entries;
    entries = out_q;
    if (out_pop) begin
      for (int i = 0; i < OUT_DEPTH - 1; i++) entries[i] = entries[i+1];
    end
    if (out_push) entries[out_count_q-OUT_CNT_W'(out_pop)] = f2_out;
    out_q <= entries;
  end

  assign out_pop = blk.valid && blk.ready;

  assign blk.valid = (out_count_q != '0) && !flush && !rst_i;
  assign blk.ftq_idx = out_q[0].ftq_idx;
  assign blk.start = out_q[0].start;
  assign blk.data = out_q[0].data;
  assign blk.fault = out_q[0].fault;
  assign blk.cause = out_q[0].cause;
  assign blk.fault_off = out_q[0].fault_off;
  assign blk.line_set = out_q[0].line_set;
  assign blk.line_way = out_q[0].line_way;

  // prefetch
  logic [1:0][LINE_W-1:0] probe_line;
  logic [1:0] probe_present;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      probe_present[k] = |tag_hits(
        tag_valid_q[probe_line[k][IC_SET_W-1:0]],
        tag_q[probe_line[k][IC_SET_W-1:0]],
        probe_line[k][LINE_W-1:IC_SET_W]
      );
    end
  end

  nfe_icache_prefetch #(
      .LINE_W(LINE_W)
  ) u_prefetch (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .flush_i(flush),
      .stop_i(stopped_q),
      .pf_valid_i(ftq.pf_valid),
      .pf_start_i(ftq.pf_start),
      .pf_end_i(ftq.pf_pred.end_off),
      .pf_take_o(ftq.pf_take),
      .fetch_take_i(fetch_take),
      .itlb(itlb_prefetch),
      .probe_line_o(probe_line),
      .probe_present_i(probe_present),
      .fill_busy_i(fill_busy),
      .fill_line_i(fill_line),
      .fill_free_any_i(fill_free_any),
      .demand_alloc_i(demand_alloc),
      .demand_line_i(demand_line),
      .alloc_o(prefetch_alloc),
      .alloc_line_o(prefetch_line)
  );

  // pc tag of the ftq entry is not needed, and the redirect fields other than valid and cause
  // belong to prediction and translation
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{
    csr.enable,
    csr.boot_addr,
    csr.satp[43:0],
    csr.pmpcfg,
    csr.pmpaddr,
    redirect.ftq_idx,
    redirect.offset,
    redirect.target,
    redirect.flush_all,
    redirect.kind,
    redirect.taken,
    redirect.rvc,
    redirect.br_target,
    redirect.sfence_vaddr,
    redirect.sfence_asid,
    redirect.sfence_rs1_zero,
    redirect.sfence_rs2_zero,
    redirect.halted,
    ftq_rd.start,
    ftq.pf_idx,
    ftq.pf_pred,
    pend_empty,
    f2_start_q[0]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
