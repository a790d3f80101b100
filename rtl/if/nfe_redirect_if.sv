interface nfe_redirect_if;
  import nfe_pkg::*;

  logic valid;
  redirect_cause_e cause;
  ftq_idx_t ftq_idx;
  logic [OFF_W-1:0] offset;
  vaddr_t target;
  logic target_wide;
  logic [PC_W-1:VA_W] target_high;
  logic flush_all;
  logic inclusive;
  br_kind_e kind;
  logic taken;
  logic rvc;
  vaddr_t br_target;
  logic [PC_W-1:0] sfence_vaddr;
  logic [ASID_W-1:0] sfence_asid;
  logic sfence_rs1_zero;
  logic sfence_rs2_zero;
  logic halted;

  modport ctrl(
      output valid,
      output cause,
      output ftq_idx,
      output offset,
      output target,
      output target_wide,
      output target_high,
      output flush_all,
      output inclusive,
      output kind,
      output taken,
      output rvc,
      output br_target,
      output sfence_vaddr,
      output sfence_asid,
      output sfence_rs1_zero,
      output sfence_rs2_zero,
      output halted
  );

  modport unit(
      input valid,
      input cause,
      input ftq_idx,
      input offset,
      input target,
      input target_wide,
      input target_high,
      input flush_all,
      input inclusive,
      input kind,
      input taken,
      input rvc,
      input br_target,
      input sfence_vaddr,
      input sfence_asid,
      input sfence_rs1_zero,
      input sfence_rs2_zero,
      input halted
  );
endinterface
