interface nfe_inst_if;
  import nfe_pkg::*;

  logic valid;
  logic ready;
  logic [DECODE_W-1:0] inst_v;
  inst_t [DECODE_W-1:0] inst;
  ftq_idx_t ftq_idx;
  logic block_end;
  // lane 0 holds a straddler that ends the block before ftq_idx
  logic tail;

  modport align(
      output valid,
      input ready,
      output inst_v,
      output inst,
      output ftq_idx,
      output block_end,
      output tail
  );

  modport decode(
      input valid,
      output ready,
      input inst_v,
      input inst,
      input ftq_idx,
      input block_end,
      input tail
  );
endinterface
