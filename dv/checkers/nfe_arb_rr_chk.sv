module nfe_arb_rr_chk #(
    parameter int unsigned N = 4,
    parameter int unsigned INDEX_W = 2
) (
    input logic clk_i,
    input logic rst_i,
    input logic [N-1:0] req_i,
    input logic advance_i,
    input logic [N-1:0] grant_o,
    input logic [INDEX_W-1:0] grant_index_o,
    input logic grant_any_o
);

  // grants that went to others while each requester kept waiting
  int passed_q[N];

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < N; r++) begin
      if (rst_i || !req_i[r] || (advance_i && grant_o[r])) begin
        passed_q[r] <= 0;
      end else if (advance_i && grant_any_o) begin
        passed_q[r] <= passed_q[r] + 1;
      end
    end
  end

  one_hot :
  assert property (@(posedge clk_i) disable iff (rst_i) $onehot0(grant_o));
  granted_requester :
  assert property (@(posedge clk_i) disable iff (rst_i) (grant_o & ~req_i) == '0);
  work_conserving :
  assert property (@(posedge clk_i) disable iff (rst_i) grant_any_o == (req_i != '0));
  grant_any_matches :
  assert property (@(posedge clk_i) disable iff (rst_i) grant_any_o == (grant_o != '0));
  index_matches :
  assert property (@(posedge clk_i) disable iff (rst_i) grant_any_o |-> grant_o[grant_index_o]);

  for (genvar r = 0; r < N; r++) begin : g_starve
    no_starvation :
    assert property (@(posedge clk_i) disable iff (rst_i) passed_q[r] < int'(N))
    else $error("requester %0d passed over %0d times", r, passed_q[r]);
  end

endmodule

bind nfe_arb_rr nfe_arb_rr_chk #(
    .N(N),
    .INDEX_W(INDEX_W)
) u_arb_rr_chk (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .req_i(req_i),
    .advance_i(advance_i),
    .grant_o(grant_o),
    .grant_index_o(grant_index_o),
    .grant_any_o(grant_any_o)
);
