interface nfe_correction_if;
  import nfe_pkg::*;

  logic valid;
  ftq_idx_t ftq_idx;
  logic [OFF_W-1:0] offset;
  vaddr_t target;
  br_kind_e kind;
  logic taken;
  logic rvc;
  vaddr_t br_target;

  modport align(
      output valid,
      output ftq_idx,
      output offset,
      output target,
      output kind,
      output taken,
      output rvc,
      output br_target
  );

  modport ctrl(
      input valid,
      input ftq_idx,
      input offset,
      input target,
      input kind,
      input taken,
      input rvc,
      input br_target
  );
endinterface
