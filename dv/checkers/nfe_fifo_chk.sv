module nfe_fifo_chk #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned PEEK = 1,
    parameter int unsigned COUNT_W = 3
) (
    input logic clk_i,
    input logic rst_i,
    input logic clear_i,
    input logic push_i,
    input logic [WIDTH-1:0] data_i,
    input logic pop_i,
    input logic [PEEK-1:0][WIDTH-1:0] data_o,
    input logic full_o,
    input logic empty_o,
    input logic [COUNT_W-1:0] count_o
);

  // reference queue, shifted toward entry 0 on a pop
  logic [DEPTH-1:0][WIDTH-1:0] model_q;
  int model_count_q;
  logic [PEEK-1:0] peek_ok;

  always_ff @(posedge clk_i) begin
    if (rst_i || clear_i) begin
      model_count_q <= 0;
    end else begin
      logic [DEPTH-1:0][WIDTH-1:0] entries;
      int total;

      entries = model_q;
      total   = model_count_q;
      if (pop_i && total > 0) begin
        for (int k = 0; k < DEPTH - 1; k++) entries[k] = entries[k+1];
        total--;
      end
      if (push_i && total < int'(DEPTH)) begin
        entries[total] = data_i;
        total++;
      end
      model_q <= entries;
      model_count_q <= total;
    end
  end

  always_comb begin
    for (int k = 0; k < PEEK; k++) begin
      peek_ok[k] = (k >= model_count_q) || (data_o[k] == model_q[k]);
    end
  end

  // handshake
  no_push_full :
  assert property (@(posedge clk_i) disable iff (rst_i) clear_i || !(push_i && full_o));
  no_pop_empty :
  assert property (@(posedge clk_i) disable iff (rst_i) clear_i || !(pop_i && empty_o));

  // count and flags
  count_match :
  assert property (@(posedge clk_i) disable iff (rst_i) int'(count_o) == model_count_q)
  else $error("fifo count %0d, reference %0d", count_o, model_count_q);
  flags_match :
  assert property (@(posedge clk_i) disable iff (rst_i)
      (full_o == (model_count_q == int'(DEPTH))) && (empty_o == (model_count_q == 0)));

  // order
  data_order :
  assert property (@(posedge clk_i) disable iff (rst_i) &peek_ok)
  else $error("fifo data out of order, peek ok %b", peek_ok);

endmodule

bind nfe_fifo nfe_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .PEEK   (PEEK),
    .COUNT_W(COUNT_W)
) u_fifo_chk (
    .clk_i  (clk_i),
    .rst_i  (rst_i),
    .clear_i(clear_i),
    .push_i (push_i),
    .data_i (data_i),
    .pop_i  (pop_i),
    .data_o (data_o),
    .full_o (full_o),
    .empty_o(empty_o),
    .count_o(count_o)
);
