module tb_nfe_fifo #(
    parameter int unsigned DEPTH = 5
);

  localparam int unsigned WIDTH = 16;
  localparam int unsigned PEEK = 2;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic clk;
  logic rst;
  logic clear;
  logic push;
  logic [WIDTH-1:0] data_in;
  logic pop;
  logic [PEEK-1:0][WIDTH-1:0] data_out;
  logic full;
  logic empty;
  logic [COUNT_W-1:0] count;

  logic [WIDTH-1:0] model[$];
  int unsigned seed;
  int cycles;
  int errors;
  int pushes;
  int pops;
  int clears;
  int full_cycles;

  nfe_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .PEEK (PEEK)
  ) u_dut (
      .clk_i  (clk),
      .rst_i  (rst),
      .clear_i(clear),
      .push_i (push),
      .data_i (data_in),
      .pop_i  (pop),
      .data_o (data_out),
      .full_o (full),
      .empty_o(empty),
      .count_o(count)
  );

  always #5 clk = !clk;

  task automatic compare();
    if (int'(count) != model.size() || full != (model.size() == DEPTH) ||
        empty != (model.size() == 0)) begin
      $display("FAIL tb_nfe_fifo depth=%0d count=%0d full=%b empty=%b model=%0d", DEPTH, count,
               full, empty, model.size());
      errors++;
    end
    for (int k = 0; k < PEEK; k++) begin
      if (k < model.size() && data_out[k] != model[k]) begin
        $display("FAIL tb_nfe_fifo depth=%0d peek %0d is %h, expected %h", DEPTH, k, data_out[k],
                 model[k]);
        errors++;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 50000;
    void'($urandom(seed));
    clk = 0;
    rst = 1;
    clear = 0;
    push = 0;
    pop = 0;
    data_in = '0;
    repeat (3) @(posedge clk);
    #1 rst = 0;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      int mode;

      // phases that favour filling, draining and mixed traffic
      mode = (cycle / 500) % 3;
      compare();
      clear = ($urandom_range(0, 199) == 0);
      push = !full && ($urandom_range(0, 99) < ((mode == 0) ? 80 : (mode == 1) ? 20 : 50));
      pop = !empty && ($urandom_range(0, 99) < ((mode == 0) ? 20 : (mode == 1) ? 80 : 50));
      data_in = WIDTH'($urandom());
      @(posedge clk);
      if (clear) begin
        model.delete();
        clears++;
      end else begin
        if (pop) begin
          void'(model.pop_front());
          pops++;
        end
        if (push) begin
          model.push_back(data_in);
          pushes++;
        end
      end
      if (full) full_cycles++;
      #1;
    end

    if (errors == 0 && pushes > 0 && full_cycles > 0) begin
      $display("PASS tb_nfe_fifo depth=%0d seed=%0d pushes=%0d pops=%0d clears=%0d full_cycles=%0d",
               DEPTH, seed, pushes, pops, clears, full_cycles);
    end else begin
      $display("FAIL tb_nfe_fifo depth=%0d seed=%0d errors=%0d full_cycles=%0d", DEPTH, seed,
               errors, full_cycles);
    end
    $finish;
  end

endmodule
