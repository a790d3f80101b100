interface nfe_uop_wr_if;
  import nfe_pkg::*;

  logic valid;
  logic ready;
  logic [UOPQ_IN_W-1:0] uop_v;
  uop_t [UOPQ_IN_W-1:0] uop;
  ftq_idx_t ftq_idx;
  logic block_end;

  modport producer(
      output valid,
      input ready,
      output uop_v,
      output uop,
      output ftq_idx,
      output block_end
  );

  modport uopq(input valid, output ready, input uop_v, input uop, input ftq_idx, input block_end);

  modport monitor(input valid, input ready, input uop_v, input uop, input ftq_idx, input block_end);
endinterface
