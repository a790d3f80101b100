// models the pins and the read-old timing rule of the macro, not its internals
module fakeregfile_128x64 (
    input logic rclk,
    input logic ren_in,
    input logic [6:0] raddr_in,
    output logic [63:0] rdata_out,
    input logic wclk,
    input logic wen_in,
    input logic [6:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in
);

  logic [63:0] mem[128];

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      for (int unsigned column = 0; column < 64; column++) begin
        if (wmask_in[column]) begin
          mem[waddr_in][column] <= wdata_in[column];
        end
      end
    end
  end

endmodule
