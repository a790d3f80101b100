interface nfe_ftq_rd_if;
  import nfe_pkg::*;

  // final prediction of an entry that fetch has taken, read from flops
  ftq_idx_t idx;
  vaddr_t start;
  pred_t pred;

  modport ftq(input idx, output start, output pred);

  modport reader(output idx, input start, input pred);
endinterface
