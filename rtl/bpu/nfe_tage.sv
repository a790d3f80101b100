module nfe_tage
  import nfe_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int unsigned TAGE_TABLES = nfe_pkg::TAGE_TABLES
    // verilator lint_on VARHIDDEN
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

  localparam int unsigned RAM_ROWS = 128;
  localparam int unsigned BIM_ROW_COUNTERS = BIM_ENTRIES / RAM_ROWS;
  localparam int unsigned BIM_COLUMN_W = $clog2(BIM_ROW_COUNTERS);
  localparam int unsigned TAGE_ROW_ENTRIES = TAGE_ROWS / RAM_ROWS;
  localparam int unsigned TAGE_COLUMN_W = $clog2(TAGE_ROW_ENTRIES);
  localparam int unsigned ENTRY_W = $bits(tage_entry_t);

  logic [BIM_IDX_W-1:0] lookup_idx;
  logic [BIM_COLUMN_W-1:0] bim_column_q;
  logic [BIM_ROW_COUNTERS-1:0][1:0] bim_write_mask;

  logic [TAGE_MAX_TABLES-1:0][BTB_SLOTS-1:0] hit;

  assign lookup_idx = bim_index(lookup_start_i);

  always_ff @(posedge clk_i) begin
    if (lookup_i) begin
      bim_column_q <= lookup_idx[BIM_COLUMN_W-1:0];
    end
  end

  always_comb begin
    bim_write_mask = '0;
    bim_write_mask[train_idx_i[BIM_COLUMN_W-1:0]] = 2'b11;
  end

  // bimodal base, one row of 32 counters per read
  for (genvar slot = 0; slot < BTB_SLOTS; slot++) begin : g_slot
    logic [BIM_ROW_COUNTERS-1:0][1:0] row;

    nfe_ram_1r1w #(
        .DEPTH(RAM_ROWS),
        .WIDTH(2 * BIM_ROW_COUNTERS)
    ) u_ram (
        .clk_i(clk_i),
        .re_i(lookup_i),
        .raddr_i(lookup_idx[BIM_IDX_W-1:BIM_COLUMN_W]),
        .rdata_o(row),
        .we_i(train_we_i[slot]),
        .waddr_i(train_idx_i[BIM_IDX_W-1:BIM_COLUMN_W]),
        .wdata_i({BIM_ROW_COUNTERS{train_ctr_i[slot]}}),
        .wmask_i(bim_write_mask)
    );

    assign bim_ctr_o[slot] = row[bim_column_q];
  end

  // tagged tables, one nfe_ram_1r1w per slot half with four entries to a row
  for (genvar table_nr = 0; table_nr < TAGE_MAX_TABLES; table_nr++) begin : g_table
    if (table_nr < TAGE_TABLES) begin : g_built
      logic [TAGE_IDX_W-1:0] idx;
      logic [TAGE_TAG_W-1:0] tag;
      logic [TAGE_IDX_W-1:0] idx_q;
      logic [TAGE_TAG_W-1:0] tag_q;
      logic [BTB_SLOTS-1:0][TAGE_ROWS-1:0] valid_q;
      logic [BTB_SLOTS-1:0] read_valid_q;
      logic [TAGE_ROW_ENTRIES-1:0][ENTRY_W-1:0] write_mask;
      tage_read_t [BTB_SLOTS-1:0] reads;

      assign idx = tage_index(lookup_start_i, lookup_fold_i[table_nr].idx);
      assign tag = tage_tag(lookup_start_i, lookup_fold_i[table_nr]);

      always_comb begin
        write_mask = '0;
        write_mask[tage_idx_i[table_nr][TAGE_COLUMN_W-1:0]] = '1;
      end

      // index, tag and valid bits captured with the launch
      always_ff @(posedge clk_i) begin
        if (lookup_i) begin
          idx_q <= idx;
          tag_q <= tag;
        end
      end

      // a valid bit set at the launch edge reads as before, like its entry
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
        logic [TAGE_ROW_ENTRIES-1:0][ENTRY_W-1:0] row;
        tage_entry_t entry;

        nfe_ram_1r1w #(
            .DEPTH(RAM_ROWS),
            .WIDTH(TAGE_ROW_ENTRIES * ENTRY_W)
        ) u_ram (
            .clk_i(clk_i),
            .re_i(lookup_i),
            .raddr_i(idx[TAGE_IDX_W-1:TAGE_COLUMN_W]),
            .rdata_o(row),
            .we_i(tage_we_i[table_nr][slot]),
            .waddr_i(tage_idx_i[table_nr][TAGE_IDX_W-1:TAGE_COLUMN_W]),
            .wdata_i({TAGE_ROW_ENTRIES{tage_entry_i[table_nr][slot]}}),
            .wmask_i(write_mask)
        );

        // an entry never written reads as zeros
        assign entry = row[idx_q[TAGE_COLUMN_W-1:0]];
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
