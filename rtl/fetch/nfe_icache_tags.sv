module nfe_icache_tags
  import nfe_pkg::*;
#(
    parameter int unsigned LINE_W = PA_W - 6
) (
    input logic clk_i,
    input logic rst_i,
    input logic fence_i,

    // rows of a fetch launch, the line and the one after it
    input logic [IC_SET_W-1:0] read_set_i,
    output logic [1:0][IC_WAYS-1:0] read_valid_o,
    output logic [1:0][IC_WAYS-1:0][PPN_W-1:0] read_tag_o,
    output logic [1:0][IC_WAYS-1:0] read_parity_o,

    // fill install, victim chosen here
    input logic install_valid_i,
    input logic [LINE_W-1:0] install_line_i,
    output logic install_write_o,
    output logic install_replace_o,
    output logic [IC_WAY_W-1:0] install_way_o,

    // invalidation after a parity error
    input logic drop_valid_i,
    input logic [IC_SET_W-1:0] drop_set_i,
    input logic [IC_WAY_W-1:0] drop_way_i,

    // replacement state touched by fetch hits
    input logic [1:0] touch_valid_i,
    input logic [1:0][IC_SET_W-1:0] touch_set_i,
    input logic [1:0][IC_WAY_W-1:0] touch_way_i,

    // prefetch probe of a line and of the next set in the same page
    input logic [LINE_W-1:0] probe_line_i,
    output logic [1:0] probe_present_o
);

  localparam int unsigned PLRU_W = IC_WAYS - 1;
  localparam int unsigned PAIRS = IC_SETS / 2;
  localparam int unsigned PAIR_W = IC_SET_W - 1;

  typedef struct packed {
    logic [IC_WAYS-1:0] valid;
    logic [IC_WAYS-1:0][PPN_W-1:0] tag;
    logic [IC_WAYS-1:0] parity;
  } row_t;

  logic [IC_SETS-1:0][IC_WAYS-1:0] valid_q;
  logic [IC_SETS-1:0][IC_WAYS-1:0][PPN_W-1:0] tag_q;
  logic [IC_SETS-1:0][IC_WAYS-1:0] parity_q;
  logic [IC_SETS-1:0][PLRU_W-1:0] plru_q;

  // tree plru, a node bit points to the half holding the victim
  function automatic logic [PLRU_W-1:0] plru_touch(logic [PLRU_W-1:0] bits,
                                                   logic [IC_WAY_W-1:0] way);
    logic [PLRU_W-1:0] next;
    next = bits;
    next[0] = !way[2];
    if (way[2]) next[2] = !way[1];
    else next[1] = !way[1];
    case (way[2:1])
      2'd0: next[3] = !way[0];
      2'd1: next[4] = !way[0];
      2'd2: next[5] = !way[0];
      default: next[6] = !way[0];
    endcase
    return next;
  endfunction

  function automatic logic [IC_WAY_W-1:0] plru_victim(logic [PLRU_W-1:0] bits);
    logic top;
    logic middle;
    logic bottom;
    top = bits[0];
    middle = top ? bits[2] : bits[1];
    case ({
      top, middle
    })
      2'd0: bottom = bits[3];
      2'd1: bottom = bits[4];
      2'd2: bottom = bits[5];
      default: bottom = bits[6];
    endcase
    return {top, middle, bottom};
  endfunction

  // A way with a parity error holds no line. A way whose tag matches has the parity of the
  // looked-up tag, so its stored parity bit is checked against that, which keeps the parity
  // tree off the row read.
  function automatic logic [IC_WAYS-1:0] good_hits(row_t row, logic [PPN_W-1:0] tag);
    logic [IC_WAYS-1:0] hits;
    logic parity;
    parity = ^tag;
    for (int w = 0; w < IC_WAYS; w++) begin
      hits[w] = row.valid[w] && (row.tag[w] == tag) && (row.parity[w] == parity);
    end
    return hits;
  endfunction

  // rows split by the low set bit, so a set and the next one come from different halves
  row_t [PAIRS-1:0] even_rows;
  row_t [PAIRS-1:0] odd_rows;

  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
    assign even_rows[pair] = '{valid_q[2*pair], tag_q[2*pair], parity_q[2*pair]};
    assign odd_rows[pair]  = '{valid_q[2*pair+1], tag_q[2*pair+1], parity_q[2*pair+1]};
  end

  // rows of a set and the next one, with one read per half
  function automatic row_t [1:0] row_pair(logic [IC_SET_W-1:0] set);
    row_t even;
    row_t odd;
    even = even_rows[set[IC_SET_W-1:1]+PAIR_W'(set[0])];
    odd  = odd_rows[set[IC_SET_W-1:1]];
    return set[0] ? {even, odd} : {odd, even};
  endfunction

  // fetch rows
  row_t [1:0] read_rows;

  assign read_rows = row_pair(read_set_i);

  for (genvar r = 0; r < 2; r++) begin : g_read
    assign read_valid_o[r]  = read_rows[r].valid;
    assign read_tag_o[r]    = read_rows[r].tag;
    assign read_parity_o[r] = read_rows[r].parity;
  end

  // install, free way first, else the plru victim
  logic [IC_SET_W-1:0] install_set;
  logic [PPN_W-1:0] install_tag;
  logic [IC_WAYS-1:0] install_free;
  logic install_present;

  assign install_set = install_line_i[IC_SET_W-1:0];
  assign install_tag = install_line_i[LINE_W-1:IC_SET_W];
  assign install_present = |good_hits(
      '{valid_q[install_set], tag_q[install_set], parity_q[install_set]}, install_tag
  );
  assign install_write_o = install_valid_i && !install_present && !fence_i;
  assign install_replace_o = install_write_o && !install_free[install_way_o];

  always_comb begin
    install_free  = ~valid_q[install_set];
    install_way_o = plru_victim(plru_q[install_set]);
    for (int w = IC_WAYS - 1; w >= 0; w--) begin
      if (install_free[w]) install_way_o = IC_WAY_W'(w);
    end
  end

  // valid bits
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      valid_q <= '0;
    end else if (fence_i) begin
      valid_q <= '0;
    end else begin
      if (drop_valid_i) valid_q[drop_set_i][drop_way_i] <= 1'b0;
      if (install_write_o) valid_q[install_set][install_way_o] <= 1'b1;
    end
  end

  // tags and their parity, not reset
  always_ff @(posedge clk_i) begin
    if (install_write_o) begin
      tag_q[install_set][install_way_o] <= install_tag;
      parity_q[install_set][install_way_o] <= ^install_tag;
    end
  end

  // An install wins a row that a touch shares. The two touches, which arrive late from the tag
  // stage, never share a row, so each selects the new value of its row at the last step.
  logic [PLRU_W-1:0] install_bits;
  logic [1:0][PLRU_W-1:0] touch_bits;
  logic [IC_SETS-1:0][PLRU_W-1:0] plru_d;

  assign install_bits = plru_touch(plru_q[install_set], install_way_o);

  for (genvar k = 0; k < 2; k++) begin : g_touch
    assign touch_bits[k] = plru_touch(plru_q[touch_set_i[k]], touch_way_i[k]);
  end

  always_comb begin
    for (int set = 0; set < IC_SETS; set++) begin
      logic install_here;
      install_here = install_write_o && (install_set == IC_SET_W'(set));
      plru_d[set]  = install_here ? install_bits : plru_q[set];
      for (int k = 0; k < 2; k++) begin
        if (touch_valid_i[k] && (touch_set_i[k] == IC_SET_W'(set)) && !install_here) begin
          plru_d[set] = touch_bits[k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) plru_q <= '0;
    else plru_q <= plru_d;
  end

  // prefetch probes; the second is not used for the last set of a page
  row_t [1:0] probe_rows;

  assign probe_rows = row_pair(probe_line_i[IC_SET_W-1:0]);

  for (genvar k = 0; k < 2; k++) begin : g_probe
    assign probe_present_o[k] = |good_hits(probe_rows[k], probe_line_i[LINE_W-1:IC_SET_W]);
  end

endmodule
