module nfe_ftq_formal_top
  import nfe_pkg::*;
#(
    parameter int unsigned DEPTH = 16
) (
    input logic clk_i,
    input logic rst_i,
    input logic redirect_valid,
    input redirect_cause_e redirect_cause,
    input ftq_idx_t redirect_ftq_idx,
    input logic [OFF_W-1:0] redirect_offset,
    input logic redirect_halted,
    input logic s0_wr,
    input vaddr_t s0_start,
    input logic s1_wr,
    input ftq_idx_t s1_idx,
    input logic f_take,
    input logic pf_take,
    input logic [COMMIT_W-1:0] cm_valid,
    input ftq_idx_t [COMMIT_W-1:0] cm_idx,
    input logic [COMMIT_W-1:0] cm_last,
    input logic tr_take,
    output logic full_o,
    output logic f_valid_o,
    output logic tr_valid_o,
    output logic ev_full_o
);
  nfe_redirect_if u_redirect_if ();
  nfe_bpu_ftq_if u_bpu_ftq_if ();
  nfe_ftq_fetch_if u_ftq_fetch_if ();
  nfe_ftq_rd_if u_rd_icache_if ();
  nfe_ftq_rd_if u_rd_align_if ();
  nfe_ftq_ctrl_if u_ftq_ctrl_if ();

  assign u_redirect_if.valid = redirect_valid;
  assign u_redirect_if.cause = redirect_cause;
  assign u_redirect_if.ftq_idx = redirect_ftq_idx;
  assign u_redirect_if.offset = redirect_offset;
  assign u_redirect_if.target = '0;
  assign u_redirect_if.flush_all = 1'b1;
  assign u_redirect_if.inclusive = !(redirect_cause inside {CAUSE_EXCEPTION, CAUSE_INTERRUPT, CAUSE_DEBUG_HALT});
  assign u_redirect_if.kind = BR_NONE;
  assign u_redirect_if.taken = 1'b0;
  assign u_redirect_if.rvc = 1'b0;
  assign u_redirect_if.br_target = '0;
  assign u_redirect_if.halted = redirect_halted;
  assign u_bpu_ftq_if.s0_wr = s0_wr;
  assign u_bpu_ftq_if.s0_start = s0_start;
  assign u_bpu_ftq_if.s0_pred = '0;
  assign u_bpu_ftq_if.s0_snap = '0;
  assign u_bpu_ftq_if.s1_wr = s1_wr;
  assign u_bpu_ftq_if.s1_idx = s1_idx;
  assign u_bpu_ftq_if.s1_pred = '0;
  assign u_bpu_ftq_if.s1_meta = '0;
  assign u_bpu_ftq_if.s1_override = 1'b0;
  assign u_ftq_fetch_if.f_take = f_take;
  assign u_ftq_fetch_if.pf_take = pf_take;
  assign u_rd_icache_if.idx = '0;
  assign u_rd_align_if.idx = '0;
  assign u_ftq_ctrl_if.cm_valid = cm_valid;
  assign u_ftq_ctrl_if.cm_idx = cm_idx;
  assign u_ftq_ctrl_if.cm_last = cm_last;
  assign u_ftq_ctrl_if.tr_take = tr_take;
  assign full_o = u_bpu_ftq_if.full;
  assign f_valid_o = u_ftq_fetch_if.f_valid;
  assign tr_valid_o = u_ftq_ctrl_if.tr_valid;

  // training metadata read
  logic meta_read_q;
  ftq_idx_t meta_read_idx_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      meta_read_q <= 1'b0;
      meta_read_idx_q <= '0;
    end else begin
      meta_read_q <= u_ftq.u_meta.re_i;
      meta_read_idx_q <= ftq_idx_t'(u_ftq.u_meta.raddr_i);
    end
  end

  always_comb begin
    if (!rst_i) assert (!tr_valid_o || (meta_read_q && meta_read_idx_q == u_ftq.train_q.idx));
  end

  nfe_ftq #(
      .FTQ_DEPTH(DEPTH)
  ) u_ftq (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(u_redirect_if.unit),
      .bpu(u_bpu_ftq_if.ftq),
      .fetch(u_ftq_fetch_if.ftq),
      .rd_icache(u_rd_icache_if.ftq),
      .rd_align(u_rd_align_if.ftq),
      .ctrl(u_ftq_ctrl_if.ftq),
      .ev_full_o(ev_full_o)
  );
endmodule
