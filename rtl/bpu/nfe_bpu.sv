// the FTQ owns its index space, so FTQ_DEPTH is not read here
/* verilator lint_off UNUSEDPARAM */
module nfe_bpu #(
    parameter int unsigned FTQ_DEPTH   = nfe_pkg::FTQ_DEPTH,
    parameter int unsigned TAGE_TABLES = nfe_pkg::TAGE_TABLES
) (
    input logic clk_i,
    input logic rst_i,
    nfe_csr_if.unit csr,
    nfe_redirect_if.unit redirect,
    nfe_bpu_ftq_if.bpu ftq,
    nfe_train_if.bpu train,
    output logic ev_override_o
);
  /* verilator lint_on UNUSEDPARAM */

  import nfe_pkg::*;

  localparam int unsigned UBTB_IDX_W = $clog2(UBTB_ENTRIES);
  localparam int unsigned BANK_W = $clog2(BTB_BANKS);
  localparam int unsigned STEPS = BLOCK_PARCELS + 1;
  localparam int unsigned BLOCK_BYTE_W = OFF_W + 1;
  localparam int unsigned LOW_W = BLOCK_BYTE_W + 1;
  localparam int unsigned HIGH_W = VA_W - LOW_W;

  // fall-through and push addresses are S + 2k with k at most 16, so they carry at
  // most once out of the low six bits. s0 registers both high halves and every low
  // sum to keep s1 free of adders.
  typedef struct packed {
    vaddr_t start;
    ftq_idx_t idx;
    logic [OFF_W:0] limit;
    logic [BLOCK_PARCELS-1:0] in_limit;
    vaddr_t seq_next;
    logic [HIGH_W-1:0] high;
    logic [HIGH_W-1:0] high_inc;
    logic [STEPS-1:0][LOW_W:0] low_step;
    logic ubtb_hit;
    logic [UBTB_IDX_W-1:0] ubtb_idx;
    hist_t hist;
    logic [HIST_CNT_W-1:0] s0_hist_cnt;
    logic s0_hist_taken;
  } s1_stage_t;

  logic started_q;
  logic s0_valid_q;
  vaddr_t s0_start_q;
  logic s1_valid_q;
  s1_stage_t s1_q;

  // s0 signals
  logic [OFF_W:0] s0_limit;
  logic s0_page_tail;
  vaddr_t s0_seq_next;
  logic [BANK_W-1:0] s0_bank;
  logic bank_conflict;
  logic s0_stall;
  logic s0_lookup;
  logic s0_wr;
  s1_stage_t s1_d;

  logic ubtb_hit;
  logic [UBTB_IDX_W-1:0] ubtb_idx;
  logic [OFF_W-1:0] ubtb_end_off;
  logic ubtb_taken;
  vaddr_t ubtb_target;
  logic [HIST_CNT_W-1:0] ubtb_hist_cnt;
  logic ubtb_hist_taken;

  // history before the s0 block and the update s0 predicts for it
  hist_t s0_hist;
  logic [GHIST_BUF-1:0] s0_ghist;
  logic [HIST_CNT_W-1:0] s0_hist_cnt;
  logic s0_hist_taken;

  logic succ_hit;
  pred_t succ_pred;
  logic s0_succ_used;
  vaddr_t s0_next;

  // s1 signals
  logic btb_hit;
  logic [BANK_W-1:0] btb_way;
  logic [BTB_WAYS-1:0] btb_set_valid;
  btb_entry_t btb_entry;
  logic [BTB_SLOTS-1:0] bim_taken;
  logic [BTB_SLOTS-1:0][1:0] bim_ctr;
  vaddr_t ras_top;
  snap_t ras_snap;
  tage_meta_t [TAGE_MAX_TABLES-1:0] tage_meta;
  logic ind_hit;
  vaddr_t ind_target;
  ind_meta_t ind_meta;

  vaddr_t step_addr[STEPS];
  logic [OFF_W:0] fall;
  logic [BTB_SLOTS-1:0] active;
  logic [BTB_SLOTS-1:0] take;
  vaddr_t [BTB_SLOTS-1:0] slot_next;

  logic [OFF_W-1:0] final_end;
  logic final_taken;
  logic final_slot;
  vaddr_t final_next;
  br_kind_e final_kind;
  logic [BTB_SLOTS-1:0] cond;
  logic [HIST_CNT_W-1:0] final_hist_cnt;
  logic final_hist_taken;
  logic hist_differs;
  logic s1_differs;
  logic s1_override;

  logic ras_push;
  logic ras_pop;
  vaddr_t ras_push_addr;
  logic repair_kind_valid;
  logic repair_push;
  logic repair_pop;
  vaddr_t repair_addr;
  logic [REPAIR_CNT_W-1:0] repair_hist_cnt;
  logic repair_hist_taken;

  // s0 sequential successor and block limit
  assign s0_limit = block_limit(s0_start_q);
  assign s0_page_tail = &s0_start_q[PAGE_OFF_W-1:BLOCK_BYTE_W];
  assign s0_seq_next = s0_page_tail ?
      {s0_start_q[VA_W-1:PAGE_OFF_W] + 1'b1, PAGE_OFF_W'(0)} :
      {s0_start_q[VA_W-1:BLOCK_BYTE_W] + 1'b1, s0_start_q[BLOCK_BYTE_W-1:0]};

  // bank replay and stalls
  assign s0_bank = pred_bank(s0_start_q);
  // bimodal and tagged writes have a port of their own and never take the bank
  assign bank_conflict = (train.btb_we && (train.btb_set[BANK_W-1:0] == s0_bank))
      || (train.ind_we && (train.ind_idx[BANK_W-1:0] == s0_bank));
  assign s0_stall = ftq.full || bank_conflict || redirect.halted;
  assign s0_lookup = s0_valid_q && !bank_conflict;
  assign s0_wr = s0_valid_q && !s0_stall && !s1_override && !redirect.valid;

  // micro-btb
  nfe_ubtb u_ubtb (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .lookup_start_i(s0_start_q),
      .lookup_used_i(s0_wr),
      .hit_o(ubtb_hit),
      .hit_idx_o(ubtb_idx),
      .end_off_o(ubtb_end_off),
      .taken_o(ubtb_taken),
      .target_o(ubtb_target),
      .hist_cnt_o(ubtb_hist_cnt),
      .hist_taken_o(ubtb_hist_taken),
      .wr_i(s1_override),
      .wr_hit_i(s1_q.ubtb_hit),
      .wr_hit_idx_i(s1_q.ubtb_idx),
      .wr_start_i(s1_q.start),
      .wr_end_off_i(final_end),
      .wr_taken_i(final_taken),
      .wr_target_i(final_next),
      .wr_hist_cnt_i(final_hist_cnt),
      .wr_hist_taken_i(final_hist_taken)
  );

  // global history, advanced by s0 and restored by override and repair
  nfe_tage_hist #(
      .TAGE_TABLES(TAGE_TABLES)
  ) u_hist (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .hist_o(s0_hist),
      .ghist_o(s0_ghist),
      .advance_i(s0_wr),
      .advance_cnt_i(s0_hist_cnt),
      .advance_taken_i(s0_hist_taken),
      .override_i(s1_override),
      .override_hist_i(s1_q.hist),
      .override_cnt_i(final_hist_cnt),
      .override_taken_i(final_hist_taken),
      .repair_i(redirect.valid),
      .repair_hist_i(ftq.repair_snap.hist),
      .repair_cnt_i(repair_hist_cnt),
      .repair_taken_i(repair_hist_taken)
  );

  // successor table beside the main btb
  nfe_succ u_succ (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .lookup_i(s0_lookup),
      .s0_start_i(s0_start_q),
      .s0_wr_i(s0_wr),
      .s1_valid_i(s1_valid_q),
      .s1_start_i(s1_q.start),
      .flush_i(redirect.valid),
      .hit_o(succ_hit),
      .pred_o(succ_pred),
      .override_i(s1_override),
      .override_pred_i(ftq.s1_pred)
  );

  // s0 prediction to the ftq: micro-btb, then successor hint, then sequential
  always_comb begin
    ftq.s0_pred = '0;
    if (ubtb_hit) begin
      ftq.s0_pred.end_off = ubtb_end_off;
      ftq.s0_pred.taken = ubtb_taken;
      ftq.s0_pred.target = ubtb_target;
      ftq.s0_pred.hist_cnt = ubtb_hist_cnt;
      ftq.s0_pred.hist_taken = ubtb_hist_taken;
    end else if (succ_hit) begin
      ftq.s0_pred = succ_pred;
    end else begin
      ftq.s0_pred.end_off = OFF_W'(s0_limit - 1'b1);
      ftq.s0_pred.target  = s0_seq_next;
    end
  end

  assign s0_next = ftq.s0_pred.target;
  assign s0_succ_used = s0_wr && !ubtb_hit && succ_hit;

  assign ftq.s0_wr = s0_wr;
  assign ftq.s0_start = s0_start_q;
  assign ftq.s0_ghist = s0_ghist;

  always_comb begin
    ftq.s0_snap = ras_snap;
    ftq.s0_snap.hist = s0_hist;
  end

  // history update that s0 predicts, from the same source as the next start
  assign s0_hist_cnt   = ftq.s0_pred.hist_cnt;
  assign s0_hist_taken = ftq.s0_pred.hist_taken;

  // s0 state
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      started_q  <= 1'b0;
      s0_valid_q <= 1'b0;
      s0_start_q <= '0;
    end else if (redirect.valid) begin
      started_q  <= 1'b1;
      s0_valid_q <= (redirect.cause != CAUSE_DEBUG_HALT);
      s0_start_q <= redirect.target;
    end else if (s1_override) begin
      s0_valid_q <= 1'b1;
      s0_start_q <= final_next;
    end else if (s0_valid_q) begin
      if (!s0_stall) begin
        s0_start_q <= s0_next;
      end
    end else if (!started_q && csr.enable) begin
      started_q  <= 1'b1;
      s0_valid_q <= 1'b1;
      s0_start_q <= csr.boot_addr[VA_W-1:0];
    end
  end

  // s0 precompute for s1
  always_comb begin
    s1_d.start = s0_start_q;
    s1_d.idx = ftq.s0_idx;
    s1_d.limit = s0_limit;
    s1_d.seq_next = s0_seq_next;
    s1_d.high = s0_start_q[VA_W-1:LOW_W];
    s1_d.high_inc = s0_start_q[VA_W-1:LOW_W] + 1'b1;
    s1_d.ubtb_hit = ubtb_hit;
    s1_d.ubtb_idx = ubtb_idx;
    s1_d.hist = s0_hist;
    s1_d.s0_hist_cnt = s0_hist_cnt;
    s1_d.s0_hist_taken = s0_hist_taken;
    for (int e = 0; e < BLOCK_PARCELS; e++) begin
      s1_d.in_limit[e] = (OFF_W + 1)'(e) < s0_limit;
    end
    for (int k = 0; k < STEPS; k++) begin
      s1_d.low_step[k] = {1'b0, s0_start_q[LOW_W-1:0]} + (LOW_W + 1)'(2 * k);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_wr;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_wr) begin
      s1_q <= s1_d;
    end
  end

  // main btb, bimodal base and return stack
  nfe_btb u_btb (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .lookup_i(s0_lookup),
      .lookup_start_i(s0_start_q),
      .s1_start_i(s1_q.start),
      .hit_o(btb_hit),
      .hit_way_o(btb_way),
      .set_valid_o(btb_set_valid),
      .entry_o(btb_entry),
      .train_we_i(train.btb_we),
      .train_set_i(train.btb_set),
      .train_way_i(train.btb_way),
      .train_entry_i(train.btb_entry)
  );

  nfe_tage #(
      .TAGE_TABLES(TAGE_TABLES)
  ) u_tage (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .lookup_i(s0_lookup),
      .lookup_start_i(s0_start_q),
      .lookup_fold_i(s0_hist.fold),
      .taken_o(bim_taken),
      .bim_ctr_o(bim_ctr),
      .meta_o(tage_meta),
      .train_we_i(train.bim_we),
      .train_idx_i(train.bim_idx),
      .train_ctr_i(train.bim_ctr),
      .tage_we_i(train.tage_we),
      .tage_idx_i(train.tage_idx),
      .tage_entry_i(train.tage_entry)
  );

  nfe_ras_ind u_ras_ind (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .lookup_i(s0_lookup),
      .lookup_start_i(s0_start_q),
      .lookup_fold_i(s0_hist.ind_fold),
      .ind_hit_o(ind_hit),
      .ind_target_o(ind_target),
      .ind_meta_o(ind_meta),
      .ind_we_i(train.ind_we),
      .ind_idx_i(train.ind_idx),
      .ind_entry_i(train.ind_entry),
      .push_i(ras_push),
      .pop_i(ras_pop),
      .push_addr_i(ras_push_addr),
      .repair_i(redirect.valid),
      .repair_snap_i(ftq.repair_snap),
      .repair_push_i(repair_push),
      .repair_pop_i(repair_pop),
      .repair_addr_i(repair_addr),
      .top_o(ras_top),
      .snap_o(ras_snap)
  );

  // s1 fall-through addresses
  always_comb begin
    for (int k = 0; k < STEPS; k++) begin
      step_addr[k] = {
        s1_q.low_step[k][LOW_W] ? s1_q.high_inc : s1_q.high, s1_q.low_step[k][LOW_W-1:0]
      };
    end
  end

  assign fall = (btb_entry.ft < s1_q.limit) ? btb_entry.ft : s1_q.limit;

  // active and taken slots
  always_comb begin
    for (int i = 0; i < BTB_SLOTS; i++) begin
      active[i] = btb_hit && btb_entry.slot[i].v
          && ({1'b0, btb_entry.slot[i].end_off} < btb_entry.ft)
          && s1_q.in_limit[btb_entry.slot[i].end_off];
      take[i] = active[i] && ((btb_entry.slot[i].kind != BR_COND) || bim_taken[i]);
      cond[i] = active[i] && (btb_entry.slot[i].kind == BR_COND);
      if (btb_entry.slot[i].kind == BR_RET) begin
        slot_next[i] = ras_top;
      end else if (ind_hit
          && ((btb_entry.slot[i].kind == BR_IND) || (btb_entry.slot[i].kind == BR_ICALL))) begin
        slot_next[i] = ind_target;
      end else begin
        slot_next[i] = btb_entry.slot[i].target;
      end
    end
  end

  // one history bit per cond slot up to the first taken one
  assign final_hist_cnt = HIST_CNT_W'(cond[0]) + HIST_CNT_W'(cond[1] && !take[0]);
  assign final_hist_taken = (cond[0] && take[0]) || (cond[1] && take[1] && !take[0]);
  assign hist_differs = (final_hist_cnt != s1_q.s0_hist_cnt)
      || (final_hist_taken != s1_q.s0_hist_taken);

  // final prediction
  always_comb begin
    final_taken = 1'b0;
    final_slot  = 1'b0;
    final_kind  = BR_NONE;
    if (take[0]) begin
      final_taken = 1'b1;
      final_kind  = btb_entry.slot[0].kind;
      final_end   = btb_entry.slot[0].end_off;
      final_next  = slot_next[0];
    end else if (take[1]) begin
      final_taken = 1'b1;
      final_slot  = 1'b1;
      final_kind  = btb_entry.slot[1].kind;
      final_end   = btb_entry.slot[1].end_off;
      final_next  = slot_next[1];
    end else if (btb_hit) begin
      final_end  = OFF_W'(fall - 1'b1);
      final_next = step_addr[fall];
    end else begin
      final_end  = OFF_W'(s1_q.limit - 1'b1);
      final_next = s1_q.seq_next;
    end
  end

  // the ports to the FTQ and nfe_ctrl leave the redirect out, since both drop s1 under a redirect
  // themselves, and the return stack lets a repair win over a push or pop
  assign s1_differs = s1_valid_q && ((final_next != s0_start_q) || hist_differs);
  assign s1_override = s1_differs && !redirect.valid;

  always_comb begin
    ftq.s1_pred = '0;
    ftq.s1_pred.end_off = final_end;
    ftq.s1_pred.taken = final_taken;
    ftq.s1_pred.taken_slot = final_slot;
    ftq.s1_pred.target = final_next;
    ftq.s1_pred.btb_hit = btb_hit;
    ftq.s1_pred.hist_cnt = final_hist_cnt;
    ftq.s1_pred.hist_taken = final_hist_taken;
    if (btb_hit) begin
      ftq.s1_pred.slot = btb_entry.slot;
      for (int i = 0; i < BTB_SLOTS; i++) begin
        ftq.s1_pred.slot[i].v = active[i];
      end
    end
  end

  // counters are reported for active cond slots only, since others may never have been written
  always_comb begin
    ftq.s1_meta = '0;
    ftq.s1_meta.hit_way = btb_way;
    ftq.s1_meta.set_valid = btb_set_valid;
    ftq.s1_meta.tage = tage_meta;
    ftq.s1_meta.ind = ind_meta;
    if (btb_hit) begin
      ftq.s1_meta.entry = btb_entry;
    end
    for (int i = 0; i < BTB_SLOTS; i++) begin
      if (active[i] && (btb_entry.slot[i].kind == BR_COND)) begin
        ftq.s1_meta.bim_ctr[i] = bim_ctr[i];
      end
    end
  end

  assign ftq.s1_wr = s1_valid_q;
  assign ftq.s1_idx = s1_q.idx;
  assign ftq.s1_override = s1_differs;
  assign ev_override_o = s1_differs;

  // return stack update by the final prediction
  assign ras_push = s1_valid_q && final_taken &&
      ((final_kind == BR_CALL) || (final_kind == BR_ICALL));
  assign ras_pop = s1_valid_q && final_taken && (final_kind == BR_RET);
  assign ras_push_addr = step_addr[(OFF_W+1)'(final_end)+1'b1];

  // repair of the named instruction
  assign repair_kind_valid = redirect.inclusive
      && ((redirect.cause == CAUSE_MISPREDICT) || (redirect.cause == CAUSE_PREDECODE));
  assign repair_push = repair_kind_valid
      && ((redirect.kind == BR_CALL) || (redirect.kind == BR_ICALL));
  assign repair_pop = repair_kind_valid && (redirect.kind == BR_RET);
  // history repair: a zero for each predicted cond slot before the offset, then
  // the named branch's direction
  always_comb begin
    logic named_cond;
    named_cond = redirect.inclusive && (redirect.kind == BR_COND);
    repair_hist_cnt = REPAIR_CNT_W'(named_cond);
    for (int i = 0; i < BTB_SLOTS; i++) begin
      if (ftq.repair_pred.slot[i].v && (ftq.repair_pred.slot[i].kind == BR_COND)
          && (ftq.repair_pred.slot[i].end_off < redirect.offset)) begin
        repair_hist_cnt = repair_hist_cnt + 1'b1;
      end
    end
    repair_hist_taken = named_cond && redirect.taken;
  end

  assign repair_addr = ftq.repair_start
      + VA_W'({redirect.offset, 1'b0}) + (redirect.rvc ? VA_W'(2) : VA_W'(4));

endmodule
