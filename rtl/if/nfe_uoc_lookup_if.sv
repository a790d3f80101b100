interface nfe_uoc_lookup_if;
  import nfe_pkg::*;

  // block launched into the I-cache, tag compare and data read
  logic read;
  vaddr_t read_start;
  logic translated;
  logic [ASID_W-1:0] asid;

  // the block read in the cycle before leaves the I-cache tag stage
  logic valid;
  ftq_idx_t ftq_idx;
  vaddr_t start;
  pred_t pred;
  logic fault;

  // translation of the block's page
  logic [1:0] level;
  logic global_page;

  // I-cache lines holding the block, line 1 used when the final end crosses
  logic line_cross;
  logic [1:0][IC_SET_W-1:0] line_set;
  logic [1:0][IC_WAY_W-1:0] line_way;

  modport icache(
      output read,
      output read_start,
      output valid,
      output ftq_idx,
      output start,
      output pred,
      output fault,
      output translated,
      output asid,
      output level,
      output global_page,
      output line_cross,
      output line_set,
      output line_way
  );

  modport uoc(
      input read,
      input read_start,
      input valid,
      input ftq_idx,
      input start,
      input pred,
      input fault,
      input translated,
      input asid,
      input level,
      input global_page,
      input line_cross,
      input line_set,
      input line_way
  );
endinterface
