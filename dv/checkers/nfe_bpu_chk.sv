module nfe_bpu_chk
  import nfe_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int unsigned TAGE_TABLES = nfe_pkg::TAGE_TABLES
    // verilator lint_on VARHIDDEN
) (
    input logic clk_i,
    input logic rst_i,
    input logic s0_valid,
    input logic s1_valid,
    input logic s0_wr,
    input ftq_idx_t s0_idx,
    input vaddr_t s0_start,
    input snap_t s0_snap,
    input logic full,
    input logic s1_wr,
    input ftq_idx_t s1_idx,
    input pred_t s1_pred,
    input meta_t s1_meta,
    input logic s1_override,
    input logic redirect_valid,
    input logic halted,
    input logic ev_override,
    input logic s0_lookup,
    input logic [1:0] s0_bank,
    input vaddr_t s1_start,
    input logic btb_we,
    input logic [BTB_SET_W-1:0] btb_set,
    input logic [BTB_SLOTS-1:0] bim_we,
    input logic [TAGE_MAX_TABLES-1:0][BTB_SLOTS-1:0] tage_we,
    input logic ind_we,
    input logic [IND_IDX_W-1:0] ind_idx,
    input logic hist_differs,
    input logic btb_hit,
    input btb_entry_t btb_entry
);

  function automatic logic absent_tables_zero(meta_t meta);
    logic ok;
    ok = 1'b1;
    for (int unsigned t = TAGE_TABLES; t < TAGE_MAX_TABLES; t++) begin
      ok &= meta.tage[t] == '0;
    end
    return ok;
  endfunction

  // an indirect write and a lookup never share a bank, the lookup is launched again
  a_write_lookup_banks :
  assert property (@(posedge clk_i) disable iff (rst_i)
      s0_lookup |-> !(ind_we && (ind_idx[1:0] == s0_bank)));

  // bimodal and tagged writes have their own read port and never stall s0
  a_bim_tage_write_no_stall :
  assert property (@(posedge clk_i) disable iff (rst_i)
      s0_valid && ((|bim_we) || (|tage_we)) && !btb_we && !ind_we
      |-> s0_lookup && (s0_wr || full || halted || s1_override || redirect_valid));

  // s1 reads the BTB bank of the lookup of the previous cycle, which no BTB write shared
  a_s1_btb_lookup :
  assert property (@(posedge clk_i) disable iff (rst_i) s1_valid |-> $past(
      s0_lookup && !(btb_we && (btb_set[1:0] == s0_bank))
  ) && (s1_start == $past(
      s0_start
  )));

  a_hist_override :
  assert property (@(posedge clk_i) disable iff (rst_i) s1_wr && hist_differs |-> s1_override);

  a_hist_update_shape :
  assert property (@(posedge clk_i) disable iff (rst_i)
      s1_wr |-> (s1_pred.hist_cnt <= 2) && (!s1_pred.hist_taken || (s1_pred.hist_cnt != 0)));

  a_absent_tables_zero :
  assert property (@(posedge clk_i) disable iff (rst_i) s1_wr |-> absent_tables_zero(s1_meta));

  // the entry that hits in s1, checked in reset too but not in the first reset cycle,
  // which starts from an arbitrary state. The miter of mutant row 28 assumes the second.
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) if (rst_i) reset_seen <= 1'b1;

  a_hit_slot_ends_differ :
  assert property (@(posedge clk_i)
      reset_seen && s1_valid && btb_hit && btb_entry.slot[0].v && btb_entry.slot[1].v
      |-> btb_entry.slot[0].end_off != btb_entry.slot[1].end_off);

  a_hit_slots_in_limit :
  assert property (@(posedge clk_i)
      reset_seen && s1_valid && btb_hit |-> (!btb_entry.slot[0].v
      || ({1'b0, btb_entry.slot[0].end_off} < block_limit(s1_start))) && (!btb_entry.slot[1].v
      || ({1'b0, btb_entry.slot[1].end_off} < block_limit(s1_start))));

  // ftq handshake
  a_no_write_when_full :
  assert property (@(posedge clk_i) disable iff (rst_i) s0_wr |-> !full);

  a_no_write_on_redirect :
  assert property (@(posedge clk_i) disable iff (rst_i) s0_wr |-> !redirect_valid && !s1_override);

  a_s1_follows_s0 :
  assert property (@(posedge clk_i) disable iff (rst_i) s1_wr |-> !$past(
      rst_i
  ) && $past(
      s0_wr
  ) && (s1_idx == $past(
      s0_idx
  )));

  a_s1_squashed_by_redirect :
  assert property (@(posedge clk_i) disable iff (rst_i) $past(redirect_valid) |-> !s1_wr);

  a_override_needs_s1 :
  assert property (@(posedge clk_i) disable iff (rst_i) s1_override |-> s1_wr);

  a_override_event :
  assert property (@(posedge clk_i) disable iff (rst_i) ev_override == s1_override);

  a_s1_has_successor :
  assert property (@(posedge clk_i) disable iff (rst_i) s1_valid |-> s0_valid);

  // final prediction shape
  a_taken_needs_hit :
  assert property (@(posedge clk_i) disable iff (rst_i) s1_wr && s1_pred.taken |-> s1_pred.btb_hit);

  a_taken_slot_active :
  assert property (@(posedge clk_i) disable iff (rst_i)
      s1_wr && s1_pred.taken |-> s1_pred.slot[s1_pred.taken_slot].v
          && (s1_pred.slot[s1_pred.taken_slot].end_off == s1_pred.end_off));

  a_miss_meta_empty :
  assert property (@(posedge clk_i) disable iff (rst_i)
      s1_wr && !s1_pred.btb_hit |-> (s1_meta.entry == '0) && (s1_pred.slot == '0));

  // known outputs out of reset
  a_known_control :
  assert property (@(posedge clk_i) disable iff (rst_i) !$isunknown(
      {s0_wr, s1_wr, s1_override, ev_override}
  ));

  a_known_s0 :
  assert property (@(posedge clk_i) disable iff (rst_i) s0_wr |-> !$isunknown({s0_start, s0_snap}));

  a_known_s1 :
  assert property (@(posedge clk_i) disable iff (rst_i) s1_wr |-> !$isunknown(
      {s1_idx, s1_pred, s1_meta}
  ));

endmodule

bind nfe_bpu nfe_bpu_chk #(
    .TAGE_TABLES(TAGE_TABLES)
) u_chk (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .s0_valid(s0_valid_q),
    .s1_valid(s1_valid_q),
    .s0_wr(ftq.s0_wr),
    .s0_idx(ftq.s0_idx),
    .s0_start(ftq.s0_start),
    .s0_snap(ftq.s0_snap),
    .full(ftq.full),
    .s1_wr(ftq.s1_wr),
    .s1_idx(ftq.s1_idx),
    .s1_pred(ftq.s1_pred),
    .s1_meta(ftq.s1_meta),
    .s1_override(ftq.s1_override),
    .redirect_valid(redirect.valid),
    .halted(redirect.halted),
    .ev_override(ev_override_o),
    .s0_lookup(s0_lookup),
    .s0_bank(s0_bank),
    .s1_start(s1_q.start),
    .btb_we(train.btb_we),
    .btb_set(train.btb_set),
    .bim_we(train.bim_we),
    .tage_we(train.tage_we),
    .ind_we(train.ind_we),
    .ind_idx(train.ind_idx),
    .hist_differs(hist_differs),
    .btb_hit(btb_hit),
    .btb_entry(btb_entry)
);
