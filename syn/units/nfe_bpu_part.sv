module nfe_bpu_part
  import nfe_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int unsigned FTQ_DEPTH   = nfe_pkg::FTQ_DEPTH,
    parameter int unsigned TAGE_TABLES = nfe_pkg::TAGE_TABLES
    // verilator lint_on VARHIDDEN
) (
    input logic clk_i,
    input logic rst_i,

    // csr file
    input logic csr_enable_i,
    input logic [PC_W-1:0] csr_boot_addr_i,
    input logic [63:0] csr_satp_i,
    input logic [1:0] csr_priv_i,
    input logic [PMP_ENTRIES-1:0][7:0] csr_pmpcfg_i,
    input logic [PMP_ENTRIES-1:0][PMP_ADDR_W-1:0] csr_pmpaddr_i,

    // redirect
    input logic redirect_valid_i,
    input redirect_cause_e redirect_cause_i,
    input ftq_idx_t redirect_ftq_idx_i,
    input logic [OFF_W-1:0] redirect_offset_i,
    input vaddr_t redirect_target_i,
    input logic redirect_target_wide_i,
    input logic [PC_W-1:VA_W] redirect_target_high_i,
    input logic redirect_flush_all_i,
    input logic redirect_inclusive_i,
    input br_kind_e redirect_kind_i,
    input logic redirect_taken_i,
    input logic redirect_rvc_i,
    input vaddr_t redirect_br_target_i,
    input logic [PC_W-1:0] redirect_sfence_vaddr_i,
    input logic [ASID_W-1:0] redirect_sfence_asid_i,
    input logic redirect_sfence_rs1_zero_i,
    input logic redirect_sfence_rs2_zero_i,
    input logic redirect_halted_i,

    // blocks to the ftq
    output logic ftq_s0_wr_o,
    output vaddr_t ftq_s0_start_o,
    output pred_t ftq_s0_pred_o,
    output snap_t ftq_s0_snap_o,
    output logic [GHIST_BUF-1:0] ftq_s0_ghist_o,
    input ftq_idx_t ftq_s0_idx_i,
    input logic ftq_full_i,
    output logic ftq_s1_wr_o,
    output ftq_idx_t ftq_s1_idx_o,
    output pred_t ftq_s1_pred_o,
    output meta_t ftq_s1_meta_o,
    output logic ftq_s1_override_o,
    input vaddr_t ftq_repair_start_i,
    input pred_t ftq_repair_pred_i,
    input snap_t ftq_repair_snap_i,

    // training writes
    input logic train_btb_we_i,
    input logic [BTB_SET_W-1:0] train_btb_set_i,
    input logic [1:0] train_btb_way_i,
    input btb_entry_t train_btb_entry_i,
    input logic [BTB_SLOTS-1:0] train_bim_we_i,
    input logic [BIM_IDX_W-1:0] train_bim_idx_i,
    input logic [BTB_SLOTS-1:0][1:0] train_bim_ctr_i,
    input logic [TAGE_MAX_TABLES-1:0][BTB_SLOTS-1:0] train_tage_we_i,
    input logic [TAGE_MAX_TABLES-1:0][TAGE_IDX_W-1:0] train_tage_idx_i,
    input tage_entry_t [TAGE_MAX_TABLES-1:0][BTB_SLOTS-1:0] train_tage_entry_i,
    input logic train_ind_we_i,
    input logic [IND_IDX_W-1:0] train_ind_idx_i,
    input ind_entry_t train_ind_entry_i,

    output logic ev_override_o
);

  nfe_csr_if u_csr_if ();
  nfe_redirect_if u_redirect_if ();
  nfe_bpu_ftq_if u_ftq_if ();
  nfe_train_if u_train_if ();

  // csr file
  assign u_csr_if.enable = csr_enable_i;
  assign u_csr_if.boot_addr = csr_boot_addr_i;
  assign u_csr_if.satp = csr_satp_i;
  assign u_csr_if.priv = csr_priv_i;
  assign u_csr_if.pmpcfg = csr_pmpcfg_i;
  assign u_csr_if.pmpaddr = csr_pmpaddr_i;

  // redirect
  assign u_redirect_if.valid = redirect_valid_i;
  assign u_redirect_if.cause = redirect_cause_i;
  assign u_redirect_if.ftq_idx = redirect_ftq_idx_i;
  assign u_redirect_if.offset = redirect_offset_i;
  assign u_redirect_if.target = redirect_target_i;
  assign u_redirect_if.target_wide = redirect_target_wide_i;
  assign u_redirect_if.target_high = redirect_target_high_i;
  assign u_redirect_if.flush_all = redirect_flush_all_i;
  assign u_redirect_if.inclusive = redirect_inclusive_i;
  assign u_redirect_if.kind = redirect_kind_i;
  assign u_redirect_if.taken = redirect_taken_i;
  assign u_redirect_if.rvc = redirect_rvc_i;
  assign u_redirect_if.br_target = redirect_br_target_i;
  assign u_redirect_if.sfence_vaddr = redirect_sfence_vaddr_i;
  assign u_redirect_if.sfence_asid = redirect_sfence_asid_i;
  assign u_redirect_if.sfence_rs1_zero = redirect_sfence_rs1_zero_i;
  assign u_redirect_if.sfence_rs2_zero = redirect_sfence_rs2_zero_i;
  assign u_redirect_if.halted = redirect_halted_i;

  // blocks to the ftq
  assign ftq_s0_wr_o = u_ftq_if.s0_wr;
  assign ftq_s0_start_o = u_ftq_if.s0_start;
  assign ftq_s0_pred_o = u_ftq_if.s0_pred;
  assign ftq_s0_snap_o = u_ftq_if.s0_snap;
  assign ftq_s0_ghist_o = u_ftq_if.s0_ghist;
  assign u_ftq_if.s0_idx = ftq_s0_idx_i;
  assign u_ftq_if.full = ftq_full_i;
  assign ftq_s1_wr_o = u_ftq_if.s1_wr;
  assign ftq_s1_idx_o = u_ftq_if.s1_idx;
  assign ftq_s1_pred_o = u_ftq_if.s1_pred;
  assign ftq_s1_meta_o = u_ftq_if.s1_meta;
  assign ftq_s1_override_o = u_ftq_if.s1_override;
  assign u_ftq_if.repair_start = ftq_repair_start_i;
  assign u_ftq_if.repair_pred = ftq_repair_pred_i;
  assign u_ftq_if.repair_snap = ftq_repair_snap_i;

  // training writes
  assign u_train_if.btb_we = train_btb_we_i;
  assign u_train_if.btb_set = train_btb_set_i;
  assign u_train_if.btb_way = train_btb_way_i;
  assign u_train_if.btb_entry = train_btb_entry_i;
  assign u_train_if.bim_we = train_bim_we_i;
  assign u_train_if.bim_idx = train_bim_idx_i;
  assign u_train_if.bim_ctr = train_bim_ctr_i;
  assign u_train_if.tage_we = train_tage_we_i;
  assign u_train_if.tage_idx = train_tage_idx_i;
  assign u_train_if.tage_entry = train_tage_entry_i;
  assign u_train_if.ind_we = train_ind_we_i;
  assign u_train_if.ind_idx = train_ind_idx_i;
  assign u_train_if.ind_entry = train_ind_entry_i;

  nfe_bpu #(
      .FTQ_DEPTH  (FTQ_DEPTH),
      .TAGE_TABLES(TAGE_TABLES)
  ) u_bpu (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .csr(u_csr_if.unit),
      .redirect(u_redirect_if.unit),
      .ftq(u_ftq_if.bpu),
      .train(u_train_if.bpu),
      .ev_override_o(ev_override_o)
  );

endmodule
