module nfe_bpu_equiv_top
  import nfe_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    input logic csr_enable,
    input logic [PC_W-1:0] csr_boot_addr,
    input logic redirect_valid,
    input redirect_cause_e redirect_cause,
    input ftq_idx_t redirect_ftq_idx,
    input logic [OFF_W-1:0] redirect_offset,
    input vaddr_t redirect_target,
    input logic redirect_inclusive,
    input br_kind_e redirect_kind,
    input logic redirect_taken,
    input logic redirect_rvc,
    input logic redirect_halted,
    input ftq_idx_t ftq_s0_idx,
    input logic ftq_full,
    input vaddr_t ftq_repair_start,
    input pred_t ftq_repair_pred,
    input snap_t ftq_repair_snap,
    input logic train_btb_we,
    input logic [BTB_SET_W-1:0] train_btb_set,
    input logic [1:0] train_btb_way,
    input btb_entry_t train_btb_entry,
    input logic [BTB_SLOTS-1:0] train_bim_we,
    input logic [BIM_IDX_W-1:0] train_bim_idx,
    input logic [BTB_SLOTS-1:0][1:0] train_bim_ctr,
    input logic [TAGE_MAX_TABLES-1:0][BTB_SLOTS-1:0] train_tage_we,
    input logic [TAGE_MAX_TABLES-1:0][TAGE_IDX_W-1:0] train_tage_idx,
    input tage_entry_t [TAGE_MAX_TABLES-1:0][BTB_SLOTS-1:0] train_tage_entry,
    input logic train_ind_we,
    input logic [IND_IDX_W-1:0] train_ind_idx,
    input ind_entry_t train_ind_entry
);

  // both copies read one set of interfaces, so they see the same inputs
  nfe_csr_if u_csr_if ();
  nfe_redirect_if u_redirect_if ();
  nfe_train_if u_train_if ();
  nfe_bpu_ftq_if original ();
  nfe_bpu_ftq_if mutant ();

  assign u_csr_if.enable = csr_enable;
  assign u_csr_if.boot_addr = csr_boot_addr;
  assign u_csr_if.satp = '0;
  assign u_csr_if.priv = '0;
  assign u_csr_if.pmpcfg = '0;
  assign u_csr_if.pmpaddr = '0;

  assign u_redirect_if.valid = redirect_valid;
  assign u_redirect_if.cause = redirect_cause;
  assign u_redirect_if.ftq_idx = redirect_ftq_idx;
  assign u_redirect_if.offset = redirect_offset;
  assign u_redirect_if.target = redirect_target;
  assign u_redirect_if.target_wide = 1'b0;
  assign u_redirect_if.target_high = '0;
  assign u_redirect_if.flush_all = 1'b0;
  assign u_redirect_if.inclusive = redirect_inclusive;
  assign u_redirect_if.kind = redirect_kind;
  assign u_redirect_if.taken = redirect_taken;
  assign u_redirect_if.rvc = redirect_rvc;
  assign u_redirect_if.br_target = '0;
  assign u_redirect_if.sfence_vaddr = '0;
  assign u_redirect_if.sfence_asid = '0;
  assign u_redirect_if.sfence_rs1_zero = 1'b0;
  assign u_redirect_if.sfence_rs2_zero = 1'b0;
  assign u_redirect_if.halted = redirect_halted;

  assign u_train_if.btb_we = train_btb_we;
  assign u_train_if.btb_set = train_btb_set;
  assign u_train_if.btb_way = train_btb_way;
  assign u_train_if.btb_entry = train_btb_entry;
  assign u_train_if.bim_we = train_bim_we;
  assign u_train_if.bim_idx = train_bim_idx;
  assign u_train_if.bim_ctr = train_bim_ctr;
  assign u_train_if.tage_we = train_tage_we;
  assign u_train_if.tage_idx = train_tage_idx;
  assign u_train_if.tage_entry = train_tage_entry;
  assign u_train_if.ind_we = train_ind_we;
  assign u_train_if.ind_idx = train_ind_idx;
  assign u_train_if.ind_entry = train_ind_entry;

  assign original.s0_idx = ftq_s0_idx;
  assign original.full = ftq_full;
  assign original.repair_start = ftq_repair_start;
  assign original.repair_pred = ftq_repair_pred;
  assign original.repair_snap = ftq_repair_snap;
  assign mutant.s0_idx = ftq_s0_idx;
  assign mutant.full = ftq_full;
  assign mutant.repair_start = ftq_repair_start;
  assign mutant.repair_pred = ftq_repair_pred;
  assign mutant.repair_snap = ftq_repair_snap;

  logic original_override;
  logic mutant_override;

  nfe_bpu u_original (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .csr(u_csr_if.unit),
      .redirect(u_redirect_if.unit),
      .ftq(original.bpu),
      .train(u_train_if.bpu),
      .ev_override_o(original_override)
  );

  nfe_bpu_mutant u_mutant (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .csr(u_csr_if.unit),
      .redirect(u_redirect_if.unit),
      .ftq(mutant.bpu),
      .train(u_train_if.bpu),
      .ev_override_o(mutant_override)
  );

  // outputs, with s1_pred and s1_meta compared only under s1_wr, as the FTQ and the
  // successor table read them
  logic same_outputs;

  assign same_outputs = (original_override == mutant_override)
      && (original.s0_wr == mutant.s0_wr) && (original.s0_start == mutant.s0_start)
      && (original.s0_pred == mutant.s0_pred) && (original.s0_snap == mutant.s0_snap)
      && (original.s0_ghist == mutant.s0_ghist) && (original.s1_wr == mutant.s1_wr)
      && (original.s1_idx == mutant.s1_idx) && (original.s1_override == mutant.s1_override)
      && (!original.s1_wr
          || ((original.s1_pred == mutant.s1_pred) && (original.s1_meta == mutant.s1_meta)));

  // the arrays and predictors are shared. Their outputs are free but equal in both copies,
  // so their inputs must stay equal, four data inputs only while their enable is set.
  logic same_btb_out;
  logic same_tage_out;
  logic same_ras_ind_out;
  logic same_ubtb_out;
  logic same_succ_out;
  logic same_hist_out;
  logic same_inputs;

  assign same_btb_out = (u_original.u_btb.hit_o == u_mutant.u_btb.hit_o)
      && (u_original.u_btb.hit_way_o == u_mutant.u_btb.hit_way_o)
      && (u_original.u_btb.set_valid_o == u_mutant.u_btb.set_valid_o)
      && (u_original.u_btb.entry_o == u_mutant.u_btb.entry_o);
  assign same_tage_out = (u_original.u_tage.taken_o == u_mutant.u_tage.taken_o)
      && (u_original.u_tage.bim_ctr_o == u_mutant.u_tage.bim_ctr_o)
      && (u_original.u_tage.meta_o == u_mutant.u_tage.meta_o);
  assign same_ras_ind_out = (u_original.u_ras_ind.ind_hit_o == u_mutant.u_ras_ind.ind_hit_o)
      && (u_original.u_ras_ind.ind_target_o == u_mutant.u_ras_ind.ind_target_o)
      && (u_original.u_ras_ind.ind_meta_o == u_mutant.u_ras_ind.ind_meta_o)
      && (u_original.u_ras_ind.top_o == u_mutant.u_ras_ind.top_o)
      && (u_original.u_ras_ind.snap_o == u_mutant.u_ras_ind.snap_o);
  assign same_ubtb_out = (u_original.u_ubtb.hit_o == u_mutant.u_ubtb.hit_o)
      && (u_original.u_ubtb.hit_idx_o == u_mutant.u_ubtb.hit_idx_o)
      && (u_original.u_ubtb.end_off_o == u_mutant.u_ubtb.end_off_o)
      && (u_original.u_ubtb.taken_o == u_mutant.u_ubtb.taken_o)
      && (u_original.u_ubtb.target_o == u_mutant.u_ubtb.target_o)
      && (u_original.u_ubtb.hist_cnt_o == u_mutant.u_ubtb.hist_cnt_o)
      && (u_original.u_ubtb.hist_taken_o == u_mutant.u_ubtb.hist_taken_o);
  assign same_succ_out = (u_original.u_succ.hit_o == u_mutant.u_succ.hit_o)
      && (u_original.u_succ.pred_o == u_mutant.u_succ.pred_o);
  assign same_hist_out = (u_original.u_hist.hist_o == u_mutant.u_hist.hist_o)
      && (u_original.u_hist.ghist_o == u_mutant.u_hist.ghist_o);

  always_comb begin
    same_inputs = (u_original.u_btb.lookup_i == u_mutant.u_btb.lookup_i)
        && (u_original.u_btb.lookup_start_i == u_mutant.u_btb.lookup_start_i)
        && (u_original.u_btb.s1_start_i == u_mutant.u_btb.s1_start_i);

    same_inputs &= (u_original.u_tage.lookup_i == u_mutant.u_tage.lookup_i)
        && (u_original.u_tage.lookup_start_i == u_mutant.u_tage.lookup_start_i)
        && (u_original.u_tage.lookup_fold_i == u_mutant.u_tage.lookup_fold_i);

    same_inputs &= (u_original.u_ras_ind.lookup_i == u_mutant.u_ras_ind.lookup_i)
        && (u_original.u_ras_ind.lookup_start_i == u_mutant.u_ras_ind.lookup_start_i)
        && (u_original.u_ras_ind.lookup_fold_i == u_mutant.u_ras_ind.lookup_fold_i)
        && (u_original.u_ras_ind.push_i == u_mutant.u_ras_ind.push_i)
        && (u_original.u_ras_ind.pop_i == u_mutant.u_ras_ind.pop_i)
        && (u_original.u_ras_ind.repair_i == u_mutant.u_ras_ind.repair_i)
        && (u_original.u_ras_ind.repair_push_i == u_mutant.u_ras_ind.repair_push_i)
        && (u_original.u_ras_ind.repair_pop_i == u_mutant.u_ras_ind.repair_pop_i)
        && (u_original.u_ras_ind.repair_addr_i == u_mutant.u_ras_ind.repair_addr_i);
    if (u_original.u_ras_ind.push_i) begin
      same_inputs &= u_original.u_ras_ind.push_addr_i == u_mutant.u_ras_ind.push_addr_i;
    end

    same_inputs &= (u_original.u_ubtb.lookup_start_i == u_mutant.u_ubtb.lookup_start_i)
        && (u_original.u_ubtb.lookup_used_i == u_mutant.u_ubtb.lookup_used_i)
        && (u_original.u_ubtb.wr_i == u_mutant.u_ubtb.wr_i);
    if (u_original.u_ubtb.wr_i) begin
      same_inputs &= (u_original.u_ubtb.wr_hit_i == u_mutant.u_ubtb.wr_hit_i)
          && (u_original.u_ubtb.wr_hit_idx_i == u_mutant.u_ubtb.wr_hit_idx_i)
          && (u_original.u_ubtb.wr_start_i == u_mutant.u_ubtb.wr_start_i)
          && (u_original.u_ubtb.wr_end_off_i == u_mutant.u_ubtb.wr_end_off_i)
          && (u_original.u_ubtb.wr_taken_i == u_mutant.u_ubtb.wr_taken_i)
          && (u_original.u_ubtb.wr_target_i == u_mutant.u_ubtb.wr_target_i)
          && (u_original.u_ubtb.wr_hist_cnt_i == u_mutant.u_ubtb.wr_hist_cnt_i)
          && (u_original.u_ubtb.wr_hist_taken_i == u_mutant.u_ubtb.wr_hist_taken_i);
    end

    same_inputs &= (u_original.u_succ.lookup_i == u_mutant.u_succ.lookup_i)
        && (u_original.u_succ.s0_start_i == u_mutant.u_succ.s0_start_i)
        && (u_original.u_succ.s0_wr_i == u_mutant.u_succ.s0_wr_i)
        && (u_original.u_succ.s1_valid_i == u_mutant.u_succ.s1_valid_i)
        && (u_original.u_succ.s1_start_i == u_mutant.u_succ.s1_start_i)
        && (u_original.u_succ.flush_i == u_mutant.u_succ.flush_i)
        && (u_original.u_succ.override_i == u_mutant.u_succ.override_i);
    if (u_original.u_succ.override_i) begin
      same_inputs &= u_original.u_succ.override_pred_i == u_mutant.u_succ.override_pred_i;
    end

    same_inputs &= (u_original.u_hist.advance_i == u_mutant.u_hist.advance_i)
        && (u_original.u_hist.advance_cnt_i == u_mutant.u_hist.advance_cnt_i)
        && (u_original.u_hist.advance_taken_i == u_mutant.u_hist.advance_taken_i)
        && (u_original.u_hist.override_i == u_mutant.u_hist.override_i)
        && (u_original.u_hist.override_hist_i == u_mutant.u_hist.override_hist_i)
        && (u_original.u_hist.repair_i == u_mutant.u_hist.repair_i)
        && (u_original.u_hist.repair_cnt_i == u_mutant.u_hist.repair_cnt_i)
        && (u_original.u_hist.repair_taken_i == u_mutant.u_hist.repair_taken_i);
    if (u_original.u_hist.override_i) begin
      same_inputs &= (u_original.u_hist.override_cnt_i == u_mutant.u_hist.override_cnt_i)
          && (u_original.u_hist.override_taken_i == u_mutant.u_hist.override_taken_i);
    end
  end

  // paired state, where in_limit differs from the first s0 write on and each copy holds
  // its own compare
  function automatic logic [BLOCK_PARCELS-1:0] below(logic [OFF_W:0] limit, logic inclusive);
    for (int e = 0; e < BLOCK_PARCELS; e++) begin
      below[e] = ((OFF_W + 1)'(e) < limit) || (inclusive && ((OFF_W + 1)'(e) == limit));
    end
  endfunction

  logic same_state;
  logic same_limit;

  assign same_state = (u_original.started_q == u_mutant.started_q)
      && (u_original.s0_valid_q == u_mutant.s0_valid_q)
      && (u_original.s0_start_q == u_mutant.s0_start_q)
      && (u_original.s1_valid_q == u_mutant.s1_valid_q)
      && (u_original.s1_q.start == u_mutant.s1_q.start) && (u_original.s1_q.idx == u_mutant.s1_q.idx)
      && (u_original.s1_q.limit == u_mutant.s1_q.limit)
      && (u_original.s1_q.seq_next == u_mutant.s1_q.seq_next)
      && (u_original.s1_q.high == u_mutant.s1_q.high)
      && (u_original.s1_q.high_inc == u_mutant.s1_q.high_inc)
      && (u_original.s1_q.low_step == u_mutant.s1_q.low_step)
      && (u_original.s1_q.ubtb_hit == u_mutant.s1_q.ubtb_hit)
      && (u_original.s1_q.ubtb_idx == u_mutant.s1_q.ubtb_idx)
      && (u_original.s1_q.hist == u_mutant.s1_q.hist)
      && (u_original.s1_q.s0_hist_cnt == u_mutant.s1_q.s0_hist_cnt)
      && (u_original.s1_q.s0_hist_taken == u_mutant.s1_q.s0_hist_taken);

  assign same_limit = (u_original.s1_q.in_limit == u_mutant.s1_q.in_limit)
      || ((u_original.s1_q.limit == block_limit(u_original.s1_q.start))
          && (u_original.s1_q.in_limit == below(u_original.s1_q.limit, 1'b0))
          && (u_mutant.s1_q.in_limit == below(u_original.s1_q.limit, 1'b1)));

  // a valid slot of an entry that hits for a block in s1 ends below the block limit
  logic slots_in_limit;

  always_comb begin
    slots_in_limit = 1'b1;
    if (u_original.s1_valid_q && u_original.u_btb.hit_o) begin
      for (int slot = 0; slot < BTB_SLOTS; slot++) begin
        if (u_original.u_btb.entry_o.slot[slot].v) begin
          slots_in_limit &= {1'b0, u_original.u_btb.entry_o.slot[slot].end_off}
              < block_limit(u_original.u_btb.s1_start_i);
        end
      end
    end
  end

  // both copies power up in one arbitrary state, and the first cycle is held in reset
  // verilator lint_off PROCASSINIT
  logic first_cycle = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) first_cycle <= 1'b0;

  assume property (@(posedge clk_i) !first_cycle || (rst_i && same_state
      && (u_original.s1_q.in_limit == u_mutant.s1_q.in_limit)));
  assume property (@(posedge clk_i) same_btb_out && same_tage_out && same_ras_ind_out
      && same_ubtb_out && same_succ_out && same_hist_out);
  assume property (@(posedge clk_i) first_cycle || slots_in_limit);

  assert property (@(posedge clk_i) same_outputs);
  assert property (@(posedge clk_i) same_inputs);
  assert property (@(posedge clk_i) same_state);
  assert property (@(posedge clk_i) same_limit);

endmodule
