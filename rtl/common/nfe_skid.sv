module nfe_skid #(
    parameter int unsigned WIDTH = 8
) (
    input logic clk_i,
    input logic rst_i,
    input logic flush_i,

    input logic in_valid_i,
    output logic in_ready_o,
    input logic [WIDTH-1:0] in_data_i,

    output logic out_valid_o,
    input logic out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  logic held_q;
  logic [WIDTH-1:0] held_data_q;
  logic catch;

  // the ready of the producer is the flop alone
  assign in_ready_o = !held_q;

  assign out_valid_o = !flush_i && (held_q || in_valid_i);
  assign out_data_o = held_q ? held_data_q : in_data_i;

  assign catch = !held_q && in_valid_i && !out_ready_i;

  always_ff @(posedge clk_i) begin
    if (rst_i || flush_i) begin
      held_q <= 1'b0;
    end else if (held_q) begin
      held_q <= !out_ready_i;
    end else begin
      held_q <= catch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (catch) held_data_q <= in_data_i;
  end

endmodule
