module nfe_ctrl_train_equiv_top
  import nfe_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    input logic take_i,
    input ftq_entry_t entry_i
);

  nfe_train_if original ();
  nfe_train_if mutant ();

  nfe_ctrl_train u_original (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .take_i(take_i),
      .entry_i(entry_i),
      .train(original.ctrl)
  );

  nfe_ctrl_train_mutant u_mutant (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .take_i(take_i),
      .entry_i(entry_i),
      .train(mutant.ctrl)
  );

  // the BPU reads each address and data field only with its write enable
  logic same_writes;

  always_comb begin
    same_writes = (original.btb_we == mutant.btb_we) && (original.bim_we == mutant.bim_we)
        && (original.tage_we == mutant.tage_we) && (original.ind_we == mutant.ind_we);
    if (original.btb_we) begin
      same_writes &= (original.btb_set == mutant.btb_set) && (original.btb_way == mutant.btb_way)
          && (original.btb_entry == mutant.btb_entry);
    end
    if (|original.bim_we) same_writes &= original.bim_idx == mutant.bim_idx;
    for (int slot = 0; slot < BTB_SLOTS; slot++) begin
      if (original.bim_we[slot]) same_writes &= original.bim_ctr[slot] == mutant.bim_ctr[slot];
    end
    for (int t = 0; t < TAGE_MAX_TABLES; t++) begin
      if (|original.tage_we[t]) same_writes &= original.tage_idx[t] == mutant.tage_idx[t];
      for (int slot = 0; slot < BTB_SLOTS; slot++) begin
        if (original.tage_we[t][slot]) begin
          same_writes &= original.tage_entry[t][slot] == mutant.tage_entry[t][slot];
        end
      end
    end
    if (original.ind_we) begin
      same_writes &= (original.ind_idx == mutant.ind_idx)
          && (original.ind_entry == mutant.ind_entry);
    end
  end

  // paired state, of which outcome_q matters only while outcome_v_q is set
  logic same_state;

  assign same_state = (u_original.outcome_v_q == u_mutant.outcome_v_q)
      && (!u_original.outcome_v_q || (u_original.outcome_q == u_mutant.outcome_q));

  // the two valid slots of a hit entry end at different offsets
  logic distinct_ends;

  assign distinct_ends = !entry_i.pred.btb_hit || !entry_i.meta.entry.slot[0].v
      || !entry_i.meta.entry.slot[1].v
      || (entry_i.meta.entry.slot[0].end_off != entry_i.meta.entry.slot[1].end_off);

  // both copies power up in one arbitrary state, and the first cycle is held in reset
  // verilator lint_off PROCASSINIT
  logic first_cycle = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) first_cycle <= 1'b0;

  assume property (@(posedge clk_i) !first_cycle || (rst_i && same_writes && same_state));
  assume property (@(posedge clk_i) first_cycle || !take_i || distinct_ends);

  assert property (@(posedge clk_i) same_writes);
  assert property (@(posedge clk_i) same_state);

endmodule
