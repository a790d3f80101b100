interface nfe_uopq_wr_if;
  import nfe_pkg::*;

  localparam int unsigned GROUP_W = $clog2(UOPQ_IN_W + 1);

  // queue credit, from flops
  ftq_idx_t expect_idx;
  logic [GROUP_W-1:0] free;
  logic open;

  // producer group
  logic held;
  logic valid;
  logic [UOPQ_IN_W-1:0] uop_v;
  uop_t [UOPQ_IN_W-1:0] uop;
  ftq_idx_t ftq_idx;
  logic block_end;

  modport producer(
      input expect_idx,
      input free,
      input open,
      output held,
      output valid,
      output uop_v,
      output uop,
      output ftq_idx,
      output block_end
  );

  modport uopq(
      output expect_idx,
      output free,
      output open,
      input held,
      input valid,
      input uop_v,
      input uop,
      input ftq_idx,
      input block_end
  );

  modport monitor(
      input expect_idx,
      input free,
      input open,
      input held,
      input valid,
      input uop_v,
      input uop,
      input ftq_idx,
      input block_end
  );
endinterface
