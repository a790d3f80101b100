module nfe_event_monitor
  import nfe_pkg::*;
#(
    parameter int unsigned FTQ_DEPTH = nfe_pkg::FTQ_DEPTH
) (
    input logic clk_i,
    input logic rst_i,
    nfe_bpu_ftq_if bpu_ftq,
    nfe_redirect_if redirect,
    nfe_ftq_ctrl_if ftq_ctrl,
    nfe_uoc_align_if uoc_align,
    nfe_uopq_wr_if uoc_wr,
    nfe_train_if train
);

  import "DPI-C" function void nfe_event_dpi_sample(
    input int unsigned ftq_depth,
    input bit reset,
    input bit s0_wr,
    input int unsigned s0_idx,
    input longint unsigned s0_start,
    input bit s1_override,
    input bit redirect_valid,
    input int unsigned redirect_cause,
    input int unsigned redirect_idx,
    input bit tr_take,
    input int unsigned tr_idx,
    input bit uoc_present,
    input bit dec_pop,
    input int unsigned dec_idx,
    input bit dec_hit,
    input bit uoc_wr_held,
    input bit uoc_wr_valid,
    input int unsigned uoc_wr_count,
    input int unsigned uoc_wr_idx,
    input int unsigned write_banks
  );

  logic dec_pop;
  logic dec_hit;
  logic [FTQ_IDX_W-1:0] dec_idx;
  logic uoc_present;
  logic [3:0] write_banks;

  assign uoc_present = 1'b1;
  assign dec_pop = uoc_align.dec_pop;
  assign dec_hit = uoc_align.dec_hit;
  assign dec_idx = uoc_align.dec_ftq_idx;

  // banks of the BTB and indirect-table writes, which replay a lookup of the same bank
  always_comb begin
    write_banks = '0;
    if (train.btb_we) write_banks[train.btb_set[1:0]] = 1'b1;
    if (train.ind_we) write_banks[train.ind_idx[1:0]] = 1'b1;
  end

  // values of the cycle that ends at this edge
  always @(posedge clk_i) begin
    nfe_event_dpi_sample(FTQ_DEPTH, rst_i, bpu_ftq.s0_wr, 32'(bpu_ftq.s0_idx), 64'(bpu_ftq.s0_start),
                         bpu_ftq.s1_override && !redirect.valid,
                         redirect.valid, 32'(redirect.cause), 32'(redirect.ftq_idx),
                         ftq_ctrl.tr_take && ftq_ctrl.tr_valid,
                         32'(ftq_ctrl.tr_idx), uoc_present, dec_pop, 32'(dec_idx), dec_hit, uoc_wr.held,
                         uoc_wr.valid, 32'($countones(uoc_wr.uop_v)), 32'(uoc_wr.ftq_idx), 32'(write_banks));
  end

endmodule

bind nfe_top nfe_event_monitor #(
    .FTQ_DEPTH(FTQ_DEPTH)
) u_event_monitor (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .bpu_ftq(u_bpu_ftq_if),
    .redirect(u_redirect_if),
    .ftq_ctrl(u_ftq_ctrl_if),
    .uoc_align(u_uoc_align_if),
    .uoc_wr(u_uoc_wr_if),
    .train(u_train_if)
);
