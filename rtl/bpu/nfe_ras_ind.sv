module nfe_ras_ind
  import nfe_pkg::*;
#(
    localparam int unsigned BANK_W = $clog2(IND_BANKS)
) (
    input logic clk_i,
    input logic rst_i,

    // indirect lookup launched in s0, result in s1
    input logic lookup_i,
    input vaddr_t lookup_start_i,
    input logic [IND_FOLD_W-1:0] lookup_fold_i,
    output logic ind_hit_o,
    output vaddr_t ind_target_o,
    output ind_meta_t ind_meta_o,

    // indirect training write
    input logic ind_we_i,
    input logic [IND_IDX_W-1:0] ind_idx_i,
    input ind_entry_t ind_entry_i,

    // update by the s1 final prediction
    input logic   push_i,
    input logic   pop_i,
    input vaddr_t push_addr_i,

    // repair from an entry snapshot
    input logic   repair_i,
    // the history part of the snapshot is repaired in nfe_tage_hist
    // verilator lint_off UNUSEDSIGNAL
    input snap_t  repair_snap_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic   repair_push_i,
    input logic   repair_pop_i,
    input vaddr_t repair_addr_i,

    // top for a predicted return, and the state after this cycle's update
    output vaddr_t top_o,
    output snap_t  snap_o
);

  localparam int unsigned IND_BANK_ROWS = IND_ENTRIES / IND_BANKS;
  localparam int unsigned IND_ENTRY_W = $bits(ind_entry_t);

  logic [IND_IDX_W-1:0] ind_idx;
  logic [IND_IDX_W-1:0] ind_idx_q;
  logic [IND_TAG_W-1:0] ind_tag_q;
  logic [IND_ENTRIES-1:0] ind_valid_q;
  logic ind_read_valid_q;
  logic [IND_BANKS-1:0][IND_ENTRY_W-1:0] ind_rdata;
  ind_entry_t ind_entry;

  logic [RAS_PTR_W-1:0] ptr_q;
  vaddr_t stack_q[RAS_ENTRIES];

  logic [RAS_PTR_W-1:0] ptr_up;
  logic [RAS_PTR_W-1:0] ptr_down;
  logic [RAS_PTR_W-1:0] repair_up;
  logic [RAS_PTR_W-1:0] repair_down;

  assign ptr_up = ptr_q + 1'b1;
  assign ptr_down = ptr_q - 1'b1;
  assign repair_up = repair_snap_i.ras_ptr + 1'b1;
  assign repair_down = repair_snap_i.ras_ptr - 1'b1;

  assign top_o = stack_q[ptr_q];

  // bypass of this cycle's update into the next snapshot; the history part is
  // filled in by nfe_bpu
  always_comb begin
    snap_o = '0;
    if (push_i) begin
      snap_o.ras_ptr = ptr_up;
      snap_o.ras_top = push_addr_i;
    end else if (pop_i) begin
      snap_o.ras_ptr = ptr_down;
      snap_o.ras_top = stack_q[ptr_down];
    end else begin
      snap_o.ras_ptr = ptr_q;
      snap_o.ras_top = top_o;
    end
  end

  // entries are cleared at reset so that a snapshot never carries an unknown top
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ptr_q <= '0;
      for (int i = 0; i < RAS_ENTRIES; i++) begin
        stack_q[i] <= '0;
      end
    end else if (repair_i) begin
      stack_q[repair_snap_i.ras_ptr] <= repair_snap_i.ras_top;
      if (repair_push_i) begin
        ptr_q <= repair_up;
        stack_q[repair_up] <= repair_addr_i;
      end else if (repair_pop_i) begin
        ptr_q <= repair_down;
      end else begin
        ptr_q <= repair_snap_i.ras_ptr;
      end
    end else if (push_i) begin
      ptr_q <= ptr_up;
      stack_q[ptr_up] <= push_addr_i;
    end else if (pop_i) begin
      ptr_q <= ptr_down;
    end
  end


  // indirect table, one nfe_ram_1rw per bank
  assign ind_idx = tage_index(lookup_start_i, lookup_fold_i);

  always_ff @(posedge clk_i) begin
    if (lookup_i) begin
      ind_idx_q <= ind_idx;
      ind_tag_q <= ind_tag(lookup_start_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ind_valid_q <= '0;
      ind_read_valid_q <= 1'b0;
    end else begin
      if (ind_we_i) begin
        ind_valid_q[ind_idx_i] <= 1'b1;
      end
      if (lookup_i) begin
        ind_read_valid_q <= ind_valid_q[ind_idx];
      end
    end
  end

  for (genvar bank = 0; bank < IND_BANKS; bank++) begin : g_bank
    logic write;
    logic read;

    assign write = ind_we_i && (ind_idx_i[BANK_W-1:0] == BANK_W'(bank));
    assign read  = lookup_i && (ind_idx[BANK_W-1:0] == BANK_W'(bank));

    nfe_ram_1rw #(
        .DEPTH(IND_BANK_ROWS),
        .WIDTH(IND_ENTRY_W)
    ) u_ram (
        .clk_i(clk_i),
        .en_i(write || read),
        .we_i(write),
        .addr_i(write ? ind_idx_i[IND_IDX_W-1:BANK_W] : ind_idx[IND_IDX_W-1:BANK_W]),
        .wdata_i(ind_entry_i),
        .rdata_o(ind_rdata[bank])
    );
  end

  assign ind_entry = ind_rdata[ind_idx_q[BANK_W-1:0]];
  assign ind_hit_o = ind_read_valid_q && (ind_entry.tag == ind_tag_q);
  assign ind_target_o = ind_entry.target;

  always_comb begin
    ind_meta_o = '0;
    ind_meta_o.idx = ind_idx_q;
    ind_meta_o.tag = ind_tag_q;
    if (ind_read_valid_q) begin
      ind_meta_o.v = 1'b1;
      ind_meta_o.entry = ind_entry;
    end
  end

endmodule
