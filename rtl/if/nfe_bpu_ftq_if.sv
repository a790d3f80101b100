interface nfe_bpu_ftq_if;
  import nfe_pkg::*;

  // s0 write of a new block
  logic s0_wr;
  ftq_idx_t s0_idx;
  vaddr_t s0_start;
  pred_t s0_pred;
  snap_t s0_snap;
  // observation only, the FTQ keeps the snapshot instead
  // verilator lint_off UNUSEDSIGNAL
  logic [GHIST_BUF-1:0] s0_ghist;
  // verilator lint_on UNUSEDSIGNAL
  logic full;

  // s1 rewrite with the final prediction
  logic s1_wr;
  ftq_idx_t s1_idx;
  pred_t s1_pred;
  meta_t s1_meta;
  logic s1_override;

  // entry named by the redirect, for repair
  vaddr_t repair_start;
  pred_t repair_pred;
  snap_t repair_snap;

  modport bpu(
      output s0_wr,
      output s0_start,
      output s0_pred,
      output s0_snap,
      output s0_ghist,
      input s0_idx,
      input full,
      output s1_wr,
      output s1_idx,
      output s1_pred,
      output s1_meta,
      output s1_override,
      input repair_start,
      input repair_pred,
      input repair_snap
  );

  modport ftq(
      input s0_wr,
      input s0_start,
      input s0_pred,
      input s0_snap,
      output s0_idx,
      output full,
      input s1_wr,
      input s1_idx,
      input s1_pred,
      input s1_meta,
      input s1_override,
      output repair_start,
      output repair_pred,
      output repair_snap
  );

  modport monitor(
      input s0_wr,
      input s0_idx,
      input s0_start,
      input s0_pred,
      input s0_snap,
      input s0_ghist,
      input full,
      input s1_wr,
      input s1_idx,
      input s1_pred,
      input s1_meta,
      input s1_override,
      input repair_start,
      input repair_pred,
      input repair_snap
  );
endinterface
