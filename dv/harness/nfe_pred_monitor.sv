module nfe_pred_monitor
  import nfe_pkg::*;
#(
    parameter int unsigned FTQ_DEPTH = nfe_pkg::FTQ_DEPTH,
    parameter int unsigned TAGE_TABLES = nfe_pkg::TAGE_TABLES
) (
    input logic clk_i,
    input logic rst_i,
    input logic [PC_W-1:0] boot_addr_i,
    input logic [COMMIT_W-1:0] commit_valid_i,
    input logic [COMMIT_W-1:0][FTQ_IDX_W-1:0] commit_ftq_idx_i,
    input logic [COMMIT_W-1:0] commit_last_i,
    input logic succ_used_i,
    nfe_bpu_ftq_if bpu_ftq,
    nfe_redirect_if redirect,
    nfe_ftq_ctrl_if ftq_ctrl,
    nfe_train_if train
);

  import "DPI-C" function void nfe_pred_dpi_config(
    input int unsigned ftq_depth,
    input int unsigned tage_tables
  );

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

  import "DPI-C" function void nfe_pred_dpi_s0_hist(
    input int unsigned ptr,
    input longint unsigned h0,
    input longint unsigned h1,
    input longint unsigned h2,
    input longint unsigned h3,
    input int unsigned f0,
    input int unsigned f1,
    input int unsigned f2,
    input int unsigned f3,
    input int unsigned f4,
    input int unsigned f5,
    input int unsigned f6,
    input int unsigned f7,
    input int unsigned ind_fold,
    input int unsigned drop
  );

  import "DPI-C" function void nfe_pred_dpi_s1_tage(
    input int unsigned hist_cnt,
    input bit hist_taken,
    input longint unsigned t0,
    input longint unsigned t1,
    input longint unsigned t2,
    input longint unsigned t3,
    input longint unsigned t4,
    input longint unsigned t5,
    input longint unsigned t6,
    input longint unsigned t7,
    input int unsigned ind_idx,
    input int unsigned ind_tag,
    input bit ind_v,
    input int unsigned ind_entry_tag,
    input longint unsigned ind_target
  );

  import "DPI-C" function void nfe_pred_dpi_tage_write(
    input longint unsigned cycle,
    input int unsigned table_index,
    input int unsigned slot,
    input int unsigned idx,
    input int unsigned tag,
    input int unsigned ctr,
    input int unsigned u
  );

  import "DPI-C" function void nfe_pred_dpi_ind_write(
    input longint unsigned cycle,
    input int unsigned idx,
    input int unsigned tag,
    input longint unsigned target
  );

  import "DPI-C" function void nfe_pred_dpi_successor_observed();

  import "DPI-C" function void nfe_pred_dpi_successor_hit(input longint unsigned cycle);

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

  // h[i] of the written block, read from the buffer at the snapshot pointer
  logic [GHIST_LEN-1:0] s0_history;
  always_comb begin
    for (int i = 0; i < GHIST_LEN; i++) begin
      s0_history[i] = bpu_ftq.s0_ghist[GHIST_PTR_W'(s0_snap.hist.ptr - GHIST_PTR_W'(i))];
    end
  end

  // folded registers and dropped bits, packed as the model unpacks them
  logic [TAGE_MAX_TABLES-1:0][31:0] s0_fold_word;
  logic [31:0] s0_drop_word;
  always_comb begin
    s0_drop_word = '0;
    for (int t = 0; t < TAGE_MAX_TABLES; t++) begin
      s0_fold_word[t] = 32'(s0_snap.hist.fold[t].idx) | (32'(s0_snap.hist.fold[t].tag1) << 7) |
          (32'(s0_snap.hist.fold[t].tag2) << 16);
    end
    for (int t = 0; t <= TAGE_MAX_TABLES; t++) begin
      s0_drop_word = s0_drop_word | (32'(s0_snap.hist.drop[t]) << (3 * t));
    end
  end

  // tagged metadata of the final prediction, one word per table
  logic [TAGE_MAX_TABLES-1:0][63:0] s1_tage_word;
  always_comb begin
    for (int t = 0; t < TAGE_MAX_TABLES; t++) begin
      s1_tage_word[t] = 64'(s1_meta.tage[t].idx) | (64'(s1_meta.tage[t].tag) << 9);
      for (int s = 0; s < BTB_SLOTS; s++) begin
        s1_tage_word[t] = s1_tage_word[t] | (64'(s1_meta.tage[t].slot[s].v) << (18 + 15 * s)) |
            (64'(s1_meta.tage[t].slot[s].tag) << (19 + 15 * s)) |
            (64'(s1_meta.tage[t].slot[s].ctr) << (28 + 15 * s)) |
            (64'(s1_meta.tage[t].slot[s].u) << (31 + 15 * s));
      end
    end
  end

  initial begin
    nfe_pred_dpi_config(FTQ_DEPTH, TAGE_TABLES);
    nfe_pred_dpi_successor_observed();
  end

  always @(posedge clk_i) begin
    rst_q <= rst_i;
    if (rst_i) begin
      cycle <= 0;
      nfe_pred_dpi_reset(64'(boot_addr_i[VA_W-1:0]));
    end else begin
      // s0 write, override and FTQ full, for the bubble measure
      nfe_pred_dpi_pipe_state(cycle, bpu_ftq.s0_wr, bpu_ftq.s1_override && !redirect.valid,
                              bpu_ftq.full);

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
      if (bpu_ftq.s1_wr && !redirect.valid) begin
        nfe_pred_dpi_s1_tage(32'(s1_pred.hist_cnt), s1_pred.hist_taken, s1_tage_word[0], s1_tage_word[1],
                             s1_tage_word[2], s1_tage_word[3], s1_tage_word[4], s1_tage_word[5],
                             s1_tage_word[6], s1_tage_word[7], 32'(s1_meta.ind.idx), 32'(s1_meta.ind.tag),
                             s1_meta.ind.v, 32'(s1_meta.ind.entry.tag), 64'(s1_meta.ind.entry.target));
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
        nfe_pred_dpi_s0_hist(32'(s0_snap.hist.ptr), s0_history[63:0], s0_history[127:64],
                             s0_history[191:128], s0_history[255:192], s0_fold_word[0], s0_fold_word[1],
                             s0_fold_word[2], s0_fold_word[3], s0_fold_word[4], s0_fold_word[5],
                             s0_fold_word[6], s0_fold_word[7], 32'(s0_snap.hist.ind_fold), s0_drop_word);
        nfe_pred_dpi_s0(cycle, 32'(bpu_ftq.s0_idx), 64'(bpu_ftq.s0_start), 32'(s0_snap.ras_ptr),
                        64'(s0_snap.ras_top), bpu_ftq.s1_override && !redirect.valid);
      end

      // training step and array writes
      if (ftq_ctrl.tr_take && ftq_ctrl.tr_valid) begin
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
      for (int t = 0; t < TAGE_MAX_TABLES; t++) begin
        for (int s = 0; s < BTB_SLOTS; s++) begin
          if (train.tage_we[t][s]) begin
            nfe_pred_dpi_tage_write(cycle, t, s, 32'(train.tage_idx[t]), 32'(train.tage_entry[t][s].tag),
                                    32'(train.tage_entry[t][s].ctr), 32'(train.tage_entry[t][s].u));
          end
        end
      end
      if (train.ind_we) begin
        nfe_pred_dpi_ind_write(cycle, 32'(train.ind_idx), 32'(train.ind_entry.tag),
                               64'(train.ind_entry.target));
      end

      // successor-table hint, a performance count only
      if (succ_used_i) begin
        nfe_pred_dpi_successor_hit(cycle);
      end

      nfe_pred_dpi_cycle_end(cycle);
      cycle <= cycle + 1;
    end
  end

endmodule

bind nfe_top nfe_pred_monitor #(
    .FTQ_DEPTH(FTQ_DEPTH),
    .TAGE_TABLES(TAGE_TABLES)
) u_pred_monitor (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .boot_addr_i(boot_addr_i),
    .commit_valid_i(commit_valid_i),
    .commit_ftq_idx_i(commit_ftq_idx_i),
    .commit_last_i(commit_last_i),
    .succ_used_i(u_bpu.s0_succ_used),
    .bpu_ftq(u_bpu_ftq_if),
    .redirect(u_redirect_if),
    .ftq_ctrl(u_ftq_ctrl_if),
    .train(u_train_if)
);
