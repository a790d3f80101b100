module nfe_ras_ind_chk
  import nfe_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    input logic push,
    input logic pop,
    input logic repair,
    input logic [RAS_PTR_W-1:0] ptr,
    input logic lookup,
    input logic [IND_IDX_W-1:0] lookup_idx,
    input logic ind_we,
    input logic [IND_IDX_W-1:0] ind_idx,
    input logic ind_hit
);

  a_push_or_pop :
  assert property (@(posedge clk_i) disable iff (rst_i) !(push && pop));

  // the pointer moves one step at most, except on repair
  a_pointer_step :
  assert property (@(posedge clk_i) disable iff (rst_i) !$past(
      rst_i
  ) && !$past(
      repair
  ) |-> (ptr == $past(
      ptr
  )) || (ptr == $past(
      ptr
  ) + 1'b1) || (ptr == $past(
      ptr
  ) - 1'b1));

  a_pointer_follows_update :
  assert property (@(posedge clk_i) disable iff (rst_i) !repair && push |=> ptr == $past(
      ptr
  ) + 1'b1);

  // a training write never meets a lookup of its bank, which nfe_bpu replays instead
  a_ind_write_bank :
  assert property (@(posedge clk_i) disable iff (rst_i)
      ind_we && lookup |-> ind_idx[1:0] != lookup_idx[1:0]);

  a_ind_hit_known :
  assert property (@(posedge clk_i) disable iff (rst_i) !$isunknown(ind_hit));

endmodule

bind nfe_ras_ind nfe_ras_ind_chk u_chk (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .push(push_i),
    .pop(pop_i),
    .repair(repair_i),
    .ptr(ptr_q),
    .lookup(lookup_i),
    .lookup_idx(ind_idx),
    .ind_we(ind_we_i),
    .ind_idx(ind_idx_i),
    .ind_hit(ind_hit_o)
);
