module tb_nfe_arb_rr #(
    parameter int unsigned N = 5
);

  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1;

  logic clk;
  logic rst;
  logic [N-1:0] req;
  logic advance;
  logic [N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;
  logic grant_any;

  int unsigned seed;
  int cycles;
  int errors;
  int grants;
  int last;
  int expected;
  int count[N];

  nfe_arb_rr #(
      .N(N)
  ) u_dut (
      .clk_i(clk),
      .rst_i(rst),
      .req_i(req),
      .advance_i(advance),
      .grant_o(grant),
      .grant_index_o(grant_index),
      .grant_any_o(grant_any)
  );

  always #5 clk = !clk;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 50000;
    void'($urandom(seed));
    clk = 0;
    rst = 1;
    req = '0;
    advance = 0;
    last = N - 1;
    repeat (3) @(posedge clk);
    #1 rst = 0;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      // requests stay up until granted, with an occasional withdrawal
      for (int r = 0; r < N; r++) begin
        if (!req[r]) req[r] = ($urandom_range(0, 99) < 40);
        else if ($urandom_range(0, 99) < 3) req[r] = 1'b0;
      end
      advance = ($urandom_range(0, 99) < 70);
      #1;

      // reference: first requester after the last one granted
      expected = -1;
      for (int step = 1; step <= N; step++) begin
        if (expected < 0 && req[(last+step)%N]) expected = (last + step) % N;
      end
      if (expected < 0) begin
        if (grant != '0 || grant_any) begin
          $display("FAIL tb_nfe_arb_rr n=%0d grant %b without request", N, grant);
          errors++;
        end
      end else if (grant != (N'(1) << expected) || int'(grant_index) != expected || !grant_any) begin
        $display("FAIL tb_nfe_arb_rr n=%0d req %b grant %b index %0d, expected %0d", N, req, grant,
                 grant_index, expected);
        errors++;
      end

      // inputs change one step after the edge, clear of the flops sampling them
      @(posedge clk);
      #1;
      if (advance && expected >= 0) begin
        last = expected;
        req[expected] = 1'b0;
        count[expected]++;
        grants++;
      end
    end

    for (int r = 0; r < N; r++) begin
      if (count[r] == 0) begin
        $display("FAIL tb_nfe_arb_rr n=%0d requester %0d never granted", N, r);
        errors++;
      end
    end
    if (errors == 0) $display("PASS tb_nfe_arb_rr n=%0d seed=%0d grants=%0d", N, seed, grants);
    else $display("FAIL tb_nfe_arb_rr n=%0d seed=%0d errors=%0d", N, seed, errors);
    $finish;
  end

endmodule
