interface nfe_uoc_align_if;
  import nfe_pkg::*;

  // path of each looked-up block, registered head of a queue in fetch order
  logic dec_valid;
  ftq_idx_t dec_ftq_idx;
  logic dec_hit;
  logic dec_skip;
  logic dec_pop;
  logic dec_fix;

  // decoded block whose last instruction continues in the next block
  logic str_valid;
  ftq_idx_t str_ftq_idx;
  logic str_straddle;

  modport uoc(
      output dec_valid,
      output dec_ftq_idx,
      output dec_hit,
      output dec_skip,
      input dec_pop,
      input dec_fix,
      input str_valid,
      input str_ftq_idx,
      input str_straddle
  );

  modport align(
      input dec_valid,
      input dec_ftq_idx,
      input dec_hit,
      input dec_skip,
      output dec_pop,
      output dec_fix,
      output str_valid,
      output str_ftq_idx,
      output str_straddle
  );
endinterface
