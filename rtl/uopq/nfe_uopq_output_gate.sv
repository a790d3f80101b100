// kept as a module of its own, so that synthesis neither shares these gates with the flush of the
// queue flops nor buffers the late inputs in front of them
(* keep_hierarchy *)
module nfe_uopq_output_gate
  import nfe_pkg::*;
(
    input logic rst_i,
    input logic redirect_valid_i,
    input logic redirect_flush_all_i,
    input logic [DELIVER_W-1:0] present_i,
    input logic uop_ready_i,
    input logic dec_held_i,
    input ftq_idx_t dec_ftq_idx_i,
    input logic [UOPQ_IN_W-1:0] dec_uop_v_i,
    input logic uoc_held_i,
    input ftq_idx_t uoc_ftq_idx_i,
    input logic [UOPQ_IN_W-1:0] uoc_uop_v_i,
    input ftq_idx_t expect_i,
    input logic [UOPQ_IN_W-1:0] beyond_i,
    output logic [DELIVER_W-1:0] uop_valid_o,
    output logic ev_full_o,
    output logic ev_bubble_o
);

  logic quiet;
  logic dec_over;
  logic uoc_over;

  // the presented flops clear only at the edge that ends the first reset cycle
  assign quiet = rst_i || (redirect_valid_i && redirect_flush_all_i);

  assign uop_valid_o = quiet ? '0 : present_i;
  assign ev_bubble_o = uop_ready_i && (quiet || !present_i[0]);

  assign dec_over = (dec_uop_v_i & beyond_i) != '0;
  assign uoc_over = (uoc_uop_v_i & beyond_i) != '0;

  assign ev_full_o = !(redirect_valid_i && redirect_flush_all_i) &&
      ((dec_held_i && dec_ftq_idx_i == expect_i && dec_over) ||
       (uoc_held_i && uoc_ftq_idx_i == expect_i && uoc_over));

endmodule
