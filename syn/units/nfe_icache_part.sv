module nfe_icache_part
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

    // fetch and prefetch
    input logic ftq_f_valid_i,
    input ftq_idx_t ftq_f_idx_i,
    input vaddr_t ftq_f_start_i,
    output logic ftq_f_take_o,
    input logic ftq_pf_valid_i,
    input ftq_idx_t ftq_pf_idx_i,
    input vaddr_t ftq_pf_start_i,
    input pred_t ftq_pf_pred_i,
    output logic ftq_pf_take_o,

    // ftq read
    output ftq_idx_t ftq_rd_idx_o,
    input vaddr_t ftq_rd_start_i,
    input pred_t ftq_rd_pred_i,

    // itlb fetch port
    output logic itlb_fetch_req_o,
    output vaddr_t itlb_fetch_vaddr_o,
    input logic itlb_fetch_hit_i,
    input logic [PPN_W-1:0] itlb_fetch_ppn_i,
    input logic itlb_fetch_fault_i,
    input logic [CAUSE_W-1:0] itlb_fetch_cause_i,
    input logic [1:0] itlb_fetch_level_i,
    input logic itlb_fetch_global_page_i,

    // itlb prefetch port
    output logic itlb_prefetch_req_o,
    output vaddr_t itlb_prefetch_vaddr_o,
    input logic itlb_prefetch_hit_i,
    input logic [PPN_W-1:0] itlb_prefetch_ppn_i,
    input logic itlb_prefetch_fault_i,
    input logic [CAUSE_W-1:0] itlb_prefetch_cause_i,
    input logic [1:0] itlb_prefetch_level_i,
    input logic itlb_prefetch_global_page_i,

    // axi read master
    output logic axi_arvalid_o,
    input logic axi_arready_i,
    output paddr_t axi_araddr_o,
    output logic [AXI_ID_W-1:0] axi_arid_o,
    output logic [7:0] axi_arlen_o,
    output logic [2:0] axi_arsize_o,
    output logic [1:0] axi_arburst_o,
    output logic [2:0] axi_arprot_o,
    output logic [3:0] axi_arcache_o,
    input logic axi_rvalid_i,
    output logic axi_rready_o,
    input logic [AXI_DATA_W-1:0] axi_rdata_i,
    input logic [AXI_ID_W-1:0] axi_rid_i,
    input logic [1:0] axi_rresp_i,
    input logic axi_rlast_i,

    // fetch block
    output logic blk_valid_o,
    input logic blk_ready_i,
    output ftq_idx_t blk_ftq_idx_o,
    output vaddr_t blk_start_o,
    output logic [BLOCK_BITS-1:0] blk_data_o,
    output logic blk_fault_o,
    output logic [CAUSE_W-1:0] blk_cause_o,
    output logic [OFF_W-1:0] blk_fault_off_o,
    output logic [PC_W-1:0] blk_fault_tval_o,
    output logic [1:0][IC_SET_W-1:0] blk_line_set_o,
    output logic [1:0][IC_WAY_W-1:0] blk_line_way_o,
    output logic blk_next_valid_o,
    output logic [15:0] blk_next_parcel_o,

    // line invalidations
    output logic inval_valid_o,
    output logic [IC_SET_W-1:0] inval_set_o,
    output logic [IC_WAY_W-1:0] inval_way_o,
    output logic inval_all_o,

    // micro-op cache lookup
    output logic uoc_lookup_read_o,
    output vaddr_t uoc_lookup_read_start_o,
    output logic uoc_lookup_valid_o,
    output ftq_idx_t uoc_lookup_ftq_idx_o,
    output vaddr_t uoc_lookup_start_o,
    output pred_t uoc_lookup_pred_o,
    output logic uoc_lookup_fault_o,
    output logic uoc_lookup_translated_o,
    output logic [ASID_W-1:0] uoc_lookup_asid_o,
    output logic [1:0] uoc_lookup_level_o,
    output logic uoc_lookup_global_page_o,
    output logic uoc_lookup_line_cross_o,
    output logic [1:0][IC_SET_W-1:0] uoc_lookup_line_set_o,
    output logic [1:0][IC_WAY_W-1:0] uoc_lookup_line_way_o,

    output logic ev_miss_o
);

  nfe_csr_if u_csr_if ();
  nfe_redirect_if u_redirect_if ();
  nfe_ftq_fetch_if u_ftq_if ();
  nfe_ftq_rd_if u_ftq_rd_if ();
  nfe_itlb_if u_itlb_fetch_if ();
  nfe_itlb_if u_itlb_prefetch_if ();
  nfe_axi_rd_if u_axi_if ();
  nfe_fetch_block_if u_blk_if ();
  nfe_inval_if u_inval_if ();
  nfe_uoc_lookup_if u_uoc_lookup_if ();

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

  // fetch and prefetch
  assign u_ftq_if.f_valid = ftq_f_valid_i;
  assign u_ftq_if.f_idx = ftq_f_idx_i;
  assign u_ftq_if.f_start = ftq_f_start_i;
  assign ftq_f_take_o = u_ftq_if.f_take;
  assign u_ftq_if.pf_valid = ftq_pf_valid_i;
  assign u_ftq_if.pf_idx = ftq_pf_idx_i;
  assign u_ftq_if.pf_start = ftq_pf_start_i;
  assign u_ftq_if.pf_pred = ftq_pf_pred_i;
  assign ftq_pf_take_o = u_ftq_if.pf_take;

  // ftq read
  assign ftq_rd_idx_o = u_ftq_rd_if.idx;
  assign u_ftq_rd_if.start = ftq_rd_start_i;
  assign u_ftq_rd_if.pred = ftq_rd_pred_i;

  // itlb fetch port
  assign itlb_fetch_req_o = u_itlb_fetch_if.req;
  assign itlb_fetch_vaddr_o = u_itlb_fetch_if.vaddr;
  assign u_itlb_fetch_if.hit = itlb_fetch_hit_i;
  assign u_itlb_fetch_if.ppn = itlb_fetch_ppn_i;
  assign u_itlb_fetch_if.fault = itlb_fetch_fault_i;
  assign u_itlb_fetch_if.cause = itlb_fetch_cause_i;
  assign u_itlb_fetch_if.level = itlb_fetch_level_i;
  assign u_itlb_fetch_if.global_page = itlb_fetch_global_page_i;

  // itlb prefetch port
  assign itlb_prefetch_req_o = u_itlb_prefetch_if.req;
  assign itlb_prefetch_vaddr_o = u_itlb_prefetch_if.vaddr;
  assign u_itlb_prefetch_if.hit = itlb_prefetch_hit_i;
  assign u_itlb_prefetch_if.ppn = itlb_prefetch_ppn_i;
  assign u_itlb_prefetch_if.fault = itlb_prefetch_fault_i;
  assign u_itlb_prefetch_if.cause = itlb_prefetch_cause_i;
  assign u_itlb_prefetch_if.level = itlb_prefetch_level_i;
  assign u_itlb_prefetch_if.global_page = itlb_prefetch_global_page_i;

  // axi read master
  assign axi_arvalid_o = u_axi_if.arvalid;
  assign u_axi_if.arready = axi_arready_i;
  assign axi_araddr_o = u_axi_if.araddr;
  assign axi_arid_o = u_axi_if.arid;
  assign axi_arlen_o = u_axi_if.arlen;
  assign axi_arsize_o = u_axi_if.arsize;
  assign axi_arburst_o = u_axi_if.arburst;
  assign axi_arprot_o = u_axi_if.arprot;
  assign axi_arcache_o = u_axi_if.arcache;
  assign u_axi_if.rvalid = axi_rvalid_i;
  assign axi_rready_o = u_axi_if.rready;
  assign u_axi_if.rdata = axi_rdata_i;
  assign u_axi_if.rid = axi_rid_i;
  assign u_axi_if.rresp = axi_rresp_i;
  assign u_axi_if.rlast = axi_rlast_i;

  // fetch block
  assign blk_valid_o = u_blk_if.valid;
  assign u_blk_if.ready = blk_ready_i;
  assign blk_ftq_idx_o = u_blk_if.ftq_idx;
  assign blk_start_o = u_blk_if.start;
  assign blk_data_o = u_blk_if.data;
  assign blk_fault_o = u_blk_if.fault;
  assign blk_cause_o = u_blk_if.cause;
  assign blk_fault_off_o = u_blk_if.fault_off;
  assign blk_fault_tval_o = u_blk_if.fault_tval;
  assign blk_line_set_o = u_blk_if.line_set;
  assign blk_line_way_o = u_blk_if.line_way;
  assign blk_next_valid_o = u_blk_if.next_valid;
  assign blk_next_parcel_o = u_blk_if.next_parcel;

  // line invalidations
  assign inval_valid_o = u_inval_if.valid;
  assign inval_set_o = u_inval_if.set;
  assign inval_way_o = u_inval_if.way;
  assign inval_all_o = u_inval_if.all;

  // micro-op cache lookup
  assign uoc_lookup_read_o = u_uoc_lookup_if.read;
  assign uoc_lookup_read_start_o = u_uoc_lookup_if.read_start;
  assign uoc_lookup_valid_o = u_uoc_lookup_if.valid;
  assign uoc_lookup_ftq_idx_o = u_uoc_lookup_if.ftq_idx;
  assign uoc_lookup_start_o = u_uoc_lookup_if.start;
  assign uoc_lookup_pred_o = u_uoc_lookup_if.pred;
  assign uoc_lookup_fault_o = u_uoc_lookup_if.fault;
  assign uoc_lookup_translated_o = u_uoc_lookup_if.translated;
  assign uoc_lookup_asid_o = u_uoc_lookup_if.asid;
  assign uoc_lookup_level_o = u_uoc_lookup_if.level;
  assign uoc_lookup_global_page_o = u_uoc_lookup_if.global_page;
  assign uoc_lookup_line_cross_o = u_uoc_lookup_if.line_cross;
  assign uoc_lookup_line_set_o = u_uoc_lookup_if.line_set;
  assign uoc_lookup_line_way_o = u_uoc_lookup_if.line_way;

  nfe_icache u_icache (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .csr(u_csr_if.unit),
      .redirect(u_redirect_if.unit),
      .ftq(u_ftq_if.fetch),
      .ftq_rd(u_ftq_rd_if.reader),
      .itlb_fetch(u_itlb_fetch_if.fetch),
      .itlb_prefetch(u_itlb_prefetch_if.fetch),
      .axi(u_axi_if.master),
      .blk(u_blk_if.icache),
      .inval(u_inval_if.icache),
      .uoc_lookup(u_uoc_lookup_if.icache),
      .ev_miss_o(ev_miss_o)
  );

endmodule
