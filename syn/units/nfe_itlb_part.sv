module nfe_itlb_part
  import nfe_pkg::*;
(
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

    // fetch port
    input logic fetch_port_req_i,
    input vaddr_t fetch_port_vaddr_i,
    output logic fetch_port_hit_o,
    output logic [PPN_W-1:0] fetch_port_ppn_o,
    output logic fetch_port_fault_o,
    output logic [CAUSE_W-1:0] fetch_port_cause_o,
    output logic [1:0] fetch_port_level_o,
    output logic fetch_port_global_page_o,

    // prefetch port
    input logic prefetch_port_req_i,
    input vaddr_t prefetch_port_vaddr_i,
    output logic prefetch_port_hit_o,
    output logic [PPN_W-1:0] prefetch_port_ppn_o,
    output logic prefetch_port_fault_o,
    output logic [CAUSE_W-1:0] prefetch_port_cause_o,
    output logic [1:0] prefetch_port_level_o,
    output logic prefetch_port_global_page_o,

    // l2 tlb
    output logic l2tlb_req_valid_o,
    input logic l2tlb_req_ready_i,
    output logic [VPN_W-1:0] l2tlb_req_vpn_o,
    output logic [ASID_W-1:0] l2tlb_req_asid_o,
    input logic l2tlb_resp_valid_i,
    input logic [PPN_W-1:0] l2tlb_resp_ppn_i,
    input logic [1:0] l2tlb_resp_level_i,
    input logic [7:0] l2tlb_resp_perm_i,
    input logic l2tlb_resp_page_fault_i,
    input logic l2tlb_resp_access_fault_i,

    output logic ev_miss_o
);

  nfe_csr_if u_csr_if ();
  nfe_redirect_if u_redirect_if ();
  nfe_itlb_if u_fetch_port_if ();
  nfe_itlb_if u_prefetch_port_if ();
  nfe_l2tlb_if u_l2tlb_if ();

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

  // fetch port
  assign u_fetch_port_if.req = fetch_port_req_i;
  assign u_fetch_port_if.vaddr = fetch_port_vaddr_i;
  assign fetch_port_hit_o = u_fetch_port_if.hit;
  assign fetch_port_ppn_o = u_fetch_port_if.ppn;
  assign fetch_port_fault_o = u_fetch_port_if.fault;
  assign fetch_port_cause_o = u_fetch_port_if.cause;
  assign fetch_port_level_o = u_fetch_port_if.level;
  assign fetch_port_global_page_o = u_fetch_port_if.global_page;

  // prefetch port
  assign u_prefetch_port_if.req = prefetch_port_req_i;
  assign u_prefetch_port_if.vaddr = prefetch_port_vaddr_i;
  assign prefetch_port_hit_o = u_prefetch_port_if.hit;
  assign prefetch_port_ppn_o = u_prefetch_port_if.ppn;
  assign prefetch_port_fault_o = u_prefetch_port_if.fault;
  assign prefetch_port_cause_o = u_prefetch_port_if.cause;
  assign prefetch_port_level_o = u_prefetch_port_if.level;
  assign prefetch_port_global_page_o = u_prefetch_port_if.global_page;

  // l2 tlb
  assign l2tlb_req_valid_o = u_l2tlb_if.req_valid;
  assign u_l2tlb_if.req_ready = l2tlb_req_ready_i;
  assign l2tlb_req_vpn_o = u_l2tlb_if.req_vpn;
  assign l2tlb_req_asid_o = u_l2tlb_if.req_asid;
  assign u_l2tlb_if.resp_valid = l2tlb_resp_valid_i;
  assign u_l2tlb_if.resp_ppn = l2tlb_resp_ppn_i;
  assign u_l2tlb_if.resp_level = l2tlb_resp_level_i;
  assign u_l2tlb_if.resp_perm = l2tlb_resp_perm_i;
  assign u_l2tlb_if.resp_page_fault = l2tlb_resp_page_fault_i;
  assign u_l2tlb_if.resp_access_fault = l2tlb_resp_access_fault_i;

  nfe_itlb u_itlb (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .csr(u_csr_if.unit),
      .redirect(u_redirect_if.unit),
      .fetch_port(u_fetch_port_if.itlb),
      .prefetch_port(u_prefetch_port_if.itlb),
      .l2tlb(u_l2tlb_if.itlb),
      .ev_miss_o(ev_miss_o)
  );

endmodule
