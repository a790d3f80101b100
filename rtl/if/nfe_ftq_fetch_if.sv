interface nfe_ftq_fetch_if;
  import nfe_pkg::*;

  // block at the fetch pointer, bypassed from the s0 write
  logic f_valid;
  ftq_idx_t f_idx;
  vaddr_t f_start;
  logic f_take;

  // block at the prefetch pointer
  logic pf_valid;
  ftq_idx_t pf_idx;
  vaddr_t pf_start;
  pred_t pf_pred;
  logic pf_take;

  modport ftq(
      output f_valid,
      output f_idx,
      output f_start,
      input f_take,
      output pf_valid,
      output pf_idx,
      output pf_start,
      output pf_pred,
      input pf_take
  );

  modport fetch(
      input f_valid,
      input f_idx,
      input f_start,
      output f_take,
      input pf_valid,
      input pf_idx,
      input pf_start,
      input pf_pred,
      output pf_take
  );
endinterface
