module nfe_uopq_formal_top
  import nfe_pkg::*;
#(
    parameter int unsigned DEPTH = UOPQ_DEPTH
) (
    input logic clk_i,
    input logic rst_i,
    input logic redirect_valid,
    input logic redirect_flush_all,
    input ftq_idx_t redirect_ftq_idx,
    input logic dec_held,
    input logic dec_valid,
    input logic [UOPQ_IN_W-1:0] dec_uop_v,
    input logic [UOPQ_IN_W-1:0] dec_mark,
    input logic [UOPQ_IN_W-1:0] dec_fault,
    input ftq_idx_t dec_ftq_idx,
    input logic dec_block_end,
    input logic uoc_held,
    input logic uoc_valid,
    input logic [UOPQ_IN_W-1:0] uoc_uop_v,
    input logic [UOPQ_IN_W-1:0] uoc_mark,
    input logic [UOPQ_IN_W-1:0] uoc_fault,
    input ftq_idx_t uoc_ftq_idx,
    input logic uoc_block_end,
    input logic uop_ready,
    output logic [DELIVER_W-1:0] uop_valid,
    output logic [DELIVER_W-1:0] uop_mark,
    output ftq_idx_t expect_idx,
    output logic [$clog2(UOPQ_IN_W+1)-1:0] free,
    output logic open,
    output logic ev_full,
    output logic ev_bubble
);
  nfe_redirect_if u_redirect_if ();
  nfe_uopq_wr_if u_dec_if ();
  nfe_uopq_wr_if u_uoc_if ();

  uop_t [DELIVER_W-1:0] uop;

  assign u_redirect_if.valid = redirect_valid;
  assign u_redirect_if.cause = redirect_flush_all ? CAUSE_MISPREDICT : CAUSE_PREDECODE;
  assign u_redirect_if.ftq_idx = redirect_ftq_idx;
  assign u_redirect_if.offset = '0;
  assign u_redirect_if.target = '0;
  assign u_redirect_if.flush_all = redirect_flush_all;
  assign u_redirect_if.inclusive = 1'b1;
  assign u_redirect_if.kind = BR_NONE;
  assign u_redirect_if.taken = 1'b0;
  assign u_redirect_if.rvc = 1'b0;
  assign u_redirect_if.br_target = '0;
  assign u_redirect_if.sfence_vaddr = '0;
  assign u_redirect_if.sfence_asid = '0;
  assign u_redirect_if.sfence_rs1_zero = 1'b0;
  assign u_redirect_if.sfence_rs2_zero = 1'b0;
  assign u_redirect_if.halted = 1'b0;

  // one payload bit per micro-op is enough to tell the followed one from the rest, and the fault
  // bit drives the stop
  always_comb begin
    for (int lane = 0; lane < UOPQ_IN_W; lane++) begin
      u_dec_if.uop[lane] = '0;
      u_dec_if.uop[lane].instr[0] = dec_mark[lane];
      u_dec_if.uop[lane].fault = dec_fault[lane];
      u_uoc_if.uop[lane] = '0;
      u_uoc_if.uop[lane].instr[0] = uoc_mark[lane];
      u_uoc_if.uop[lane].fault = uoc_fault[lane];
    end
  end

  // the producers follow the credit rule by the checker's assumptions
  assign u_dec_if.held = dec_held;
  assign u_dec_if.valid = dec_valid;
  assign u_dec_if.uop_v = dec_uop_v;
  assign u_dec_if.ftq_idx = dec_ftq_idx;
  assign u_dec_if.block_end = dec_block_end;
  assign u_uoc_if.held = uoc_held;
  assign u_uoc_if.valid = uoc_valid;
  assign u_uoc_if.uop_v = uoc_uop_v;
  assign u_uoc_if.ftq_idx = uoc_ftq_idx;
  assign u_uoc_if.block_end = uoc_block_end;
  assign expect_idx = u_dec_if.expect_idx;
  assign free = u_dec_if.free;
  assign open = u_dec_if.open;

  for (genvar slot = 0; slot < DELIVER_W; slot++) begin : g_slot
    assign uop_mark[slot] = uop[slot].instr[0];
  end

  nfe_uopq #(
      .DEPTH(DEPTH)
  ) u_uopq (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .redirect(u_redirect_if.unit),
      .dec(u_dec_if.uopq),
      .uoc(u_uoc_if.uopq),
      .uop_valid_o(uop_valid),
      .uop_o(uop),
      .uop_ready_i(uop_ready),
      .ev_full_o(ev_full),
      .ev_bubble_o(ev_bubble)
  );
endmodule
