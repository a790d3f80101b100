module nfe_pmp
  import nfe_pkg::*;
#(
    parameter int unsigned PORTS = 2
) (
    input logic clk_i,
    input logic rst_i,
    input logic [PMP_ENTRIES-1:0][7:0] cfg_i,
    input logic [PMP_ENTRIES-1:0][PMP_ADDR_W-1:0] addr_i,
    input logic [1:0] priv_i,
    input logic [PORTS-1:0][PPN_W-1:0] ppn_i,
    output logic [PORTS-1:0] allow_o
);

  localparam int unsigned GRANULE_W = PAGE_OFF_W - 2;
  localparam logic [1:0] MODE_TOR = 2'd1;
  localparam logic [1:0] MODE_NAPOT = 2'd3;
  localparam int unsigned CFG_X = 2;
  localparam int unsigned CFG_L = 7;
  localparam int unsigned GROUP_W = 4;
  localparam int unsigned GROUPS = PMP_ENTRIES / GROUP_W;

  typedef logic [PMP_ADDR_W-1:0] pmp_addr_t;

  logic [PMP_ENTRIES-1:0] tor;
  logic [PMP_ENTRIES-1:0] napot;
  logic [PMP_ENTRIES-1:0] grant;
  logic [PMP_ENTRIES-1:0][PPN_W-1:0] top;
  logic [PMP_ENTRIES-1:0][PPN_W-1:0] base;
  logic [PMP_ENTRIES-1:0][PPN_W-1:0] care;

  // decode
  always_comb begin
    for (int i = 0; i < PMP_ENTRIES; i++) begin
      pmp_addr_t range;
      // verilator lint_off UNUSEDSIGNAL
      pmp_addr_t mask;
      // verilator lint_on UNUSEDSIGNAL

      // napot reads the bits under the granule as ones, tor as zeros
      range = addr_i[i] | pmp_addr_t'({(GRANULE_W - 1) {1'b1}});
      mask = ~(range ^ (range + pmp_addr_t'(1)));

      tor[i] = cfg_i[i][4:3] == MODE_TOR;
      napot[i] = cfg_i[i][4:3] == MODE_NAPOT;
      grant[i] = cfg_i[i][CFG_X] || ((priv_i == PRIV_M) && !cfg_i[i][CFG_L]);
      top[i] = addr_i[i][PMP_ADDR_W-1:GRANULE_W];
      base[i] = range[PMP_ADDR_W-1:GRANULE_W];
      care[i] = mask[PMP_ADDR_W-1:GRANULE_W];
    end
  end

  // compare in the lookup cycle. a tor range runs from the top of the entry below, so one
  // compare per entry serves both bounds
  logic [PORTS-1:0][PMP_ENTRIES-1:0] below;
  logic [PORTS-1:0][PMP_ENTRIES-1:0] match;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      for (int i = 0; i < PMP_ENTRIES; i++) begin
        below[port][i] = ppn_i[port] < top[i];
      end
      for (int i = 0; i < PMP_ENTRIES; i++) begin
        match[port][i] = (tor[i] && below[port][i] && (i == 0 || !below[port][(i==0)?0 : i-1])) ||
            (napot[i] && ((ppn_i[port] ^ base[i]) & care[i]) == '0);
      end
    end
  end

  // lowest matching entry of each group, in the lookup cycle
  logic [PORTS-1:0][GROUPS-1:0] group_match;
  logic [PORTS-1:0][GROUPS-1:0] group_allow;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      for (int g = 0; g < GROUPS; g++) begin
        logic [GROUP_W-1:0] member;
        logic [GROUP_W-1:0] lowest;

        member = match[port][g*GROUP_W+:GROUP_W];
        lowest = member & (~member + GROUP_W'(1));
        group_match[port][g] = |member;
        group_allow[port][g] = |(lowest & grant[g*GROUP_W+:GROUP_W]);
      end
    end
  end

  // the groups are registered beside the answer and decided in the next cycle, so the allow
  // outputs leave a short path from registers
  logic [PORTS-1:0][GROUPS-1:0] group_match_q;
  logic [PORTS-1:0][GROUPS-1:0] group_allow_q;
  logic machine_q;

  always_ff @(posedge clk_i) begin
    group_match_q <= group_match;
    group_allow_q <= group_allow;
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      machine_q <= 1'b0;
    end else begin
      machine_q <= priv_i == PRIV_M;
    end
  end

  // lowest matching group decides; m mode obeys locked entries only
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic [GROUPS-1:0] first;

    assign first = group_match_q[port] & (~group_match_q[port] + GROUPS'(1));
    assign allow_o[port] = (|group_match_q[port]) ? (|(first & group_allow_q[port])) : machine_q;
  end

endmodule
