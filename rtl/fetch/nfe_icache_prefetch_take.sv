// Kept whole in synthesis, which then maps the late end and the late tag probe for delay rather
// than area.
(* keep_hierarchy *)
module nfe_icache_prefetch_take
  import nfe_pkg::*;
(
    input logic [OFF_W-1:0] end_i,
    // all ones for a block that cannot cross
    input logic [OFF_W-1:0] limit_i,
    // every condition but the probe and the room for a second line
    input logic ready_i,
    input logic room_two_i,

    // oldest probe, while a block waits in translation behind it
    input logic probe_busy_i,
    input logic [1:0] uncovered_i,
    input logic [1:0] present_i,
    input logic alloc_free_i,

    output logic take_o
);

  logic [1:0] missing;
  logic probe_stays;

  // the probe stays with both lines missing, or with one that gets no fill buffer
  assign missing = uncovered_i & ~present_i;
  assign probe_stays = probe_busy_i && (missing != '0) && (!alloc_free_i || (missing == '1));

  assign take_o = ready_i && !probe_stays && (room_two_i || (end_i <= limit_i));

endmodule
