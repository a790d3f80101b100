module nfe_itlb_chk
  import nfe_pkg::*;
(
    input logic clk_i,
    input logic rst_i,

    input logic req_valid_i,
    input logic req_ready_i,
    input logic [VPN_W-1:0] req_vpn_i,
    input logic [ASID_W-1:0] req_asid_i,
    input logic resp_valid_i,
    input logic [63:0] satp_i,
    input logic install_i,
    input logic record_i,

    input logic fetch_req_i,
    input logic fetch_hit_i,
    input logic fetch_fault_i,
    input logic [PPN_W-1:0] fetch_ppn_i,
    input logic [CAUSE_W-1:0] fetch_cause_i,
    input logic prefetch_req_i,
    input logic prefetch_hit_i,
    input logic prefetch_fault_i,
    input logic [PPN_W-1:0] prefetch_ppn_i,
    input logic [CAUSE_W-1:0] prefetch_cause_i,
    input logic ev_miss_i,

    // translation before the pmp check, and the csr inputs
    input logic fetch_pre_hit_i,
    input logic fetch_pre_fault_i,
    input logic [CAUSE_W-1:0] fetch_pre_cause_i,
    input logic [PPN_W-1:0] fetch_pre_ppn_i,
    input logic prefetch_pre_hit_i,
    input logic prefetch_pre_fault_i,
    input logic [PPN_W-1:0] prefetch_pre_ppn_i,
    input logic [1:0] priv_i,
    input logic [PMP_ENTRIES-1:0][7:0] pmpcfg_i,
    input logic [PMP_ENTRIES-1:0][PMP_ADDR_W-1:0] pmpaddr_i
);

  // reference pmp check of one 4 KiB page, written from the privileged architecture
  function automatic logic pmp_reference(logic [PPN_W-1:0] ppn, logic [1:0] priv,
                                         logic [PMP_ENTRIES-1:0][7:0] cfg,
                                         logic [PMP_ENTRIES-1:0][PMP_ADDR_W-1:0] addr);
    logic [PMP_ADDR_W-1:0] word;
    logic [PMP_ADDR_W-1:0] low;
    logic [PMP_ADDR_W-1:0] high;
    logic [PMP_ADDR_W-1:0] napot;
    int ones;
    logic match;
    word = {ppn, 10'b0};
    for (int i = 0; i < PMP_ENTRIES; i++) begin
      match = 1'b0;
      if (cfg[i][4:3] == 2'd1) begin
        low   = (i == 0) ? '0 : {addr[(i==0)?0 : i-1][PMP_ADDR_W-1:10], 10'b0};
        high  = {addr[i][PMP_ADDR_W-1:10], 10'b0};
        match = (word >= low) && (word < high);
      end else if (cfg[i][4:3] == 2'd3) begin
        napot = addr[i] | PMP_ADDR_W'(9'h1ff);
        ones  = 0;
        while (ones < PMP_ADDR_W && napot[ones]) ones++;
        match = (ones >= PMP_ADDR_W - 1) || ((word >> (ones + 1)) == (napot >> (ones + 1)));
      end
      if (match) return cfg[i][2] || (priv == PRIV_M && !cfg[i][7]);
    end
    return priv == PRIV_M;
  endfunction

  // the pmp decode and privilege follow the csr inputs one cycle later
  logic rst_q;
  logic [PMP_ENTRIES-1:0][7:0] pmpcfg_q;
  logic [PMP_ENTRIES-1:0][PMP_ADDR_W-1:0] pmpaddr_q;
  logic [1:0] priv_q;

  always_ff @(posedge clk_i) begin
    rst_q <= rst_i;
    pmpcfg_q <= pmpcfg_i;
    pmpaddr_q <= pmpaddr_i;
    priv_q <= priv_i;
  end

  pmp_fetch :
  assert property (@(posedge clk_i) disable iff (rst_i || rst_q)
    fetch_pre_hit_i && !fetch_pre_fault_i |-> fetch_hit_i && fetch_ppn_i == fetch_pre_ppn_i &&
        (fetch_fault_i == !pmp_reference(
      fetch_pre_ppn_i, priv_q, pmpcfg_q, pmpaddr_q
  )) && (!fetch_fault_i || fetch_cause_i == EXC_INSTR_ACCESS_FAULT));

  pmp_prefetch :
  assert property (@(posedge clk_i) disable iff (rst_i || rst_q)
    prefetch_pre_hit_i && !prefetch_pre_fault_i |-> prefetch_hit_i &&
        (prefetch_fault_i == !pmp_reference(
      prefetch_pre_ppn_i, priv_q, pmpcfg_q, pmpaddr_q
  )) && (!prefetch_fault_i || prefetch_cause_i == EXC_INSTR_ACCESS_FAULT));

  // a translation fault is reported ahead of the pmp
  translation_first :
  assert property (@(posedge clk_i) disable iff (rst_i)
    fetch_pre_hit_i && fetch_pre_fault_i |-> fetch_fault_i && fetch_cause_i == fetch_pre_cause_i);

  pmp_denial_seen :
  cover property (@(posedge clk_i) disable iff (rst_i)
    fetch_pre_hit_i && !fetch_pre_fault_i && fetch_fault_i);

  // walk accepted and not yet answered
  logic outstanding_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      outstanding_q <= 1'b0;
    end else if (req_valid_i && req_ready_i) begin
      outstanding_q <= 1'b1;
    end else if (resp_valid_i) begin
      outstanding_q <= 1'b0;
    end
  end

  req_stable :
  assert property (@(posedge clk_i) disable iff (rst_i)
    req_valid_i && !req_ready_i |=> req_valid_i && $stable(
      req_vpn_i
  ) && $stable(
      req_asid_i
  ));

  one_walk :
  assert property (@(posedge clk_i) disable iff (rst_i) req_valid_i |-> !outstanding_q);

  resp_expected :
  assert property (@(posedge clk_i) disable iff (rst_i) resp_valid_i && !rst_q |-> outstanding_q);

  // the walker reads satp in the acceptance cycle
  logic foreign_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      foreign_q <= 1'b0;
    end else if (req_valid_i && req_ready_i) begin
      foreign_q <= (satp_i[63:60] != SATP_SV39) || (satp_i[59:44] != req_asid_i);
    end
  end

  foreign_walk_dropped :
  assert property (@(posedge clk_i) disable iff (rst_i)
    resp_valid_i && outstanding_q && foreign_q |-> !install_i && !record_i);

  foreign_walk_seen :
  cover property (@(posedge clk_i) disable iff (rst_i) resp_valid_i && outstanding_q && foreign_q);

  quiet_in_reset :
  assert property (@(posedge clk_i) rst_i || rst_q |-> !req_valid_i);

  known_control :
  assert property (@(posedge clk_i) disable iff (rst_i) !$isunknown({req_valid_i, ev_miss_i}));

  known_req :
  assert property (@(posedge clk_i) disable iff (rst_i) req_valid_i |-> !$isunknown(
      {req_vpn_i, req_asid_i}
  ));

  known_fetch :
  assert property (@(posedge clk_i) disable iff (rst_i) fetch_req_i |-> !$isunknown(
      {fetch_hit_i, fetch_fault_i}
  ) && (!fetch_hit_i || fetch_fault_i || !$isunknown(
      fetch_ppn_i
  )) && (!fetch_fault_i || !$isunknown(
      fetch_cause_i
  )));

  known_prefetch :
  assert property (@(posedge clk_i) disable iff (rst_i) prefetch_req_i |-> !$isunknown(
      {prefetch_hit_i, prefetch_fault_i}
  ) && (!prefetch_hit_i || prefetch_fault_i || !$isunknown(
      prefetch_ppn_i
  )));

endmodule

bind nfe_itlb nfe_itlb_chk u_itlb_chk (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .req_valid_i(l2tlb.req_valid),
    .req_ready_i(l2tlb.req_ready),
    .req_vpn_i(l2tlb.req_vpn),
    .req_asid_i(l2tlb.req_asid),
    .resp_valid_i(l2tlb.resp_valid),
    .satp_i(csr.satp),
    .install_i(walk_install),
    .record_i(walk_record),
    .fetch_req_i(fetch_port.req),
    .fetch_hit_i(fetch_port.hit),
    .fetch_fault_i(fetch_port.fault),
    .fetch_ppn_i(fetch_port.ppn),
    .fetch_cause_i(fetch_port.cause),
    .prefetch_req_i(prefetch_port.req),
    .prefetch_hit_i(prefetch_port.hit),
    .prefetch_fault_i(prefetch_port.fault),
    .prefetch_ppn_i(prefetch_port.ppn),
    .prefetch_cause_i(prefetch_port.cause),
    .ev_miss_i(ev_miss_o),
    .fetch_pre_hit_i(fetch_answer_q.hit),
    .fetch_pre_fault_i(fetch_answer_q.fault),
    .fetch_pre_cause_i(fetch_answer_q.cause),
    .fetch_pre_ppn_i(fetch_answer_q.ppn),
    .prefetch_pre_hit_i(prefetch_answer_q.hit),
    .prefetch_pre_fault_i(prefetch_answer_q.fault),
    .prefetch_pre_ppn_i(prefetch_answer_q.ppn),
    .priv_i(csr.priv),
    .pmpcfg_i(csr.pmpcfg),
    .pmpaddr_i(csr.pmpaddr)
);
