module nfe_ftq
  import nfe_pkg::*;
#(
    // the build size overrides the package default of the same name
    // verilator lint_off VARHIDDEN
    parameter int unsigned FTQ_DEPTH   = nfe_pkg::FTQ_DEPTH,
    parameter int unsigned TAGE_TABLES = nfe_pkg::TAGE_TABLES
    // verilator lint_on VARHIDDEN
) (
    input logic clk_i,
    input logic rst_i,
    nfe_redirect_if.unit redirect,
    nfe_bpu_ftq_if.ftq bpu,
    nfe_ftq_fetch_if.ftq fetch,
    nfe_ftq_rd_if.ftq rd_icache,
    nfe_ftq_rd_if.ftq rd_align,
    nfe_ftq_ctrl_if.ftq ctrl,
    output logic ev_full_o
);

  localparam ftq_idx_t LAST_IDX = ftq_idx_t'(FTQ_DEPTH - 1);
  // the register file takes only the depths that map onto a macro
  localparam int unsigned META_ROWS = (FTQ_DEPTH <= 32) ? 32 : 64;
  localparam int unsigned META_ADDR_W = $clog2(META_ROWS);

  // stored forms of the metadata and snapshot, without the tables that are not built
  typedef struct packed {
    logic [1:0] hit_way;
    logic [BTB_WAYS-1:0] set_valid;
    btb_entry_t entry;
    logic [BTB_SLOTS-1:0][1:0] bim_ctr;
    tage_meta_t [TAGE_TABLES-1:0] tage;
    ind_meta_t ind;
  } meta_row_t;

  typedef struct packed {
    logic [GHIST_PTR_W-1:0] ptr;
    tage_fold_t [TAGE_TABLES-1:0] fold;
    logic [IND_FOLD_W-1:0] ind_fold;
    logic [TAGE_TABLES-1:0][HIST_DROP-1:0] drop;
    logic [HIST_DROP-1:0] ind_drop;
    logic [RAS_PTR_W-1:0] ras_ptr;
    vaddr_t ras_top;
  } snap_row_t;

  function automatic meta_row_t meta_pack(meta_t meta);
    meta_row_t row;
    row.hit_way = meta.hit_way;
    row.set_valid = meta.set_valid;
    row.entry = meta.entry;
    row.bim_ctr = meta.bim_ctr;
    for (int t = 0; t < int'(TAGE_TABLES); t++) row.tage[t] = meta.tage[t];
    row.ind = meta.ind;
    return row;
  endfunction

  function automatic meta_t meta_unpack(meta_row_t row);
    meta_t meta;
    meta = '0;
    meta.hit_way = row.hit_way;
    meta.set_valid = row.set_valid;
    meta.entry = row.entry;
    meta.bim_ctr = row.bim_ctr;
    for (int t = 0; t < int'(TAGE_TABLES); t++) meta.tage[t] = row.tage[t];
    meta.ind = row.ind;
    return meta;
  endfunction

  // the indirect table's drop bits sit past the last tagged table in hist_t
  function automatic snap_row_t snap_pack(snap_t snap);
    snap_row_t row;
    row.ptr = snap.hist.ptr;
    for (int t = 0; t < int'(TAGE_TABLES); t++) begin
      row.fold[t] = snap.hist.fold[t];
      row.drop[t] = snap.hist.drop[t];
    end
    row.ind_fold = snap.hist.ind_fold;
    row.ind_drop = snap.hist.drop[TAGE_MAX_TABLES];
    row.ras_ptr  = snap.ras_ptr;
    row.ras_top  = snap.ras_top;
    return row;
  endfunction

  function automatic snap_t snap_unpack(snap_row_t row);
    snap_t snap;
    snap = '0;
    snap.hist.ptr = row.ptr;
    for (int t = 0; t < int'(TAGE_TABLES); t++) begin
      snap.hist.fold[t] = row.fold[t];
      snap.hist.drop[t] = row.drop[t];
    end
    snap.hist.ind_fold = row.ind_fold;
    snap.hist.drop[TAGE_MAX_TABLES] = row.ind_drop;
    snap.ras_ptr = row.ras_ptr;
    snap.ras_top = row.ras_top;
    return snap;
  endfunction

  // ring position with a lap bit for ordering compares
  typedef struct packed {
    logic lap;
    ftq_idx_t idx;
  } ptr_t;

  function automatic ptr_t ptr_inc(ptr_t ptr);
    ptr_t next;
    if (ptr.idx == LAST_IDX) begin
      next.lap = ~ptr.lap;
      next.idx = '0;
    end else begin
      next.lap = ptr.lap;
      next.idx = ptr.idx + 1'b1;
    end
    return next;
  endfunction

  // a is strictly younger than b
  function automatic logic ptr_after(ptr_t a, ptr_t b);
    if (a.lap == b.lap) return a.idx > b.idx;
    return a.idx <= b.idx;
  endfunction

  // place an index named by a port on the ring; every live entry lies at or after training
  function automatic ptr_t ptr_of(ftq_idx_t idx, ptr_t base);
    ptr_t ptr;
    ptr.idx = idx;
    ptr.lap = (idx >= base.idx) ? base.lap : ~base.lap;
    return ptr;
  endfunction

  ptr_t bpu_q;
  ptr_t prefetch_q;
  ptr_t fetch_q;
  ptr_t commit_q;
  ptr_t train_q;
  ptr_t bpu_d;
  ptr_t prefetch_d;
  ptr_t fetch_d;
  ptr_t commit_d;
  ptr_t train_d;

  vaddr_t [FTQ_DEPTH-1:0] start_q;
  pred_t [FTQ_DEPTH-1:0] pred_q;
  snap_row_t [FTQ_DEPTH-1:0] snap_q;
  resolved_t [FTQ_DEPTH-1:0] res_q;

  logic full;
  logic s0_accept;
  logic s1_write;
  logic fetch_bypass;
  logic prefetch_bypass;
  logic fetch_adv;
  logic prefetch_adv;
  logic train_adv;
  logic trap;

  ptr_t redirect_ptr;
  ptr_t restart_ptr;
  logic [OFF_W-1:0] cut_end;
  logic cut_taken;
  resolved_t cut_res;

  logic cm_any;
  ftq_idx_t cm_youngest_idx;
  logic cm_youngest_last;
  ptr_t cm_ptr;
  ptr_t commit_after_cm;

  logic [META_ADDR_W-1:0] meta_raddr;
  meta_row_t meta_rdata;

  // occupancy
  assign full = (bpu_q.idx == train_q.idx) && (bpu_q.lap != train_q.lap);
  assign s0_accept = bpu.s0_wr && !full && !redirect.valid;
  assign s1_write = bpu.s1_wr && !redirect.valid;

  assign bpu.s0_idx = bpu_q.idx;
  assign bpu.full = full;
  assign ctrl.empty = (bpu_q == train_q);
  assign ev_full_o = full;

  // redirect target entry and truncation
  assign redirect_ptr = ptr_of(redirect.ftq_idx, train_q);
  assign restart_ptr = ptr_inc(redirect_ptr);
  // a debug halt keeps its entry, which the redirect that ends the halt names again
  assign trap = redirect.valid && (redirect.cause inside {CAUSE_EXCEPTION, CAUSE_INTERRUPT});

  always_comb begin
    if (redirect.inclusive) begin
      cut_end = (redirect.offset == OFF_W'(BLOCK_PARCELS - 1)) ? redirect.offset : redirect.offset + OFF_W'(!redirect.rvc);
      cut_taken = (redirect.kind != BR_NONE) && redirect.taken;
    end else begin
      // an exclusion at offset 0 leaves nothing to deliver, and end 0 only keeps the field in range
      cut_end   = (redirect.offset == '0) ? '0 : redirect.offset - 1'b1;
      cut_taken = 1'b0;
    end

    cut_res.v = 1'b1;
    cut_res.offset = redirect.offset;
    cut_res.inclusive = redirect.inclusive;
    cut_res.kind = redirect.kind;
    cut_res.taken = redirect.taken;
    cut_res.rvc = redirect.rvc;
    cut_res.target = redirect.target;
    cut_res.br_target = redirect.br_target;
  end

  // s0 fills the free entry at bpu in every cycle with room, which keeps its late gate off the enables
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < FTQ_DEPTH; entry++) begin
      if (!full && bpu_q.idx == ftq_idx_t'(entry)) begin
        start_q[entry] <= bpu.s0_start;
        snap_q[entry]  <= snap_pack(bpu.s0_snap);
      end

      if (!full && bpu_q.idx == ftq_idx_t'(entry)) begin
        pred_q[entry] <= bpu.s0_pred;
      end else if (s1_write && bpu.s1_idx == ftq_idx_t'(entry)) begin
        pred_q[entry] <= bpu.s1_pred;
      end

      // the cut overrides an s1 rewrite of the same entry
      if (redirect.valid && redirect.ftq_idx == ftq_idx_t'(entry)) begin
        pred_q[entry].end_off <= cut_end;
        pred_q[entry].taken   <= cut_taken;
        pred_q[entry].target  <= redirect.target;
      end

      if (redirect.valid && redirect.ftq_idx == ftq_idx_t'(entry)) begin
        res_q[entry] <= cut_res;
      end else if (!full && bpu_q.idx == ftq_idx_t'(entry)) begin
        res_q[entry] <= '0;
      end
    end
  end

  // fetch and prefetch ports, with bypass data selected by the pointers alone
  // the fetch side drops both ports under a redirect, which therefore stays off their valids
  assign fetch_bypass = (fetch_q == bpu_q);
  assign prefetch_bypass = (prefetch_q == bpu_q);

  assign fetch.f_valid = (fetch_q != bpu_q) || (bpu.s0_wr && !full);
  assign fetch.f_idx = fetch_q.idx;
  assign fetch.f_start = fetch_bypass ? bpu.s0_start : start_q[fetch_q.idx];

  assign fetch.pf_valid = (prefetch_q != bpu_q) || (bpu.s0_wr && !full);
  assign fetch.pf_idx = prefetch_q.idx;
  assign fetch.pf_start = prefetch_bypass ? bpu.s0_start : start_q[prefetch_q.idx];
  assign fetch.pf_pred = prefetch_bypass ? bpu.s0_pred : pred_q[prefetch_q.idx];

  assign fetch_adv = fetch.f_take && fetch.f_valid && !redirect.valid;
  assign prefetch_adv = (fetch.pf_take && fetch.pf_valid && !redirect.valid) ||
      (fetch_adv && prefetch_q == fetch_q);

  // read ports
  // the I-cache tag stage meets s1 of the same block, so both reads bypass an s1 rewrite
  assign rd_icache.start = start_q[rd_icache.idx];
  assign rd_icache.pred = (bpu.s1_wr && bpu.s1_idx == rd_icache.idx) ? bpu.s1_pred : pred_q[rd_icache.idx];

  // nfe_align reads a block as it leaves the tag stage, which can be its s1 cycle
  assign rd_align.start = start_q[rd_align.idx];
  assign rd_align.pred = (bpu.s1_wr && bpu.s1_idx == rd_align.idx) ? bpu.s1_pred : pred_q[rd_align.idx];

  assign bpu.repair_start = start_q[redirect.ftq_idx];
  assign bpu.repair_pred = pred_q[redirect.ftq_idx];
  assign bpu.repair_snap = snap_unpack(snap_q[redirect.ftq_idx]);

  // training port
  assign ctrl.tr_valid = (train_q != commit_q);
  assign ctrl.tr_idx = train_q.idx;
  assign ctrl.tr_entry.start = start_q[train_q.idx];
  assign ctrl.tr_entry.pred = pred_q[train_q.idx];
  assign ctrl.tr_entry.meta = meta_unpack(meta_rdata);
  assign ctrl.tr_entry.snap = snap_unpack(snap_q[train_q.idx]);
  assign ctrl.tr_entry.res = res_q[train_q.idx];

  assign train_adv = ctrl.tr_take && ctrl.tr_valid;

  // youngest commit slot decides how far commit moves
  always_comb begin
    cm_any = 1'b0;
    cm_youngest_idx = '0;
    cm_youngest_last = 1'b0;
    for (int slot = 0; slot < COMMIT_W; slot++) begin
      if (ctrl.cm_valid[slot]) begin
        cm_any = 1'b1;
        cm_youngest_idx = ctrl.cm_idx[slot];
        cm_youngest_last = ctrl.cm_last[slot];
      end
    end
  end

  assign cm_ptr = cm_youngest_last ? ptr_inc(
      ptr_of(cm_youngest_idx, train_q)
  ) : ptr_of(
      cm_youngest_idx, train_q
  );
  assign commit_after_cm = (cm_any && ptr_after(cm_ptr, commit_q)) ? cm_ptr : commit_q;

  // next pointers, commits ahead of a redirect in the same cycle
  always_comb begin
    bpu_d = bpu_q;
    fetch_d = fetch_q;
    prefetch_d = prefetch_q;
    commit_d = commit_after_cm;
    train_d = train_q;

    if (s0_accept) bpu_d = ptr_inc(bpu_q);
    if (fetch_adv) fetch_d = ptr_inc(fetch_q);
    if (prefetch_adv) prefetch_d = ptr_inc(prefetch_q);
    if (train_adv) train_d = ptr_inc(train_q);

    // neither port advances under a redirect, so the clamp compares the registered pointers
    if (redirect.valid) begin
      bpu_d = restart_ptr;
      if (ptr_after(fetch_q, restart_ptr)) fetch_d = restart_ptr;
      if (ptr_after(prefetch_q, restart_ptr)) prefetch_d = restart_ptr;
      if (trap && ptr_after(restart_ptr, commit_after_cm)) commit_d = restart_ptr;
    end
  end

  // training metadata
  // the row of the next training entry is read in every cycle, so a waiting pointer reads
  // its entry again. a read in the cycle of an s1 write returns the old row, which training
  // never uses because an entry is released only after one of its micro-ops was delivered
  assign meta_raddr = META_ADDR_W'(train_d.idx);

  nfe_ram_1r1w #(
      .DEPTH(META_ROWS),
      .WIDTH($bits(meta_row_t))
  ) u_meta (
      .clk_i(clk_i),
      .re_i(1'b1),
      .raddr_i(meta_raddr),
      .rdata_o(meta_rdata),
      .we_i(s1_write),
      .waddr_i(META_ADDR_W'(bpu.s1_idx)),
      .wdata_i(meta_pack(bpu.s1_meta)),
      .wmask_i('1)
  );

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      bpu_q <= '0;
      prefetch_q <= '0;
      fetch_q <= '0;
      commit_q <= '0;
      train_q <= '0;
    end else begin
      bpu_q <= bpu_d;
      prefetch_q <= prefetch_d;
      fetch_q <= fetch_d;
      commit_q <= commit_d;
      train_q <= train_d;
    end
  end

endmodule
