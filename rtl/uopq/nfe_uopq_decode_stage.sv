module nfe_uopq_decode_stage
  import nfe_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    nfe_redirect_if.unit redirect,
    nfe_uop_wr_if.uopq decode,
    nfe_uopq_wr_if.producer queue
);

  localparam int unsigned GROUP_W = $clog2(UOPQ_IN_W + 1);

  logic held_q;
  logic [UOPQ_IN_W-1:0] uop_v_q;
  uop_t [UOPQ_IN_W-1:0] uop_q;
  ftq_idx_t ftq_idx_q;
  logic block_end_q;
  logic [GROUP_W-1:0] size_q;

  logic flush_all;
  logic write;
  logic load;
  logic [GROUP_W-1:0] size;

  assign flush_all = redirect.valid && redirect.flush_all;

  // credit rule, on the registers of both sides
  assign write = held_q && !rst_i && !flush_all && queue.open &&
      (ftq_idx_q == queue.expect_idx) && (size_q <= queue.free);

  assign decode.ready = !held_q || write;
  assign load = decode.valid && decode.ready && !flush_all;

  always_comb begin
    size = '0;
    for (int lane = 0; lane < UOPQ_IN_W; lane++) begin
      size = size + GROUP_W'(decode.uop_v[lane]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || flush_all) begin
      held_q <= 1'b0;
    end else if (load) begin
      held_q <= 1'b1;
    end else if (write) begin
      held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      uop_v_q <= decode.uop_v;
      uop_q <= decode.uop;
      ftq_idx_q <= decode.ftq_idx;
      block_end_q <= decode.block_end;
      size_q <= size;
    end
  end

  assign queue.held = held_q;
  assign queue.valid = write;
  assign queue.uop_v = uop_v_q;
  assign queue.uop = uop_q;
  assign queue.ftq_idx = ftq_idx_q;
  assign queue.block_end = block_end_q;

endmodule
