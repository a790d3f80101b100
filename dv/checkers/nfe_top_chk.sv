module nfe_top_chk
  import nfe_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    input logic [DELIVER_W-1:0] uop_valid_i,
    input logic arvalid_i,
    input logic rready_i,
    input logic tlb_req_valid_i
);

  logic reset_q;
  logic offered;

  always_ff @(posedge clk_i) reset_q <= rst_i;

  assign offered = (uop_valid_i != '0) || arvalid_i || rready_i || tlb_req_valid_i;

  // no port offers or accepts a transfer in reset or in the cycle after it
  a_ports_quiet_in_reset :
  assert property (@(posedge clk_i) rst_i || reset_q |-> !offered)
  else
    $error(
        "nfe_top: transfer in reset or the cycle after, uop_valid %b arvalid %b rready %b tlb_req_valid %b",
        uop_valid_i,
        arvalid_i,
        rready_i,
        tlb_req_valid_i
    );

endmodule

bind nfe_top nfe_top_chk u_top_chk (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .uop_valid_i(uop_valid_o),
    .arvalid_i(m_axi_arvalid_o),
    .rready_i(m_axi_rready_o),
    .tlb_req_valid_i(tlb_req_valid_o)
);
