module nfe_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned PEEK = 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_i,
    input logic clear_i,

    input logic push_i,
    input logic [WIDTH-1:0] data_i,
    input logic pop_i,

    // data_o[0] is the head, data_o[k] the entry k places behind it
    output logic [PEEK-1:0][WIDTH-1:0] data_o,
    output logic full_o,
    output logic empty_o,
    output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned SUM_W = PTR_W + 1;

  logic [DEPTH-1:0][WIDTH-1:0] entry_q;
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] tail_q;
  logic [COUNT_W-1:0] count_q;

  function automatic logic [PTR_W-1:0] wrap(logic [SUM_W-1:0] position);
    return (position >= SUM_W'(DEPTH)) ? PTR_W'(position - SUM_W'(DEPTH)) : PTR_W'(position);
  endfunction

  assign full_o  = (count_q == COUNT_W'(DEPTH));
  assign empty_o = (count_q == '0);
  assign count_o = count_q;

  for (genvar k = 0; k < PEEK; k++) begin : g_peek
    assign data_o[k] = entry_q[wrap(SUM_W'(head_q)+SUM_W'(k))];
  end

  // storage, not reset
  always_ff @(posedge clk_i) begin
    if (push_i) entry_q[tail_q] <= data_i;
  end

  // pointers
  always_ff @(posedge clk_i) begin
    if (rst_i || clear_i) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) tail_q <= wrap(SUM_W'(tail_q) + SUM_W'(1));
      if (pop_i) head_q <= wrap(SUM_W'(head_q) + SUM_W'(1));
      count_q <= count_q + COUNT_W'(push_i) - COUNT_W'(pop_i);
    end
  end

endmodule
