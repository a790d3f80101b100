// Kept whole in synthesis, which then maps the compare of the late end for delay rather than
// area.
(* keep_hierarchy *)
module nfe_icache_prefetch_take
  import nfe_pkg::*;
(
    input logic [OFF_W-1:0] end_i,
    // all ones for a block that cannot cross
    input logic [OFF_W-1:0] limit_i,
    // every condition but the room for a second line
    input logic ready_i,
    input logic room_two_i,
    output logic take_o
);

  assign take_o = ready_i && (room_two_i || (end_i <= limit_i));

endmodule
