module nfe_tage
  import nfe_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter  int unsigned TAGE_TABLES = nfe_pkg::TAGE_TABLES,
    // verilator lint_on VARHIDDEN
    localparam int unsigned ROWS        = BIM_ENTRIES / BIM_BANKS,
    localparam int unsigned BANK_W      = $clog2(BIM_BANKS)
) (
    input logic clk_i,
    input logic rst_i,

    // s0 lookup launch
    input logic lookup_i,
    input vaddr_t lookup_start_i,
    // folds of tables past TAGE_TABLES are not read
    // verilator lint_off UNUSEDSIGNAL
    input tage_fold_t [TAGE_MAX_TABLES-1:0] lookup_fold_i,
    // verilator lint_on UNUSEDSIGNAL

    // s1 direction per slot and what training needs
    input logic [BANK_W-1:0] s1_bank_i,
    output logic [BTB_SLOTS-1:0] taken_o,
    output logic [BTB_SLOTS-1:0][1:0] bim_ctr_o,
    output tage_meta_t [TAGE_MAX_TABLES-1:0] meta_o,

    // bimodal training write
    input logic [BTB_SLOTS-1:0] train_we_i,
    input logic [BIM_IDX_W-1:0] train_idx_i,
    input logic [BTB_SLOTS-1:0][1:0] train_ctr_i,

    // tagged training writes, those of tables past TAGE_TABLES are not read
    // verilator lint_off UNUSEDSIGNAL
    input logic [TAGE_MAX_TABLES-1:0][BTB_SLOTS-1:0] tage_we_i,
    input logic [TAGE_MAX_TABLES-1:0][TAGE_IDX_W-1:0] tage_idx_i,
    input tage_entry_t [TAGE_MAX_TABLES-1:0][BTB_SLOTS-1:0] tage_entry_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned TAGE_BANK_W = $clog2(TAGE_BANKS);
  localparam int unsigned TAGE_BANK_ROWS = TAGE_ROWS / TAGE_BANKS;
  localparam int unsigned ENTRY_W = $bits(tage_entry_t);

  logic [BIM_IDX_W-1:0] lookup_idx;
  logic [BANK_W-1:0] lookup_bank;
  logic [BANK_W-1:0] train_bank;

  logic [BTB_SLOTS-1:0][BIM_BANKS-1:0][1:0] bank_rdata;

  logic [TAGE_MAX_TABLES-1:0][BTB_SLOTS-1:0] hit;

  assign lookup_idx  = bim_index(lookup_start_i);
  assign lookup_bank = lookup_idx[BANK_W-1:0];
  assign train_bank  = train_idx_i[BANK_W-1:0];

  // bimodal base, 2,048 bits per slot and bank, so flops with a registered read
  for (genvar slot = 0; slot < BTB_SLOTS; slot++) begin : g_slot
    for (genvar bank = 0; bank < BIM_BANKS; bank++) begin : g_bank
      logic [1:0] ctr_q[ROWS];
      logic write;
      logic read;

      assign write = train_we_i[slot] && (train_bank == BANK_W'(bank));
      assign read  = lookup_i && (lookup_bank == BANK_W'(bank));

      always_ff @(posedge clk_i) begin
        if (write) begin
          ctr_q[train_idx_i[BIM_IDX_W-1:BANK_W]] <= train_ctr_i[slot];
        end else if (read) begin
          bank_rdata[slot][bank] <= ctr_q[lookup_idx[BIM_IDX_W-1:BANK_W]];
        end
      end
    end

    assign bim_ctr_o[slot] = bank_rdata[slot][s1_bank_i];
  end

  // tagged tables, one nfe_ram_1rw per slot half and bank
  for (genvar table_nr = 0; table_nr < TAGE_MAX_TABLES; table_nr++) begin : g_table
    if (table_nr < TAGE_TABLES) begin : g_built
      logic [TAGE_IDX_W-1:0] idx;
      logic [TAGE_TAG_W-1:0] tag;
      logic [TAGE_IDX_W-1:0] idx_q;
      logic [TAGE_TAG_W-1:0] tag_q;
      logic [BTB_SLOTS-1:0][TAGE_ROWS-1:0] valid_q;
      logic [BTB_SLOTS-1:0] read_valid_q;
      logic [TAGE_BANK_W-1:0] train_table_bank;
      tage_read_t [BTB_SLOTS-1:0] reads;

      assign idx = tage_index(lookup_start_i, lookup_fold_i[table_nr].idx);
      assign tag = tage_tag(lookup_start_i, lookup_fold_i[table_nr]);
      assign train_table_bank = tage_idx_i[table_nr][TAGE_BANK_W-1:0];

      // index, tag and valid bits captured with the launch
      always_ff @(posedge clk_i) begin
        if (lookup_i) begin
          idx_q <= idx;
          tag_q <= tag;
        end
      end

      always_ff @(posedge clk_i) begin
        if (rst_i) begin
          valid_q <= '0;
          read_valid_q <= '0;
        end else begin
          for (int slot = 0; slot < BTB_SLOTS; slot++) begin
            if (tage_we_i[table_nr][slot]) begin
              valid_q[slot][tage_idx_i[table_nr]] <= 1'b1;
            end
            if (lookup_i) begin
              read_valid_q[slot] <= valid_q[slot][idx];
            end
          end
        end
      end

      for (genvar slot = 0; slot < BTB_SLOTS; slot++) begin : g_slot
        logic [TAGE_BANKS-1:0][ENTRY_W-1:0] rdata;
        tage_entry_t entry;

        for (genvar bank = 0; bank < TAGE_BANKS; bank++) begin : g_bank
          logic write;
          logic read;

          assign write = tage_we_i[table_nr][slot] && (train_table_bank == TAGE_BANK_W'(bank));
          assign read  = lookup_i && (idx[TAGE_BANK_W-1:0] == TAGE_BANK_W'(bank));

          // forced onto a macro although below the size threshold, to keep the tables out of flops
          nfe_ram_1rw #(
              .DEPTH(TAGE_BANK_ROWS),
              .WIDTH(ENTRY_W),
              .MACRO(1'b1)
          ) u_ram (
              .clk_i(clk_i),
              .en_i(write || read),
              .we_i(write),
              .addr_i(write ? tage_idx_i[table_nr][TAGE_IDX_W-1:TAGE_BANK_W] :
                  idx[TAGE_IDX_W-1:TAGE_BANK_W]),
              .wdata_i(tage_entry_i[table_nr][slot]),
              .rdata_o(rdata[bank])
          );
        end

        // an entry never written reads as zeros
        assign entry = rdata[idx_q[TAGE_BANK_W-1:0]];
        assign reads[slot] = read_valid_q[slot] ?
            '{v: 1'b1, tag: entry.tag, ctr: entry.ctr, u: entry.u}
            : '0;
        assign hit[table_nr][slot] = read_valid_q[slot] && (entry.tag == tag_q);
      end

      assign meta_o[table_nr] = '{idx: idx_q, tag: tag_q, slot: reads};
    end else begin : g_absent
      assign meta_o[table_nr] = '0;
      assign hit[table_nr] = '0;
    end
  end

  // provider is the longest hitting table, else the bimodal counter decides
  always_comb begin
    for (int slot = 0; slot < BTB_SLOTS; slot++) begin
      taken_o[slot] = bim_ctr_o[slot][1];
      for (int table_nr = 0; table_nr < int'(TAGE_TABLES); table_nr++) begin
        if (hit[table_nr][slot]) begin
          taken_o[slot] = meta_o[table_nr].slot[slot].ctr[TAGE_CTR_W-1];
        end
      end
    end
  end

endmodule
