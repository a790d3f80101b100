module nfe_btb_equiv_top
  import nfe_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    input logic lookup,
    input vaddr_t lookup_start,
    input vaddr_t s1_start,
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

  localparam int unsigned WAY_W = $clog2(BTB_WAYS);
  localparam int unsigned BANK_W = $clog2(BTB_BANKS);

  typedef struct packed {
    logic hit;
    logic [WAY_W-1:0] hit_way;
    logic [BTB_WAYS-1:0] set_valid;
    btb_entry_t entry;
  } btb_out_t;

  // the BPU and the BTB pair share the training write, and the pair gets its
  // own free lookup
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

  btb_out_t original;
  btb_out_t mutant;

  nfe_btb u_original (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .lookup_i(lookup),
      .lookup_start_i(lookup_start),
      .s1_start_i(s1_start),
      .hit_o(original.hit),
      .hit_way_o(original.hit_way),
      .set_valid_o(original.set_valid),
      .entry_o(original.entry),
      .train_we_i(btb_we),
      .train_set_i(btb_set),
      .train_way_i(btb_way),
      .train_entry_i(btb_entry)
  );

  nfe_btb_mutant u_mutant (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .lookup_i(lookup),
      .lookup_start_i(lookup_start),
      .s1_start_i(s1_start),
      .hit_o(mutant.hit),
      .hit_way_o(mutant.hit_way),
      .set_valid_o(mutant.set_valid),
      .entry_o(mutant.entry),
      .train_we_i(btb_we),
      .train_set_i(btb_set),
      .train_way_i(btb_way),
      .train_entry_i(btb_entry)
  );

  // both copies power up in one arbitrary state, and the first cycle is held in reset
  // verilator lint_off PROCASSINIT
  logic first_cycle = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) first_cycle <= 1'b0;

  // lookups of the previous cycle that no BTB write shared a bank with
  logic bpu_lookup_q;
  vaddr_t bpu_start_q;
  logic pair_lookup_q;
  vaddr_t pair_start_q;

  always_ff @(posedge clk_i) begin
    bpu_lookup_q  <= u_bpu.s0_lookup && !(btb_we && (btb_set[BANK_W-1:0] == u_bpu.s0_bank));
    bpu_start_q   <= u_bpu.s0_start_q;
    pair_lookup_q <= lookup && !(btb_we && (btb_set[BANK_W-1:0] == pred_bank(lookup_start)));
    pair_start_q  <= lookup_start;
  end

  logic same_valid;

  assign same_valid = (u_original.valid_q == u_mutant.valid_q)
      && (u_original.set_valid_q == u_mutant.set_valid_q);

  // macro pairs
  for (genvar way = 0; way < BTB_WAYS; way++) begin : g_way
    for (genvar bank = 0; bank < BTB_BANKS; bank++) begin : g_bank
      logic original_read;
      logic mutant_read;
      logic original_write;
      logic mutant_write;
      logic same_address;
      logic common_read;

      assign original_read = u_original.g_way[way].g_bank[bank].u_ram.en_i
          && !u_original.g_way[way].g_bank[bank].u_ram.we_i;
      assign mutant_read = u_mutant.g_way[way].g_bank[bank].u_ram.en_i
          && !u_mutant.g_way[way].g_bank[bank].u_ram.we_i;
      assign original_write = u_original.g_way[way].g_bank[bank].u_ram.en_i
          && u_original.g_way[way].g_bank[bank].u_ram.we_i;
      assign mutant_write = u_mutant.g_way[way].g_bank[bank].u_ram.en_i
          && u_mutant.g_way[way].g_bank[bank].u_ram.we_i;
      assign same_address = u_original.g_way[way].g_bank[bank].u_ram.addr_i
          == u_mutant.g_way[way].g_bank[bank].u_ram.addr_i;

      always_ff @(posedge clk_i) begin
        common_read <= original_read && mutant_read && same_address;
      end

      always_comb begin
        // two macros with one write history hold one content, so a read of one
        // address in one cycle returns one word. The tie is made on the output
        // register because a hierarchical reference to the free word in the RAM
        // model becomes a second free signal.
        if (first_cycle || common_read) begin
          assume (u_original.g_way[way].g_bank[bank].u_ram.rdata_o
              == u_mutant.g_way[way].g_bank[bank].u_ram.rdata_o);
        end

        // one write history
        assert (original_write == mutant_write);
        if (original_write) begin
          assert (same_address && (u_original.g_way[way].g_bank[bank].u_ram.wdata_i
              == u_mutant.g_way[way].g_bank[bank].u_ram.wdata_i));
        end
      end
    end
  end

  always_comb begin
    if (first_cycle) begin
      assume (rst_i && same_valid);
    end

    // the BPU reads the BTB outputs only after such a lookup of its s1 block
    if (!first_cycle && u_bpu.s1_valid_q) begin
      assert (bpu_lookup_q && (u_bpu.s1_q.start == bpu_start_q));
    end

    // the pair agrees after such a lookup
    assert (same_valid);
    assert (original.set_valid == mutant.set_valid);
    if (!first_cycle && pair_lookup_q && (s1_start == pair_start_q)) begin
      assert (original == mutant);
    end
  end

endmodule
