module nfe_skid_chk #(
    parameter int unsigned WIDTH = 8
) (
    input logic clk_i,
    input logic rst_i,
    input logic flush_i,
    input logic in_valid_i,
    input logic in_ready_o,
    input logic [WIDTH-1:0] in_data_i,
    input logic out_valid_o,
    input logic out_ready_i,
    input logic [WIDTH-1:0] out_data_o
);

  logic in_take;
  logic out_take;
  logic held_q;
  logic [WIDTH-1:0] held_data_q;
  logic [WIDTH-1:0] expect_data;

  assign in_take  = in_valid_i && in_ready_o;
  assign out_take = out_valid_o && out_ready_i;

  // reference of the one word that may be waiting
  always_ff @(posedge clk_i) begin
    if (rst_i || flush_i) begin
      held_q <= 1'b0;
    end else if (held_q) begin
      held_q <= !out_take || in_take;
      if (out_take && in_take) held_data_q <= in_data_i;
    end else if (in_take && !out_take) begin
      held_q <= 1'b1;
      held_data_q <= in_data_i;
    end
  end

  assign expect_data = held_q ? held_data_q : in_data_i;

  // nothing made up, nothing lost, in order
  out_from_input :
  assert property (@(posedge clk_i) disable iff (rst_i) out_take |-> held_q || in_take);
  out_in_order :
  assert property (@(posedge clk_i) disable iff (rst_i) out_take |-> out_data_o == expect_data);
  held_shown :
  assert property (@(posedge clk_i) disable iff (rst_i) held_q && !flush_i |-> out_valid_o);
  no_overrun :
  assert property (@(posedge clk_i) disable iff (rst_i) held_q |-> !in_take);

  // an offer waits for the consumer
  out_held :
  assert property (@(posedge clk_i) disable iff (rst_i)
      out_valid_o && !out_ready_i && !flush_i |=> flush_i || (out_valid_o && $stable(
      out_data_o
  )));
  quiet_in_flush :
  assert property (@(posedge clk_i) disable iff (rst_i) flush_i |-> !out_valid_o);

  // the producer sees a ready that does not wait on the consumer
  ready_from_state :
  assert property (@(posedge clk_i) disable iff (rst_i) in_ready_o == !held_q);

endmodule

bind nfe_skid nfe_skid_chk #(
    .WIDTH(WIDTH)
) u_skid_chk (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .flush_i(flush_i),
    .in_valid_i(in_valid_i),
    .in_ready_o(in_ready_o),
    .in_data_i(in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o(out_data_o)
);
