// Kept whole in synthesis, which then maps the selects on the late final end and launch start
// for delay rather than area.
(* keep_hierarchy *)
module nfe_icache_port
  import nfe_pkg::*;
(
    // launch start
    input  logic   launch_queued_i,
    input  vaddr_t queued_start_i,
    input  vaddr_t fetch_start_i,
    output vaddr_t launch_start_o,

    // tag stage answers, one per crossing
    input logic [OFF_W-1:0] end_off_i,
    input logic [OFF_W-1:0] end_limit_i,
    input logic flush_i,
    input logic [1:0] done_i,
    input logic [1:0] fault_i,
    input logic [1:0][IC_SET_W-1:0] line_set_i,
    input logic [1:0][IC_WAY_W-1:0] line_way_i,
    input logic [1:0] drop_i,
    input logic [1:0][IC_SET_W-1:0] drop_set_i,
    input logic [1:0][IC_WAY_W-1:0] drop_way_i,

    // invalidation beside the tag stage
    input logic fence_i,
    input logic install_replace_i,
    input logic [IC_SET_W-1:0] install_set_i,
    input logic [IC_WAY_W-1:0] install_way_i,

    output logic cross_o,
    output logic lookup_valid_o,
    output logic lookup_fault_o,
    output logic [IC_SET_W-1:0] line_set_o,
    output logic [IC_WAY_W-1:0] line_way_o,
    output logic inval_valid_o,
    output logic [IC_SET_W-1:0] inval_set_o,
    output logic [IC_WAY_W-1:0] inval_way_o
);

  logic keep;
  logic [IC_SET_W-1:0] drop_set;
  logic [IC_WAY_W-1:0] drop_way;

  assign launch_start_o = launch_queued_i ? queued_start_i : fetch_start_i;

  // the limit is all ones for a block that cannot cross
  assign cross_o = end_off_i > end_limit_i;
  assign keep = !cross_o;

  // crossing selects
  assign lookup_valid_o = ((keep && done_i[0]) || (cross_o && done_i[1])) && !flush_i;
  assign lookup_fault_o = (keep && fault_i[0]) || (cross_o && fault_i[1]);
  assign line_set_o = ({IC_SET_W{keep}} & line_set_i[0]) | ({IC_SET_W{cross_o}} & line_set_i[1]);
  assign line_way_o = ({IC_WAY_W{keep}} & line_way_i[0]) | ({IC_WAY_W{cross_o}} & line_way_i[1]);
  assign drop_set = ({IC_SET_W{keep}} & drop_set_i[0]) | ({IC_SET_W{cross_o}} & drop_set_i[1]);
  assign drop_way = ({IC_WAY_W{keep}} & drop_way_i[0]) | ({IC_WAY_W{cross_o}} & drop_way_i[1]);

  // a replacement goes first, and its set and way are not behind the select
  assign inval_valid_o = fence_i || install_replace_i || (keep && drop_i[0]) || (cross_o && drop_i[1]);
  assign inval_set_o = install_replace_i ? install_set_i : drop_set;
  assign inval_way_o = install_replace_i ? install_way_i : drop_way;

endmodule
