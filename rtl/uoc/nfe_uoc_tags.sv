module nfe_uoc_tags
  import nfe_pkg::*;
  import nfe_uoc_pkg::*;
#(
    parameter  int unsigned SETS   = 64,
    parameter  int unsigned CLEARS = 3,
    parameter  int unsigned WAYS   = UOC_WAYS,
    localparam int unsigned SET_W  = $clog2(SETS)
) (
    input logic clk_i,
    input logic rst_i,
    nfe_redirect_if.unit redirect,
    nfe_inval_if.uoc inval,

    // lookup read of the two windows of a block
    input logic lk_read_i,
    input logic [1:0][SET_W-1:0] lk_set_i,
    output logic [1:0][WAYS-1:0] lk_valid_o,
    output logic [1:0][WAYS-1:0] lk_kill_o,
    output uoc_tag_t [1:0][WAYS-1:0] lk_tag_o,

    // metadata rows of the last lookup read, by bank
    output uoc_meta_t [1:0][WAYS-1:0] lk_meta_o,

    // build read of one set
    input logic [SET_W-1:0] bc_set_i,
    output logic [WAYS-1:0] bc_valid_o,
    output logic [WAYS-1:0] bc_used_o,
    output uoc_tag_t [WAYS-1:0] bc_tag_o,

    // lines that a hit streams, and a line that a declined build ages
    input logic use_i,
    input logic [1:0][SET_W-1:0] use_set_i,
    input logic [1:0][WAYS-1:0] use_ways_i,
    input logic age_i,
    input logic [SET_W-1:0] age_set_i,
    input logic [SLOT_W-1:0] age_way_i,

    // valid clears for parity errors and replaced chains
    input logic [CLEARS-1:0] clr_valid_i,
    input logic [CLEARS-1:0][SET_W-1:0] clr_set_i,
    input logic [CLEARS-1:0][WAYS-1:0] clr_ways_i,

    // line write
    input logic wr_valid_i,
    input logic [SET_W-1:0] wr_set_i,
    input logic [SLOT_W-1:0] wr_way_i,
    input uoc_tag_t wr_tag_i,
    input uoc_meta_t wr_meta_i,

    // state for the bound checker
    output logic [SETS-1:0][WAYS-1:0] valid_o,
    output uoc_tag_t [SETS-1:0][WAYS-1:0] tag_o
);

  logic [SETS-1:0][WAYS-1:0] valid_q;
  uoc_tag_t [SETS-1:0][WAYS-1:0] tag_q;

  logic fence_i;
  logic sfence;
  logic fence_all;

  assign fence_i = redirect.valid && (redirect.cause == CAUSE_FENCE_I);
  assign sfence = redirect.valid && (redirect.cause == CAUSE_SFENCE_VMA);
  assign fence_all = fence_i || (inval.valid && inval.all) ||
      (sfence && redirect.sfence_rs1_zero && redirect.sfence_rs2_zero);

  // I-cache lines named by a line tag
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic line_reported(uoc_tag_t tag, logic [SET_W-1:0] set);
    logic [IC_SET_W-1:0] line_set;
    line_set = {tag.vtag[2:0], set[3:1]};
    return inval.valid && !inval.all &&
        (((line_set == inval.set) && (tag.way_a == inval.way)) ||
         (tag.has_b && ((line_set + IC_SET_W'(1)) == inval.set) && (tag.way_b == inval.way)));
  endfunction

  // sfence.vma by address at the line's page level and by asid; global lines keep their asid
  function automatic logic line_fenced(uoc_tag_t tag);
    logic [VA_W-1:PAGE_OFF_W] page;
    logic [VA_W-1:PAGE_OFF_W] fenced;
    logic [VA_W-1:PAGE_OFF_W] mask;
    logic address_hit;
    logic asid_hit;
    page   = tag.vtag[VTAG_W-1:3];
    fenced = redirect.sfence_vaddr[VA_W-1:PAGE_OFF_W];
    case (tag.level)
      2'd0: mask = '1;
      2'd1: mask = {{(VA_W - 21) {1'b1}}, 9'd0};
      default: mask = {{(VA_W - 30) {1'b1}}, 18'd0};
    endcase
    address_hit = redirect.sfence_rs1_zero || (((page ^ fenced) & mask) == '0);
    asid_hit = redirect.sfence_rs2_zero || (!tag.global_page && (tag.asid == redirect.sfence_asid));
    return sfence && tag.translated && address_hit && asid_hit;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // lines that leave this cycle
  logic [SETS-1:0][WAYS-1:0] kill;

  always_comb begin
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        kill[s][w] = fence_all || line_reported(tag_q[s][w], SET_W'(s)) || line_fenced(tag_q[s][w]);
        for (int c = 0; c < CLEARS; c++) begin
          if (clr_valid_i[c] && (clr_set_i[c] == SET_W'(s)) && clr_ways_i[c][w]) kill[s][w] = 1'b1;
        end
      end
    end
  end

  // a report of a written line in the write cycle leaves it invalid
  logic write_keep;

  assign write_keep = !fence_all && !line_reported(wr_tag_i, wr_set_i) && !line_fenced(wr_tag_i);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      valid_q <= '0;
    end else begin
      for (int s = 0; s < SETS; s++) begin
        for (int w = 0; w < WAYS; w++) begin
          if (wr_valid_i && (wr_set_i == SET_W'(s)) && (wr_way_i == SLOT_W'(w))) begin
            valid_q[s][w] <= write_keep;
          end else if (kill[s][w]) begin
            valid_q[s][w] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (wr_valid_i && (wr_set_i == SET_W'(s)) && (wr_way_i == SLOT_W'(w))) begin
          tag_q[s][w] <= wr_tag_i;
        end
      end
    end
  end

  // a line is written unused and marked used by every hit that streams it
  logic [SETS-1:0][WAYS-1:0] used_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      used_q <= '0;
    end else begin
      for (int s = 0; s < SETS; s++) begin
        for (int w = 0; w < WAYS; w++) begin
          if (wr_valid_i && (wr_set_i == SET_W'(s)) && (wr_way_i == SLOT_W'(w))) begin
            used_q[s][w] <= 1'b0;
          end else if (use_i && (((use_set_i[0] == SET_W'(s)) && use_ways_i[0][w]) ||
                                 ((use_set_i[1] == SET_W'(s)) && use_ways_i[1][w]))) begin
            used_q[s][w] <= 1'b1;
          end else if (age_i && (age_set_i == SET_W'(s)) && (age_way_i == SLOT_W'(w))) begin
            used_q[s][w] <= 1'b0;
          end
        end
      end
    end
  end

  // reads
  for (genvar window = 0; window < 2; window++) begin : g_lookup
    assign lk_valid_o[window] = valid_q[lk_set_i[window]];
    assign lk_kill_o[window]  = kill[lk_set_i[window]];
    assign lk_tag_o[window]   = tag_q[lk_set_i[window]];
  end

  assign bc_valid_o = valid_q[bc_set_i];
  assign bc_used_o = used_q[bc_set_i];
  assign bc_tag_o = tag_q[bc_set_i];

  // per-parcel metadata, one register file per bank and way
  localparam int unsigned META_ROWS = SETS / 2;
  localparam int unsigned META_ROW_W = $clog2(META_ROWS);
  localparam int unsigned META_W = $bits(uoc_meta_t);

  // depths without a register-file macro stay in flops
  localparam bit META_MACRO = (META_ROWS == 32) || (META_ROWS == 64) || (META_ROWS % 128 == 0);

  for (genvar bank = 0; bank < 2; bank++) begin : g_meta_bank
    logic [META_ROW_W-1:0] read_row;

    assign read_row = (lk_set_i[0][0] == bank[0]) ? lk_set_i[0][SET_W-1:1] : lk_set_i[1][SET_W-1:1];

    for (genvar way = 0; way < WAYS; way++) begin : g_way
      logic write;
      logic [META_W-1:0] row_out;

      assign write = wr_valid_i && (wr_set_i[0] == bank[0]) && (wr_way_i == SLOT_W'(way));

      nfe_ram_1r1w #(
          .DEPTH(META_ROWS),
          .WIDTH(META_W),
          .MACRO(META_MACRO)
      ) u_meta (
          .clk_i  (clk_i),
          .re_i   (lk_read_i),
          .raddr_i(read_row),
          .rdata_o(row_out),
          .we_i   (write),
          .waddr_i(wr_set_i[SET_W-1:1]),
          .wdata_i(wr_meta_i),
          .wmask_i({META_W{1'b1}})
      );

      assign lk_meta_o[bank][way] = row_out;
    end
  end

  assign valid_o = valid_q;
  assign tag_o = tag_q;

endmodule
