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
  localparam logic [1:0] MODE_OFF = 2'd0;
  localparam logic [1:0] MODE_TOR = 2'd1;
  localparam logic [1:0] MODE_NAPOT = 2'd3;
  localparam int unsigned CFG_X = 2;
  localparam int unsigned CFG_L = 7;

  typedef logic [PMP_ADDR_W-1:0] pmp_addr_t;

  // tor keeps the two bounds, napot keeps base and compare mask
  typedef struct packed {
    logic [1:0] mode;
    logic grant;
    logic [PPN_W-1:0] low;
    logic [PPN_W-1:0] high;
  } region_t;

  region_t [PMP_ENTRIES-1:0] region_d;
  region_t [PMP_ENTRIES-1:0] region_q;
  logic machine_q;

  // decode, one cycle behind the csr inputs
  always_comb begin
    for (int i = 0; i < PMP_ENTRIES; i++) begin
      pmp_addr_t napot;
      // verilator lint_off UNUSEDSIGNAL
      pmp_addr_t care;
      // verilator lint_on UNUSEDSIGNAL
      logic [PPN_W-1:0] below;

      // napot reads the bits under the granule as ones, tor as zeros
      napot = addr_i[i] | pmp_addr_t'({(GRANULE_W - 1) {1'b1}});
      care = ~(napot ^ (napot + pmp_addr_t'(1)));
      below = (i == 0) ? '0 : addr_i[(i==0)?0 : i-1][PMP_ADDR_W-1:GRANULE_W];

      region_d[i].grant = cfg_i[i][CFG_X] || ((priv_i == PRIV_M) && !cfg_i[i][CFG_L]);
      case (cfg_i[i][4:3])
        MODE_TOR: begin
          region_d[i].mode = MODE_TOR;
          region_d[i].low  = below;
          region_d[i].high = addr_i[i][PMP_ADDR_W-1:GRANULE_W];
        end
        MODE_NAPOT: begin
          region_d[i].mode = MODE_NAPOT;
          region_d[i].low  = napot[PMP_ADDR_W-1:GRANULE_W] & care[PMP_ADDR_W-1:GRANULE_W];
          region_d[i].high = care[PMP_ADDR_W-1:GRANULE_W];
        end
        default: begin
          region_d[i].mode = MODE_OFF;
          region_d[i].low  = '0;
          region_d[i].high = '0;
        end
      endcase
    end
  end

  // the privilege is registered beside the regions, so no input reaches allow_o
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      region_q  <= '0;
      machine_q <= 1'b0;
    end else begin
      region_q  <= region_d;
      machine_q <= priv_i == PRIV_M;
    end
  end

  // lowest matching entry decides; m mode obeys locked entries only
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic [PMP_ENTRIES-1:0] match;
    logic [PMP_ENTRIES-1:0] first;
    logic [PMP_ENTRIES-1:0] grant;

    always_comb begin
      for (int i = 0; i < PMP_ENTRIES; i++) begin
        case (region_q[i].mode)
          MODE_TOR: match[i] = (ppn_i[port] >= region_q[i].low) && (ppn_i[port] < region_q[i].high);
          MODE_NAPOT: match[i] = (ppn_i[port] & region_q[i].high) == region_q[i].low;
          default: match[i] = 1'b0;
        endcase
        grant[i] = region_q[i].grant;
      end
      first = match & (~match + PMP_ENTRIES'(1));
    end

    assign allow_o[port] = (|match) ? (|(first & grant)) : machine_q;
  end

endmodule
