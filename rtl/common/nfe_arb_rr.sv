module nfe_arb_rr #(
    parameter int unsigned N = 4,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic clk_i,
    input logic rst_i,

    input logic [N-1:0] req_i,
    // grant taken, priority moves past it
    input logic advance_i,

    output logic [N-1:0] grant_o,
    output logic [INDEX_W-1:0] grant_index_o,
    output logic grant_any_o
);

  // lowest priority goes to the requester granted last
  logic [N-1:0] mask_q;
  logic [N-1:0] masked;
  logic [N-1:0] pick;

  assign masked = req_i & mask_q;
  assign pick   = (masked != '0) ? masked : req_i;

  always_comb begin
    grant_o = '0;
    grant_index_o = '0;
    for (int r = N - 1; r >= 0; r--) begin
      if (pick[r]) begin
        grant_o = N'(1) << r;
        grant_index_o = INDEX_W'(r);
      end
    end
  end

  assign grant_any_o = |req_i;

  // requesters above the granted one come first next time
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      mask_q <= '1;
    end else if (advance_i && grant_any_o) begin
      mask_q <= ~((grant_o << 1) - N'(1));
    end
  end

endmodule
