interface nfe_fetch_block_if;
  import nfe_pkg::*;

  logic valid;
  logic ready;
  ftq_idx_t ftq_idx;
  vaddr_t start;
  logic [BLOCK_BITS-1:0] data;
  logic fault;
  logic [CAUSE_W-1:0] cause;
  logic [OFF_W-1:0] fault_off;
  logic [PC_W-1:0] fault_tval;
  logic [1:0][IC_SET_W-1:0] line_set;
  logic [1:0][IC_WAY_W-1:0] line_way;
  // first parcel of the block leaving the tag stage behind the head, without fault or parity error
  logic next_valid;
  logic [15:0] next_parcel;

  modport icache(
      output valid,
      input ready,
      output ftq_idx,
      output start,
      output data,
      output fault,
      output cause,
      output fault_off,
      output fault_tval,
      output line_set,
      output line_way,
      output next_valid,
      output next_parcel
  );

  modport align(
      input valid,
      output ready,
      input ftq_idx,
      input start,
      input data,
      input fault,
      input cause,
      input fault_off,
      input fault_tval,
      input line_set,
      input line_way,
      input next_valid,
      input next_parcel
  );
endinterface
