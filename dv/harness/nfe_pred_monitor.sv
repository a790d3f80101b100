module nfe_pred_monitor
  import nfe_pkg::*;
#(
    parameter int unsigned FTQ_DEPTH = nfe_pkg::FTQ_DEPTH
) (
    input logic clk_i,
    input logic rst_i,
    input logic [PC_W-1:0] boot_addr_i,
    input logic [COMMIT_W-1:0] commit_valid_i,
    input logic [COMMIT_W-1:0][FTQ_IDX_W-1:0] commit_ftq_idx_i,
    input logic [COMMIT_W-1:0] commit_last_i,
    nfe_bpu_ftq_if bpu_ftq,
    nfe_redirect_if redirect,
    nfe_ftq_ctrl_if ftq_ctrl,
    nfe_train_if train
);

  import "DPI-C" function void nfe_pred_dpi_config(input int unsigned ftq_depth);

  import "DPI-C" function void nfe_pred_dpi_reset(input longint unsigned boot_addr);

  import "DPI-C" function void nfe_pred_dpi_pipe_state(
    input longint unsigned cycle,
    input bit s0_write,
    input bit s1_override,
    input bit full
  );

  import "DPI-C" function void nfe_pred_dpi_commit(
    input longint unsigned cycle,
    input int unsigned idx,
    input bit last
  );

  import "DPI-C" function void nfe_pred_dpi_redirect(
    input longint unsigned cycle,
    input int unsigned cause,
    input int unsigned idx,
    input int unsigned offset,
    input longint unsigned target,
    input bit inclusive,
    input int unsigned kind,
    input bit taken,
    input bit rvc,
    input longint unsigned br_target
  );

  import "DPI-C" function void nfe_pred_dpi_s1(
    input longint unsigned cycle,
    input int unsigned idx,
    input int unsigned end_off,
    input bit taken,
    input int unsigned taken_slot,
    input longint unsigned target,
    input bit hit,
    input bit p0_v,
    input int unsigned p0_kind,
    input int unsigned p0_end,
    input longint unsigned p0_target,
    input bit p1_v,
    input int unsigned p1_kind,
    input int unsigned p1_end,
    input longint unsigned p1_target,
    input int unsigned hit_way,
    input int unsigned set_valid,
    input int unsigned tag,
    input int unsigned ft,
    input bit e0_v,
    input int unsigned e0_kind,
    input int unsigned e0_end,
    input longint unsigned e0_target,
    input bit e1_v,
    input int unsigned e1_kind,
    input int unsigned e1_end,
    input longint unsigned e1_target,
    input int unsigned ctr0,
    input int unsigned ctr1
  );

  import "DPI-C" function void nfe_pred_dpi_s0(
    input longint unsigned cycle,
    input int unsigned idx,
    input longint unsigned start,
    input int unsigned snap_ptr,
    input longint unsigned snap_top,
    input bit discard
  );

  import "DPI-C" function void nfe_pred_dpi_train(
    input longint unsigned cycle,
    input int unsigned idx,
    input longint unsigned start
  );

  import "DPI-C" function void nfe_pred_dpi_btb_write(
    input longint unsigned cycle,
    input int unsigned set,
    input int unsigned way,
    input int unsigned tag,
    input int unsigned ft,
    input bit e0_v,
    input int unsigned e0_kind,
    input int unsigned e0_end,
    input longint unsigned e0_target,
    input bit e1_v,
    input int unsigned e1_kind,
    input int unsigned e1_end,
    input longint unsigned e1_target
  );

  import "DPI-C" function void nfe_pred_dpi_bim_write(
    input longint unsigned cycle,
    input int unsigned we,
    input int unsigned index,
    input int unsigned ctr0,
    input int unsigned ctr1
  );

  import "DPI-C" function void nfe_pred_dpi_cycle_end(input longint unsigned cycle);

  longint unsigned cycle;
  logic rst_q;

  pred_t s1_pred;
  meta_t s1_meta;
  snap_t s0_snap;
  btb_entry_t write_entry;
  ftq_entry_t tr_entry;

  assign s1_pred = bpu_ftq.s1_pred;
  assign s1_meta = bpu_ftq.s1_meta;
  assign s0_snap = bpu_ftq.s0_snap;
  assign write_entry = train.btb_entry;
  assign tr_entry = ftq_ctrl.tr_entry;

  initial nfe_pred_dpi_config(FTQ_DEPTH);

  always @(posedge clk_i) begin
    rst_q <= rst_i;
    if (rst_i) begin
      cycle <= 0;
      nfe_pred_dpi_reset(64'(boot_addr_i[VA_W-1:0]));
    end else begin
      // s0 write, override and FTQ full, for the bubble measure
      nfe_pred_dpi_pipe_state(cycle, bpu_ftq.s0_wr, bpu_ftq.s1_override, bpu_ftq.full);

      // commit port, ignored in the first cycle after reset
      if (!rst_q) begin
        for (int slot = 0; slot < COMMIT_W; slot++) begin
          if (commit_valid_i[slot]) begin
            nfe_pred_dpi_commit(cycle, 32'(commit_ftq_idx_i[slot]), commit_last_i[slot]);
          end
        end
      end

      // applied redirect
      if (redirect.valid) begin
        nfe_pred_dpi_redirect(cycle, 32'(redirect.cause), 32'(redirect.ftq_idx), 32'(redirect.offset),
                              64'(redirect.target), redirect.inclusive, 32'(redirect.kind), redirect.taken,
                              redirect.rvc, 64'(redirect.br_target));
      end

      // final prediction
      if (bpu_ftq.s1_wr) begin
        nfe_pred_dpi_s1(cycle, 32'(bpu_ftq.s1_idx), 32'(s1_pred.end_off), s1_pred.taken,
                        32'(s1_pred.taken_slot), 64'(s1_pred.target), s1_pred.btb_hit,
                        s1_pred.slot[0].v, 32'(s1_pred.slot[0].kind), 32'(s1_pred.slot[0].end_off),
                        64'(s1_pred.slot[0].target), s1_pred.slot[1].v, 32'(s1_pred.slot[1].kind),
                        32'(s1_pred.slot[1].end_off), 64'(s1_pred.slot[1].target), 32'(s1_meta.hit_way),
                        32'(s1_meta.set_valid), 32'(s1_meta.entry.tag), 32'(s1_meta.entry.ft),
                        s1_meta.entry.slot[0].v, 32'(s1_meta.entry.slot[0].kind),
                        32'(s1_meta.entry.slot[0].end_off), 64'(s1_meta.entry.slot[0].target),
                        s1_meta.entry.slot[1].v, 32'(s1_meta.entry.slot[1].kind),
                        32'(s1_meta.entry.slot[1].end_off), 64'(s1_meta.entry.slot[1].target),
                        32'(s1_meta.bim_ctr[0]), 32'(s1_meta.bim_ctr[1]));
      end

      // block written in s0
      if (bpu_ftq.s0_wr) begin
        nfe_pred_dpi_s0(cycle, 32'(bpu_ftq.s0_idx), 64'(bpu_ftq.s0_start), 32'(s0_snap.ras_ptr),
                        64'(s0_snap.ras_top), bpu_ftq.s1_override);
      end

      // training step and array writes
      if (ftq_ctrl.tr_take) begin
        nfe_pred_dpi_train(cycle, 32'(ftq_ctrl.tr_idx), 64'(tr_entry.start));
      end
      if (train.btb_we) begin
        nfe_pred_dpi_btb_write(cycle, 32'(train.btb_set), 32'(train.btb_way), 32'(write_entry.tag),
                               32'(write_entry.ft), write_entry.slot[0].v, 32'(write_entry.slot[0].kind),
                               32'(write_entry.slot[0].end_off), 64'(write_entry.slot[0].target),
                               write_entry.slot[1].v, 32'(write_entry.slot[1].kind),
                               32'(write_entry.slot[1].end_off), 64'(write_entry.slot[1].target));
      end
      if (|train.bim_we) begin
        nfe_pred_dpi_bim_write(cycle, 32'(train.bim_we), 32'(train.bim_idx), 32'(train.bim_ctr[0]),
                               32'(train.bim_ctr[1]));
      end

      nfe_pred_dpi_cycle_end(cycle);
      cycle <= cycle + 1;
    end
  end

endmodule

bind nfe_top nfe_pred_monitor #(
    .FTQ_DEPTH(FTQ_DEPTH)
) u_pred_monitor (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .boot_addr_i(boot_addr_i),
    .commit_valid_i(commit_valid_i),
    .commit_ftq_idx_i(commit_ftq_idx_i),
    .commit_last_i(commit_last_i),
    .bpu_ftq(u_bpu_ftq_if),
    .redirect(u_redirect_if),
    .ftq_ctrl(u_ftq_ctrl_if),
    .train(u_train_if)
);
