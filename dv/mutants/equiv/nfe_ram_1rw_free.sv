module nfe_ram_1rw #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 128,
    parameter  bit          MACRO  = 1'b0,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic en_i,
    input logic we_i,
    input logic [ADDR_W-1:0] addr_i,
    input logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  // contents are not kept, so a read returns a free word. The miter ties the
  // words of a pair of macros that read one address in one cycle.
  logic [WIDTH-1:0] read_data;
  logic unused;

  assign unused = ^{MACRO, addr_i, wdata_i};

  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      rdata_o <= read_data;
    end
  end

endmodule
