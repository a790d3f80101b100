interface nfe_ftq_ctrl_if;
  import nfe_pkg::*;

  // registered commit port
  logic [COMMIT_W-1:0] cm_valid;
  ftq_idx_t [COMMIT_W-1:0] cm_idx;
  logic [COMMIT_W-1:0] cm_last;

  // entry at the training pointer
  logic tr_valid;
  ftq_idx_t tr_idx;
  ftq_entry_t tr_entry;
  logic tr_take;

  // pointers, for events and checkers
  logic empty;

  modport ctrl(
      output cm_valid,
      output cm_idx,
      output cm_last,
      input tr_valid,
      input tr_idx,
      input tr_entry,
      output tr_take,
      input empty
  );

  modport ftq(
      input cm_valid,
      input cm_idx,
      input cm_last,
      output tr_valid,
      output tr_idx,
      output tr_entry,
      input tr_take,
      output empty
  );
endinterface
