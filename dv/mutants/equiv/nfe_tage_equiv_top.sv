module nfe_tage_equiv_top
  import nfe_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    input logic lookup,
    input vaddr_t lookup_start,
    input tage_fold_t [TAGE_MAX_TABLES-1:0] lookup_fold,
    input logic enable,
    input logic [PC_W-1:0] boot_addr,
    input logic redirect_valid,
    input redirect_cause_e redirect_cause,
    input logic [OFF_W-1:0] redirect_offset,
    input vaddr_t redirect_target,
    input logic redirect_inclusive,
    input br_kind_e redirect_kind,
    input logic redirect_taken,
    input logic redirect_rvc,
    input logic redirect_halted,
    input ftq_idx_t s0_idx,
    input logic full,
    input vaddr_t repair_start,
    input pred_t repair_pred,
    input snap_t repair_snap,
    input logic btb_we,
    input logic [BTB_SET_W-1:0] btb_set,
    input logic [1:0] btb_way,
    input btb_entry_t btb_entry,
    input logic [BTB_SLOTS-1:0] bim_we,
    input logic [BIM_IDX_W-1:0] bim_idx,
    input logic [BTB_SLOTS-1:0][1:0] bim_ctr,
    input logic [TAGE_MAX_TABLES-1:0][BTB_SLOTS-1:0] tage_we,
    input logic [TAGE_MAX_TABLES-1:0][TAGE_IDX_W-1:0] tage_idx,
    input tage_entry_t [TAGE_MAX_TABLES-1:0][BTB_SLOTS-1:0] tage_entry,
    input logic ind_we,
    input logic [IND_IDX_W-1:0] ind_idx,
    input ind_entry_t ind_entry
);

  typedef struct packed {
    logic [BTB_SLOTS-1:0] taken;
    logic [BTB_SLOTS-1:0][1:0] bim_ctr;
    tage_meta_t [TAGE_MAX_TABLES-1:0] meta;
  } tage_out_t;

  // the BPU and the pair share the training writes, and the pair gets its own
  // free lookup
  nfe_csr_if u_csr_if ();
  nfe_redirect_if u_redirect_if ();
  nfe_bpu_ftq_if u_ftq_if ();
  nfe_train_if u_train_if ();

  assign u_csr_if.enable = enable;
  assign u_csr_if.boot_addr = boot_addr;
  assign u_redirect_if.valid = redirect_valid;
  assign u_redirect_if.cause = redirect_cause;
  assign u_redirect_if.offset = redirect_offset;
  assign u_redirect_if.target = redirect_target;
  assign u_redirect_if.inclusive = redirect_inclusive;
  assign u_redirect_if.kind = redirect_kind;
  assign u_redirect_if.taken = redirect_taken;
  assign u_redirect_if.rvc = redirect_rvc;
  assign u_redirect_if.halted = redirect_halted;
  assign u_ftq_if.s0_idx = s0_idx;
  assign u_ftq_if.full = full;
  assign u_ftq_if.repair_start = repair_start;
  assign u_ftq_if.repair_pred = repair_pred;
  assign u_ftq_if.repair_snap = repair_snap;
  assign u_train_if.btb_we = btb_we;
  assign u_train_if.btb_set = btb_set;
  assign u_train_if.btb_way = btb_way;
  assign u_train_if.btb_entry = btb_entry;
  assign u_train_if.bim_we = bim_we;
  assign u_train_if.bim_idx = bim_idx;
  assign u_train_if.bim_ctr = bim_ctr;
  assign u_train_if.tage_we = tage_we;
  assign u_train_if.tage_idx = tage_idx;
  assign u_train_if.tage_entry = tage_entry;
  assign u_train_if.ind_we = ind_we;
  assign u_train_if.ind_idx = ind_idx;
  assign u_train_if.ind_entry = ind_entry;

  logic ev_override;

  nfe_bpu u_bpu (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .csr(u_csr_if.unit),
      .redirect(u_redirect_if.unit),
      .ftq(u_ftq_if.bpu),
      .train(u_train_if.bpu),
      .ev_override_o(ev_override)
  );

  tage_out_t original;
  tage_out_t mutant;

  nfe_tage u_original (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .lookup_i(lookup),
      .lookup_start_i(lookup_start),
      .lookup_fold_i(lookup_fold),
      .taken_o(original.taken),
      .bim_ctr_o(original.bim_ctr),
      .meta_o(original.meta),
      .train_we_i(bim_we),
      .train_idx_i(bim_idx),
      .train_ctr_i(bim_ctr),
      .tage_we_i(tage_we),
      .tage_idx_i(tage_idx),
      .tage_entry_i(tage_entry)
  );

  nfe_tage_mutant u_mutant (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .lookup_i(lookup),
      .lookup_start_i(lookup_start),
      .lookup_fold_i(lookup_fold),
      .taken_o(mutant.taken),
      .bim_ctr_o(mutant.bim_ctr),
      .meta_o(mutant.meta),
      .train_we_i(bim_we),
      .train_idx_i(bim_idx),
      .train_ctr_i(bim_ctr),
      .tage_we_i(tage_we),
      .tage_idx_i(tage_idx),
      .tage_entry_i(tage_entry)
  );

  // both copies power up in one arbitrary state, and the first cycle is held in reset
  // verilator lint_off PROCASSINIT
  logic first_cycle = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) first_cycle <= 1'b0;

  // a lookup outside reset since the last reset, of the pair and of the BPU
  logic pair_looked_up;
  logic bpu_looked_up;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      pair_looked_up <= 1'b0;
      bpu_looked_up  <= 1'b0;
    end else begin
      pair_looked_up <= pair_looked_up || lookup;
      bpu_looked_up  <= bpu_looked_up || u_bpu.s0_lookup;
    end
  end

  // bimodal register file pairs
  for (genvar slot = 0; slot < BTB_SLOTS; slot++) begin : g_bim
    logic common_read;

    always_ff @(posedge clk_i) begin
      common_read <= u_original.g_slot[slot].u_ram.re_i && u_mutant.g_slot[slot].u_ram.re_i
          && (u_original.g_slot[slot].u_ram.raddr_i == u_mutant.g_slot[slot].u_ram.raddr_i);
    end

    always_comb begin
      // the tie is made on the output register, as in the BTB miter
      if (first_cycle || common_read) begin
        assume (u_original.g_slot[slot].u_ram.rdata_o == u_mutant.g_slot[slot].u_ram.rdata_o);
      end

      // one write history
      assert (u_original.g_slot[slot].u_ram.we_i == u_mutant.g_slot[slot].u_ram.we_i);
      if (u_original.g_slot[slot].u_ram.we_i) begin
        assert ((u_original.g_slot[slot].u_ram.waddr_i == u_mutant.g_slot[slot].u_ram.waddr_i)
            && (u_original.g_slot[slot].u_ram.wdata_i == u_mutant.g_slot[slot].u_ram.wdata_i)
            && (u_original.g_slot[slot].u_ram.wmask_i == u_mutant.g_slot[slot].u_ram.wmask_i));
      end

      if (!first_cycle) begin
        assert (u_original.g_slot[slot].u_ram.rdata_o == u_mutant.g_slot[slot].u_ram.rdata_o);
      end
    end
  end

  // tagged tables, register file pairs and the state beside them
  for (genvar table_nr = 0; table_nr < TAGE_TABLES; table_nr++) begin : g_table
    for (genvar slot = 0; slot < BTB_SLOTS; slot++) begin : g_slot
      logic common_read;

      always_ff @(posedge clk_i) begin
        common_read <= u_original.g_table[table_nr].g_built.g_slot[slot].u_ram.re_i
            && u_mutant.g_table[table_nr].g_built.g_slot[slot].u_ram.re_i
            && (u_original.g_table[table_nr].g_built.g_slot[slot].u_ram.raddr_i
            == u_mutant.g_table[table_nr].g_built.g_slot[slot].u_ram.raddr_i);
      end

      always_comb begin
        if (first_cycle || common_read) begin
          assume (u_original.g_table[table_nr].g_built.g_slot[slot].u_ram.rdata_o
              == u_mutant.g_table[table_nr].g_built.g_slot[slot].u_ram.rdata_o);
        end

        assert (u_original.g_table[table_nr].g_built.g_slot[slot].u_ram.we_i
            == u_mutant.g_table[table_nr].g_built.g_slot[slot].u_ram.we_i);
        if (u_original.g_table[table_nr].g_built.g_slot[slot].u_ram.we_i) begin
          assert ((u_original.g_table[table_nr].g_built.g_slot[slot].u_ram.waddr_i
              == u_mutant.g_table[table_nr].g_built.g_slot[slot].u_ram.waddr_i)
              && (u_original.g_table[table_nr].g_built.g_slot[slot].u_ram.wdata_i
              == u_mutant.g_table[table_nr].g_built.g_slot[slot].u_ram.wdata_i)
              && (u_original.g_table[table_nr].g_built.g_slot[slot].u_ram.wmask_i
              == u_mutant.g_table[table_nr].g_built.g_slot[slot].u_ram.wmask_i));
        end

        if (!first_cycle) begin
          assert (u_original.g_table[table_nr].g_built.g_slot[slot].u_ram.rdata_o
              == u_mutant.g_table[table_nr].g_built.g_slot[slot].u_ram.rdata_o);
        end
      end
    end

    always_comb begin
      if (first_cycle) begin
        assume ((u_original.g_table[table_nr].g_built.valid_q
            == u_mutant.g_table[table_nr].g_built.valid_q)
            && (u_original.g_table[table_nr].g_built.read_valid_q
            == u_mutant.g_table[table_nr].g_built.read_valid_q)
            && (u_original.g_table[table_nr].g_built.idx_q
            == u_mutant.g_table[table_nr].g_built.idx_q)
            && (u_original.g_table[table_nr].g_built.tag_q
            == u_mutant.g_table[table_nr].g_built.tag_q));
      end else begin
        // the valid bits agree always, the read copy of them only after a lookup
        assert (u_original.g_table[table_nr].g_built.valid_q
            == u_mutant.g_table[table_nr].g_built.valid_q);
        assert (u_original.g_table[table_nr].g_built.idx_q
            == u_mutant.g_table[table_nr].g_built.idx_q);
        assert (u_original.g_table[table_nr].g_built.tag_q
            == u_mutant.g_table[table_nr].g_built.tag_q);
        if (pair_looked_up) begin
          assert (u_original.g_table[table_nr].g_built.read_valid_q
              == u_mutant.g_table[table_nr].g_built.read_valid_q);
        end
      end
    end
  end

  always_comb begin
    if (first_cycle) begin
      assume (rst_i && (u_original.bim_column_q == u_mutant.bim_column_q));
    end else begin
      assert (u_original.bim_column_q == u_mutant.bim_column_q);

      // the BPU reads the outputs only after such a lookup
      if (u_bpu.s1_valid_q) begin
        assert (bpu_looked_up);
      end

      // the pair agrees after such a lookup
      if (pair_looked_up) begin
        assert (original == mutant);
      end
    end
  end

endmodule
