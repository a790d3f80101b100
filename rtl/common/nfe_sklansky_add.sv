module nfe_sklansky_add #(
    parameter int unsigned WIDTH = 41
) (
    input logic [WIDTH-1:0] a_i,
    input logic [WIDTH-1:0] b_i,
    output logic [WIDTH-1:0] sum_o,
    output logic carry_o
);

  localparam int unsigned LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  logic [LEVELS:0][WIDTH-1:0] gen;
  // the propagate of a group that already reaches bit 0 is never read (a gray cell), and
  // synthesis trims it
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LEVELS:0][WIDTH-1:0] prop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WIDTH-1:0] half_sum;
  logic [WIDTH:0] carry;

  // bit generate and propagate
  assign half_sum = a_i ^ b_i;
  assign gen[0]   = a_i & b_i;
  assign prop[0]  = half_sum;

  // exact form of the Sklansky adder in Section 3.2.2 of "Approximate CPU Design for IoT
  // End-Devices with Learning Capabilities", so every cell is kept
  // prefix tree, each level joins the upper half of every 2^(level+1) block to its lower half
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar column = 0; column < WIDTH; column++) begin : g_column
      if (((column >> level) & 1) == 1) begin : g_join
        localparam int unsigned FROM = ((column >> level) << level) - 1;
        assign gen[level+1][column] = gen[level][column] | (prop[level][column] & gen[level][FROM]);
        assign prop[level+1][column] = prop[level][column] & prop[level][FROM];
      end else begin : g_pass
        assign gen[level+1][column]  = gen[level][column];
        assign prop[level+1][column] = prop[level][column];
      end
    end
  end

  // sum
  assign carry   = {gen[LEVELS], 1'b0};
  assign sum_o   = half_sum ^ carry[WIDTH-1:0];
  assign carry_o = carry[WIDTH];

endmodule
