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

    input logic fetch_req_i,
    input logic fetch_hit_i,
    input logic fetch_fault_i,
    input logic [PPN_W-1:0] fetch_ppn_i,
    input logic [CAUSE_W-1:0] fetch_cause_i,
    input logic prefetch_req_i,
    input logic prefetch_hit_i,
    input logic prefetch_fault_i,
    input logic [PPN_W-1:0] prefetch_ppn_i,
    input logic ev_miss_i
);

  // walk accepted and not yet answered
  logic rst_q;
  logic outstanding_q;

  always_ff @(posedge clk_i) begin
    rst_q <= rst_i;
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
    .fetch_req_i(fetch_port.req),
    .fetch_hit_i(fetch_port.hit),
    .fetch_fault_i(fetch_port.fault),
    .fetch_ppn_i(fetch_port.ppn),
    .fetch_cause_i(fetch_port.cause),
    .prefetch_req_i(prefetch_port.req),
    .prefetch_hit_i(prefetch_port.hit),
    .prefetch_fault_i(prefetch_port.fault),
    .prefetch_ppn_i(prefetch_port.ppn),
    .ev_miss_i(ev_miss_o)
);
