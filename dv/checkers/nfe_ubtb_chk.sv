module nfe_ubtb_chk
  import nfe_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    input logic [UBTB_ENTRIES-1:0] match,
    input logic [UBTB_ENTRIES-1:0] valid,
    input logic wr,
    input logic wr_hit,
    input logic [$clog2(UBTB_ENTRIES)-1:0] wr_hit_idx
);

  // one entry per block start
  a_single_match :
  assert property (@(posedge clk_i) disable iff (rst_i) $onehot0(match));

  a_update_valid_entry :
  assert property (@(posedge clk_i) disable iff (rst_i) wr && wr_hit |-> valid[wr_hit_idx]);

endmodule

bind nfe_ubtb nfe_ubtb_chk u_chk (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .match(match),
    .valid(valid_q),
    .wr(wr_i),
    .wr_hit(wr_hit_i),
    .wr_hit_idx(wr_hit_idx_i)
);
