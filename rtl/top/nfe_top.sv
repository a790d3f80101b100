module nfe_top
  import nfe_pkg::*;
#(
    parameter int unsigned FTQ_DEPTH = nfe_pkg::FTQ_DEPTH,
    parameter int unsigned UOC_SETS = nfe_pkg::UOC_SETS,
    parameter int unsigned TAGE_TABLES = nfe_pkg::TAGE_TABLES
) (
    input logic clk_i,
    input logic rst_i,

    // csr file
    input logic enable_i,
    input logic [PC_W-1:0] boot_addr_i,
    input logic [63:0] satp_i,
    input logic [1:0] priv_i,
    input logic [PMP_ENTRIES-1:0][7:0] pmpcfg_i,
    input logic [PMP_ENTRIES-1:0][PMP_ADDR_W-1:0] pmpaddr_i,

    // micro-op queue to rename
    output logic [DELIVER_W-1:0] uop_valid_o,
    input logic uop_ready_i,
    output logic [DELIVER_W-1:0][PC_W-1:0] uop_pc_o,
    output logic [DELIVER_W-1:0][31:0] uop_instr_o,
    output logic [DELIVER_W-1:0][31:0] uop_einstr_o,
    output logic [DELIVER_W-1:0][31:0] uop_instr2_o,
    output logic [DELIVER_W-1:0] uop_rvc_o,
    output logic [DELIVER_W-1:0] uop_fused_o,
    output logic [DELIVER_W-1:0][3:0] uop_fu_o,
    output logic [DELIVER_W-1:0][2:0] uop_br_o,
    output logic [DELIVER_W-1:0][4:0] uop_rd_o,
    output logic [DELIVER_W-1:0] uop_rd_v_o,
    output logic [DELIVER_W-1:0] uop_rd_fp_o,
    output logic [DELIVER_W-1:0][4:0] uop_rs1_o,
    output logic [DELIVER_W-1:0] uop_rs1_v_o,
    output logic [DELIVER_W-1:0] uop_rs1_fp_o,
    output logic [DELIVER_W-1:0][4:0] uop_rs2_o,
    output logic [DELIVER_W-1:0] uop_rs2_v_o,
    output logic [DELIVER_W-1:0] uop_rs2_fp_o,
    output logic [DELIVER_W-1:0][4:0] uop_rs3_o,
    output logic [DELIVER_W-1:0] uop_rs3_v_o,
    output logic [DELIVER_W-1:0][63:0] uop_imm_o,
    output logic [DELIVER_W-1:0][FTQ_IDX_W-1:0] uop_ftq_idx_o,
    output logic [DELIVER_W-1:0][OFF_W-1:0] uop_offset_o,
    output logic [DELIVER_W-1:0] uop_last_o,
    output logic [DELIVER_W-1:0] uop_pred_taken_o,
    output logic [DELIVER_W-1:0][PC_W-1:0] uop_pred_target_o,
    output logic [DELIVER_W-1:0] uop_fault_o,
    output logic [DELIVER_W-1:0][CAUSE_W-1:0] uop_cause_o,
    output logic [DELIVER_W-1:0][63:0] uop_tval_o,

    // redirect from the back end
    input logic redirect_valid_i,
    input logic [2:0] redirect_cause_i,
    input logic [FTQ_IDX_W-1:0] redirect_ftq_idx_i,
    input logic [OFF_W-1:0] redirect_offset_i,
    input logic [PC_W-1:0] redirect_target_i,
    input logic [2:0] redirect_kind_i,
    input logic redirect_taken_i,
    input logic redirect_rvc_i,
    input logic [PC_W-1:0] redirect_br_target_i,
    input logic [PC_W-1:0] sfence_vaddr_i,
    input logic [ASID_W-1:0] sfence_asid_i,
    input logic sfence_rs1_zero_i,
    input logic sfence_rs2_zero_i,

    // commit
    input logic [COMMIT_W-1:0] commit_valid_i,
    input logic [COMMIT_W-1:0][FTQ_IDX_W-1:0] commit_ftq_idx_i,
    input logic [COMMIT_W-1:0] commit_last_i,

    // axi4 read master to the l2
    output logic m_axi_arvalid_o,
    input logic m_axi_arready_i,
    output logic [PA_W-1:0] m_axi_araddr_o,
    output logic [AXI_ID_W-1:0] m_axi_arid_o,
    output logic [7:0] m_axi_arlen_o,
    output logic [2:0] m_axi_arsize_o,
    output logic [1:0] m_axi_arburst_o,
    output logic [2:0] m_axi_arprot_o,
    output logic [3:0] m_axi_arcache_o,
    input logic m_axi_rvalid_i,
    output logic m_axi_rready_o,
    input logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input logic [AXI_ID_W-1:0] m_axi_rid_i,
    input logic [1:0] m_axi_rresp_i,
    input logic m_axi_rlast_i,

    // l2 tlb
    output logic tlb_req_valid_o,
    input logic tlb_req_ready_i,
    output logic [VPN_W-1:0] tlb_req_vpn_o,
    output logic [ASID_W-1:0] tlb_req_asid_o,
    input logic tlb_resp_valid_i,
    input logic [PPN_W-1:0] tlb_resp_ppn_i,
    input logic [1:0] tlb_resp_level_i,
    input logic [7:0] tlb_resp_perm_i,
    input logic tlb_resp_page_fault_i,
    input logic tlb_resp_access_fault_i,

    // stall events
    output logic [NUM_EVENTS-1:0] event_o
);

  nfe_csr_if u_csr_if ();
  nfe_redirect_if u_redirect_if ();
  nfe_correction_if u_correction_if ();
  nfe_bpu_ftq_if u_bpu_ftq_if ();
  nfe_ftq_fetch_if u_ftq_fetch_if ();
  nfe_ftq_rd_if u_ftq_rd_icache_if ();
  nfe_ftq_rd_if u_ftq_rd_align_if ();
  nfe_ftq_ctrl_if u_ftq_ctrl_if ();
  nfe_train_if u_train_if ();
  nfe_itlb_if u_itlb_fetch_if ();
  nfe_itlb_if u_itlb_prefetch_if ();
  nfe_l2tlb_if u_l2tlb_if ();
  nfe_axi_rd_if u_axi_if ();
  nfe_fetch_block_if u_fetch_block_if ();
  nfe_inst_if u_inst_if ();
  nfe_uop_wr_if u_decode_wr_if ();
  nfe_uopq_wr_if u_queue_wr_if ();
  nfe_uopq_wr_if u_uoc_wr_if ();
  nfe_inval_if u_inval_if ();
  nfe_uoc_lookup_if u_uoc_lookup_if ();
  nfe_uoc_align_if u_uoc_align_if ();

  uop_t [DELIVER_W-1:0] uop;

  logic ev_override;
  logic ev_ftq_full;
  logic ev_itlb_miss;
  logic ev_icache_miss;
  logic ev_uoc_miss;
  logic ev_uopq_full;
  logic ev_delivery_bubble;
  logic uop_delivered;

  // csr inputs
  assign u_csr_if.enable = enable_i;
  assign u_csr_if.boot_addr = boot_addr_i;
  assign u_csr_if.satp = satp_i;
  assign u_csr_if.priv = priv_i;
  assign u_csr_if.pmpcfg = pmpcfg_i;
  assign u_csr_if.pmpaddr = pmpaddr_i;

  // axi read master
  assign m_axi_arvalid_o = u_axi_if.arvalid;
  assign u_axi_if.arready = m_axi_arready_i;
  assign m_axi_araddr_o = u_axi_if.araddr;
  assign m_axi_arid_o = u_axi_if.arid;
  assign m_axi_arlen_o = u_axi_if.arlen;
  assign m_axi_arsize_o = u_axi_if.arsize;
  assign m_axi_arburst_o = u_axi_if.arburst;
  assign m_axi_arprot_o = u_axi_if.arprot;
  assign m_axi_arcache_o = u_axi_if.arcache;
  assign u_axi_if.rvalid = m_axi_rvalid_i;
  assign m_axi_rready_o = u_axi_if.rready;
  assign u_axi_if.rdata = m_axi_rdata_i;
  assign u_axi_if.rid = m_axi_rid_i;
  assign u_axi_if.rresp = m_axi_rresp_i;
  assign u_axi_if.rlast = m_axi_rlast_i;

  // l2 tlb
  assign tlb_req_valid_o = u_l2tlb_if.req_valid;
  assign u_l2tlb_if.req_ready = tlb_req_ready_i;
  assign tlb_req_vpn_o = u_l2tlb_if.req_vpn;
  assign tlb_req_asid_o = u_l2tlb_if.req_asid;
  assign u_l2tlb_if.resp_valid = tlb_resp_valid_i;
  assign u_l2tlb_if.resp_ppn = tlb_resp_ppn_i;
  assign u_l2tlb_if.resp_level = tlb_resp_level_i;
  assign u_l2tlb_if.resp_perm = tlb_resp_perm_i;
  assign u_l2tlb_if.resp_page_fault = tlb_resp_page_fault_i;
  assign u_l2tlb_if.resp_access_fault = tlb_resp_access_fault_i;

  nfe_ctrl #(
      .FTQ_DEPTH  (FTQ_DEPTH),
      .TAGE_TABLES(TAGE_TABLES)
  ) u_ctrl (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect_valid_i(redirect_valid_i),
      .redirect_cause_i(redirect_cause_i),
      .redirect_ftq_idx_i(redirect_ftq_idx_i),
      .redirect_offset_i(redirect_offset_i),
      .redirect_target_i(redirect_target_i),
      .redirect_kind_i(redirect_kind_i),
      .redirect_taken_i(redirect_taken_i),
      .redirect_rvc_i(redirect_rvc_i),
      .redirect_br_target_i(redirect_br_target_i),
      .sfence_vaddr_i(sfence_vaddr_i),
      .sfence_asid_i(sfence_asid_i),
      .sfence_rs1_zero_i(sfence_rs1_zero_i),
      .sfence_rs2_zero_i(sfence_rs2_zero_i),
      .commit_valid_i(commit_valid_i),
      .commit_ftq_idx_i(commit_ftq_idx_i),
      .commit_last_i(commit_last_i),
      .correction(u_correction_if.ctrl),
      .redirect(u_redirect_if.ctrl),
      .ftq(u_ftq_ctrl_if.ctrl),
      .train(u_train_if.ctrl),
      .ev_override_i(ev_override),
      .ev_ftq_full_i(ev_ftq_full),
      .ev_itlb_miss_i(ev_itlb_miss),
      .ev_icache_miss_i(ev_icache_miss),
      .ev_uoc_miss_i(ev_uoc_miss),
      .ev_uopq_full_i(ev_uopq_full),
      .ev_delivery_bubble_i(ev_delivery_bubble),
      .uop_delivered_i(uop_delivered),
      .event_o(event_o)
  );

  nfe_bpu #(
      .FTQ_DEPTH  (FTQ_DEPTH),
      .TAGE_TABLES(TAGE_TABLES)
  ) u_bpu (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .csr(u_csr_if.unit),
      .redirect(u_redirect_if.unit),
      .ftq(u_bpu_ftq_if.bpu),
      .train(u_train_if.bpu),
      .ev_override_o(ev_override)
  );

  nfe_ftq #(
      .FTQ_DEPTH  (FTQ_DEPTH),
      .TAGE_TABLES(TAGE_TABLES)
  ) u_ftq (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(u_redirect_if.unit),
      .bpu(u_bpu_ftq_if.ftq),
      .fetch(u_ftq_fetch_if.ftq),
      .rd_icache(u_ftq_rd_icache_if.ftq),
      .rd_align(u_ftq_rd_align_if.ftq),
      .ctrl(u_ftq_ctrl_if.ftq),
      .ev_full_o(ev_ftq_full)
  );

  nfe_itlb u_itlb (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .csr(u_csr_if.unit),
      .redirect(u_redirect_if.unit),
      .fetch_port(u_itlb_fetch_if.itlb),
      .prefetch_port(u_itlb_prefetch_if.itlb),
      .l2tlb(u_l2tlb_if.itlb),
      .ev_miss_o(ev_itlb_miss)
  );

  nfe_icache u_icache (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .csr(u_csr_if.unit),
      .redirect(u_redirect_if.unit),
      .ftq(u_ftq_fetch_if.fetch),
      .ftq_rd(u_ftq_rd_icache_if.reader),
      .itlb_fetch(u_itlb_fetch_if.fetch),
      .itlb_prefetch(u_itlb_prefetch_if.fetch),
      .axi(u_axi_if.master),
      .blk(u_fetch_block_if.icache),
      .inval(u_inval_if.icache),
      .uoc_lookup(u_uoc_lookup_if.icache),
      .ev_miss_o(ev_icache_miss)
  );

  nfe_align u_align (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(u_redirect_if.unit),
      .blk(u_fetch_block_if.align),
      .lookup(u_uoc_lookup_if.uoc),
      .ftq_rd(u_ftq_rd_align_if.reader),
      .uoc(u_uoc_align_if.align),
      .inst(u_inst_if.align),
      .correction(u_correction_if.align)
  );

  nfe_decode u_decode (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(u_redirect_if.unit),
      .inst(u_inst_if.decode),
      .uop(u_decode_wr_if.producer)
  );

  nfe_uopq_decode_stage u_decode_stage (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(u_redirect_if.unit),
      .decode(u_decode_wr_if.uopq),
      .queue(u_queue_wr_if.producer)
  );

  nfe_uoc #(
      .UOC_SETS(UOC_SETS)
  ) u_uoc (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .csr(u_csr_if.unit),
      .redirect(u_redirect_if.unit),
      .inval(u_inval_if.uoc),
      .lookup(u_uoc_lookup_if.uoc),
      .align(u_uoc_align_if.uoc),
      .build(u_decode_wr_if.monitor),
      .stream(u_uoc_wr_if.producer),
      .ev_miss_o(ev_uoc_miss)
  );

  nfe_uopq #(
      .FTQ_DEPTH(FTQ_DEPTH)
  ) u_uopq (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(u_redirect_if.unit),
      .dec(u_queue_wr_if.uopq),
      .uoc(u_uoc_wr_if.uopq),
      .uop_valid_o(uop_valid_o),
      .uop_o(uop),
      .uop_ready_i(uop_ready_i),
      .ev_full_o(ev_uopq_full),
      .ev_bubble_o(ev_delivery_bubble)
  );

  assign uop_delivered = uop_valid_o[0] & uop_ready_i;

  // flat micro-op fields
  for (genvar slot = 0; slot < DELIVER_W; slot++) begin : g_uop
    // a fault at an address wider than 41 bits carries its full pc in the trap value. A straddler
    // whose second parcel lies at 2^40 also has a wide trap value, but PC + 2 differs from its pc
    assign uop_pc_o[slot] = (uop[slot].fault && (uop[slot].tval[PC_W-1:VA_W] != {(PC_W - VA_W){uop[slot].tval[VA_W-1]}}) &&
        (uop[slot].tval[VA_W-1:0] == uop[slot].pc)) ? uop[slot].tval : pc_of(
        uop[slot].pc
    );
    assign uop_instr_o[slot] = uop[slot].instr;
    assign uop_einstr_o[slot] = uop[slot].einstr;
    assign uop_instr2_o[slot] = uop[slot].instr2;
    assign uop_rvc_o[slot] = uop[slot].rvc;
    assign uop_fused_o[slot] = uop[slot].fused;
    assign uop_fu_o[slot] = uop[slot].fu;
    assign uop_br_o[slot] = uop[slot].br;
    assign uop_rd_o[slot] = uop[slot].rd;
    assign uop_rd_v_o[slot] = uop[slot].rd_v;
    assign uop_rd_fp_o[slot] = uop[slot].rd_fp;
    assign uop_rs1_o[slot] = uop[slot].rs1;
    assign uop_rs1_v_o[slot] = uop[slot].rs1_v;
    assign uop_rs1_fp_o[slot] = uop[slot].rs1_fp;
    assign uop_rs2_o[slot] = uop[slot].rs2;
    assign uop_rs2_v_o[slot] = uop[slot].rs2_v;
    assign uop_rs2_fp_o[slot] = uop[slot].rs2_fp;
    assign uop_rs3_o[slot] = uop[slot].rs3;
    assign uop_rs3_v_o[slot] = uop[slot].rs3_v;
    assign uop_imm_o[slot] = uop[slot].imm;
    assign uop_ftq_idx_o[slot] = uop[slot].ftq_idx;
    assign uop_offset_o[slot] = uop[slot].offset;
    assign uop_last_o[slot] = uop[slot].last;
    assign uop_pred_taken_o[slot] = uop[slot].pred_taken;
    assign uop_pred_target_o[slot] = pc_of(uop[slot].pred_target);
    assign uop_fault_o[slot] = uop[slot].fault;
    assign uop_cause_o[slot] = uop[slot].cause;
    assign uop_tval_o[slot] = uop[slot].tval;
  end

endmodule
