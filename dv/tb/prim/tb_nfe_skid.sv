module tb_nfe_skid;

  localparam int unsigned WIDTH = 24;

  logic clk;
  logic rst;
  logic flush;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;

  logic [WIDTH-1:0] model[$];
  logic [WIDTH-1:0] next_word;
  int unsigned seed;
  int cycles;
  int errors;
  int sent;
  int received;
  int flushes;
  int stalls;

  nfe_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i(clk),
      .rst_i(rst),
      .flush_i(flush),
      .in_valid_i(in_valid),
      .in_ready_o(in_ready),
      .in_data_i(in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o(out_data)
  );

  always #5 clk = !clk;

  task automatic fail(string what);
    $display("FAIL tb_nfe_skid seed=%0d %s", seed, what);
    errors++;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 50000;
    void'($urandom(seed));
    clk = 0;
    rst = 1;
    flush = 0;
    in_valid = 0;
    in_data = '0;
    out_ready = 0;
    next_word = '0;
    repeat (3) @(posedge clk);
    #1 rst = 0;

    for (int cycle = 0; cycle < cycles + 20; cycle++) begin
      logic draining;
      logic in_take;
      logic out_take;

      // the producer keeps an offer until it is taken, except across a flush
      draining = (cycle >= cycles);
      flush = !draining && ($urandom_range(0, 299) == 0);
      if (!in_valid && !draining) begin
        in_valid = ($urandom_range(0, 99) < 70);
        if (in_valid) begin
          in_data = next_word;
          next_word++;
        end
      end
      out_ready = draining || ($urandom_range(0, 99) < 60);
      #1;

      // nothing added on the way through an empty buffer
      if (in_ready && in_valid && !flush && !out_valid) fail("offer not passed through");
      if (out_valid && out_ready) begin
        if (model.size() == 0 && !(in_valid && in_ready)) fail("output with nothing sent");
        else if (model.size() == 0 && out_data != in_data) fail("pass-through data differs");
        else if (model.size() != 0 && out_data != model[0]) fail("output out of order");
      end
      if (!in_ready) stalls++;
      in_take  = in_valid && in_ready;
      out_take = out_valid && out_ready;

      // inputs change one step after the edge, clear of the flops sampling them
      @(posedge clk);
      #1;
      if (flush) begin
        model.delete();
        in_valid = 0;
        flushes++;
      end else begin
        if (in_take) begin
          model.push_back(in_data);
          in_valid = 0;
          sent++;
        end
        if (out_take) begin
          void'(model.pop_front());
          received++;
        end
      end
    end

    if (model.size() != 0) fail("words left behind after drain");
    if (errors == 0 && received > 0 && stalls > 0) begin
      $display("PASS tb_nfe_skid seed=%0d sent=%0d received=%0d flushes=%0d stalls=%0d", seed,
               sent, received, flushes, stalls);
    end else begin
      $display("FAIL tb_nfe_skid seed=%0d errors=%0d", seed, errors);
    end
    $finish;
  end

endmodule
