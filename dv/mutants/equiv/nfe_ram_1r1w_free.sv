module nfe_ram_1r1w #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    parameter  bit          MACRO  = 1'b0,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic re_i,
    input logic [ADDR_W-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o,
    input logic we_i,
    input logic [ADDR_W-1:0] waddr_i,
    input logic [WIDTH-1:0] wdata_i,
    input logic [WIDTH-1:0] wmask_i
);

  // contents are not kept, so a read returns a free word
  logic [WIDTH-1:0] read_data;
  logic unused;

  assign unused = ^{MACRO, raddr_i, we_i, waddr_i, wdata_i, wmask_i};

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= read_data;
    end
  end

endmodule
