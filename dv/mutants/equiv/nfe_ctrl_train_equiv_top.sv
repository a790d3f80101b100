module nfe_ctrl_train_equiv_top
  import nfe_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    input logic take_i,
    input ftq_entry_t entry_i,
    input logic launch_i,
    input logic [$clog2(BTB_BANKS)-1:0] launch_bank_i
);

  nfe_train_if original ();
  nfe_train_if mutant ();

  logic original_held;
  logic mutant_held;

  // a held cycle takes no entry in either copy
  nfe_ctrl_train u_original (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .take_i(take_i && !original_held),
      .entry_i(entry_i),
      .launch_i(launch_i),
      .launch_bank_i(launch_bank_i),
      .held_o(original_held),
      .train(original.ctrl)
  );

  nfe_ctrl_train_mutant u_mutant (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .take_i(take_i && !mutant_held),
      .entry_i(entry_i),
      .launch_i(launch_i),
      .launch_bank_i(launch_bank_i),
      .held_o(mutant_held),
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

  // a held step waits in the write registers with its enables in held_we_q
  logic same_held;

  always_comb begin
    same_held = (u_original.held_q == u_mutant.held_q);
    if (u_original.held_q) begin
      same_held &= u_original.held_we_q == u_mutant.held_we_q;
      if (u_original.held_we_q.btb) begin
        same_held &= (original.btb_set == mutant.btb_set) && (original.btb_way == mutant.btb_way)
            && (original.btb_entry == mutant.btb_entry);
      end
      if (|u_original.held_we_q.bim) same_held &= original.bim_idx == mutant.bim_idx;
      for (int slot = 0; slot < BTB_SLOTS; slot++) begin
        if (u_original.held_we_q.bim[slot]) begin
          same_held &= original.bim_ctr[slot] == mutant.bim_ctr[slot];
        end
      end
      for (int t = 0; t < TAGE_MAX_TABLES; t++) begin
        if (|u_original.held_we_q.tage[t]) same_held &= original.tage_idx[t] == mutant.tage_idx[t];
        for (int slot = 0; slot < BTB_SLOTS; slot++) begin
          if (u_original.held_we_q.tage[t][slot]) begin
            same_held &= original.tage_entry[t][slot] == mutant.tage_entry[t][slot];
          end
        end
      end
      if (u_original.held_we_q.ind) begin
        same_held &= (original.ind_idx == mutant.ind_idx)
            && (original.ind_entry == mutant.ind_entry);
      end
    end
  end

  // a held cycle keeps stage 2, so its entry can predate the window of the induction
  logic stage_ends_distinct;

  assign stage_ends_distinct = !u_original.outcome_v_q || !u_original.outcome_q.btb_hit
      || !u_original.outcome_q.meta.entry.slot[0].v || !u_original.outcome_q.meta.entry.slot[1].v
      || (u_original.outcome_q.meta.entry.slot[0].end_off
          != u_original.outcome_q.meta.entry.slot[1].end_off);

  // paired state, of which outcome_q matters only while outcome_v_q is set
  logic same_state;

  assign same_state = (u_original.outcome_v_q == u_mutant.outcome_v_q)
      && (!u_original.outcome_v_q || (u_original.outcome_q == u_mutant.outcome_q)) && same_held
      && stage_ends_distinct;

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
