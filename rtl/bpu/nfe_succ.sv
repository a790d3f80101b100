module nfe_succ
  import nfe_pkg::*;
#(
    parameter int unsigned ENTRIES = 2048,
    parameter int unsigned WAYS = 4,
    parameter int unsigned BANKS = BTB_BANKS,
    parameter int unsigned WBUF_DEPTH = 4,
    localparam int unsigned SETS = ENTRIES / WAYS,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned WAY_W = $clog2(WAYS)
) (
    input logic clk_i,
    input logic rst_i,

    // lookup of the s0 block, launched with its BTB lookup
    input logic   lookup_i,
    input vaddr_t s0_start_i,
    input logic   s0_wr_i,

    // block in s1 and the hint for the block in s0
    input  logic   s1_valid_i,
    input  vaddr_t s1_start_i,
    input  logic   flush_i,
    output logic   hit_o,
    output pred_t  pred_o,

    // s1 override of the block in s1, written for its predecessor
    input logic  override_i,
    input pred_t override_pred_i
);

  localparam int unsigned TAG_W = 16;

  localparam int unsigned TAG_LSB = SET_W + 5;

  // the s0 fields of a pred_t, as the micro-BTB keeps them
  typedef struct packed {
    logic [OFF_W-1:0] end_off;
    logic taken;
    vaddr_t target;
    logic [HIST_CNT_W-1:0] hist_cnt;
    logic hist_taken;
  } hint_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    vaddr_t succ_start;
    hint_t hint;
  } entry_t;

  typedef struct packed {
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] way;
    entry_t entry;
  } write_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // parcel bits fold into the upper set bits, and bits 6 to 5 pick the bank as in the BTB
  function automatic logic [SET_W-1:0] set_of(logic [SET_W+4:1] start_bits);
    return start_bits[SET_W+4:5] ^ SET_W'({start_bits[4:1], 5'b0});
  endfunction

  logic s1_live;
  logic [BANK_W-1:0] s1_bank;
  logic [TAG_W-1:0] s1_tag;

  // s0 lookup
  logic [SET_W-1:0] lookup_set;
  logic [BANK_W-1:0] lookup_bank;
  logic read;
  logic [WAYS-1:0] buf_match;
  entry_t [WAYS-1:0] buf_entry;

  logic [WAYS-1:0][SETS-1:0] valid_q;
  logic [WAYS-1:0] set_valid_q;
  logic [WAYS-1:0] buf_hit_q;
  entry_t [WAYS-1:0] buf_entry_q;

  // s1 compare
  entry_t [WAYS-1:0][BANKS-1:0] bank_rdata;
  entry_t [WAYS-1:0] way_entry;
  logic [WAYS-1:0] block_match;
  logic [WAYS-1:0] pair_match;
  logic block_hit;
  logic [WAY_W-1:0] block_way;
  logic pair_hit;
  logic [WAY_W-1:0] pair_way;

  // held entry of the last block in s1
  logic held_valid_q;
  vaddr_t held_start_q;
  hint_t held_hint_q;
  logic held_match;
  hint_t hint;

  // predecessor of the block in s1
  logic prev_valid_q;
  logic [SET_W-1:0] prev_set_q;
  logic [TAG_W-1:0] prev_tag_q;
  logic prev_hit_q;
  logic [WAY_W-1:0] prev_way_q;
  logic [WAYS-1:0] prev_set_valid_q;
  logic [WAY_W-1:0] victim;
  logic push;
  write_t push_write;

  // write buffer, oldest in slot 0
  logic [WBUF_DEPTH-1:0] wbuf_valid_q;
  write_t [WBUF_DEPTH-1:0] wbuf_q;
  logic wbuf_full;
  logic drain;
  logic [WBUF_DEPTH-1:0] shifted_valid;
  write_t [WBUF_DEPTH-1:0] shifted;
  logic [WBUF_DEPTH-1:0] merge;
  logic [WBUF_DEPTH-1:0] free_slot;
  logic [WBUF_DEPTH-1:0] wbuf_valid_d;
  write_t [WBUF_DEPTH-1:0] wbuf_d;

  assign s1_live = s1_valid_i && !flush_i;
  assign s1_bank = s1_start_i[BANK_W+4:5];
  assign s1_tag = {s1_start_i[TAG_LSB+TAG_W-5:TAG_LSB], s1_start_i[4:1]};

  // bank use: a lookup reads unless a full buffer drains into its bank
  assign lookup_set = set_of(s0_start_i[SET_W+4:1]);
  assign lookup_bank = lookup_set[BANK_W-1:0];
  assign wbuf_full = wbuf_valid_q[WBUF_DEPTH-1];
  assign drain = wbuf_valid_q[0]
      && (wbuf_full || !lookup_i || (wbuf_q[0].set[BANK_W-1:0] != lookup_bank));
  assign read = lookup_i && !(drain && (wbuf_q[0].set[BANK_W-1:0] == lookup_bank));

  // one macro per way and bank
  for (genvar way = 0; way < WAYS; way++) begin : g_way
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic write;
      logic bank_read;

      assign write = drain && (wbuf_q[0].way == WAY_W'(way))
          && (wbuf_q[0].set[BANK_W-1:0] == BANK_W'(bank));
      assign bank_read = read && (lookup_bank == BANK_W'(bank));

      nfe_ram_1rw #(
          .DEPTH(SETS / BANKS),
          .WIDTH(ENTRY_W)
      ) u_ram (
          .clk_i(clk_i),
          .en_i(write || bank_read),
          .we_i(write),
          .addr_i(write ? wbuf_q[0].set[SET_W-1:BANK_W] : lookup_set[SET_W-1:BANK_W]),
          .wdata_i(wbuf_q[0].entry),
          .rdata_o(bank_rdata[way][bank])
      );
    end

    assign way_entry[way] = buf_hit_q[way] ? buf_entry_q[way] : bank_rdata[way][s1_bank];
  end

  // buffered writes of the lookup set, at most one per way
  always_comb begin
    buf_match = '0;
    buf_entry = '0;
    for (int way = 0; way < WAYS; way++) begin
      for (int slot = 0; slot < WBUF_DEPTH; slot++) begin
        if (wbuf_valid_q[slot] && (wbuf_q[slot].set == lookup_set)
            && (wbuf_q[slot].way == WAY_W'(way))) begin
          buf_match[way] = 1'b1;
          buf_entry[way] = wbuf_q[slot].entry;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      valid_q <= '0;
    end else if (drain) begin
      valid_q[wbuf_q[0].way][wbuf_q[0].set] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      set_valid_q <= '0;
      buf_hit_q   <= '0;
    end else if (lookup_i) begin
      for (int way = 0; way < WAYS; way++) begin
        set_valid_q[way] <= read && (valid_q[way][lookup_set] || buf_match[way]);
        buf_hit_q[way]   <= read && buf_match[way];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_i) begin
      buf_entry_q <= buf_entry;
    end
  end

  // tag of the s1 block and start of the s0 block, lowest way wins
  always_comb begin
    block_way = '0;
    pair_way  = '0;
    for (int way = 0; way < WAYS; way++) begin
      block_match[way] = set_valid_q[way] && (way_entry[way].tag == s1_tag);
      pair_match[way]  = block_match[way] && (way_entry[way].succ_start == s0_start_i);
    end
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (block_match[way]) begin
        block_way = WAY_W'(way);
      end
      if (pair_match[way]) begin
        pair_way = WAY_W'(way);
      end
    end
  end

  assign block_hit = |block_match;
  assign pair_hit = |pair_match;

  // hint from the fresh read, or from the held entry once s1 has moved on
  assign held_match = held_valid_q && (held_start_q == s0_start_i);
  assign hit_o = s1_valid_i ? pair_hit : held_match;
  assign hint = s1_valid_i ? way_entry[pair_way].hint : held_hint_q;

  always_comb begin
    pred_o = '0;
    pred_o.end_off = hint.end_off;
    pred_o.taken = hint.taken;
    pred_o.target = hint.target;
    pred_o.hist_cnt = hint.hist_cnt;
    pred_o.hist_taken = hint.hist_taken;
  end

  // the entry stays until the successor of its block leaves s0
  always_ff @(posedge clk_i) begin
    if (rst_i || flush_i) begin
      held_valid_q <= 1'b0;
    end else if (s1_valid_i) begin
      held_valid_q <= block_hit && !s0_wr_i;
    end else if (s0_wr_i) begin
      held_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_live) begin
      held_start_q <= way_entry[block_way].succ_start;
      held_hint_q  <= way_entry[block_way].hint;
    end
  end

  // predecessor and its lookup, for the write on an override
  always_ff @(posedge clk_i) begin
    if (rst_i || flush_i) begin
      prev_valid_q <= 1'b0;
    end else if (s1_valid_i) begin
      prev_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_live) begin
      prev_set_q <= set_of(s1_start_i[SET_W+4:1]);
      prev_tag_q <= s1_tag;
      prev_hit_q <= block_hit;
      prev_way_q <= block_way;
      prev_set_valid_q <= set_valid_q;
    end
  end

  // victim: the way that held the block, else the lowest free way, else address bits
  always_comb begin
    victim = prev_tag_q[WAY_W+3:4];
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (!prev_set_valid_q[way]) begin
        victim = WAY_W'(way);
      end
    end
    if (prev_hit_q) begin
      victim = prev_way_q;
    end
  end

  assign push = override_i && s1_live && prev_valid_q;

  always_comb begin
    push_write.set = prev_set_q;
    push_write.way = victim;
    push_write.entry.tag = prev_tag_q;
    push_write.entry.succ_start = s1_start_i;
    push_write.entry.hint.end_off = override_pred_i.end_off;
    push_write.entry.hint.taken = override_pred_i.taken;
    push_write.entry.hint.target = override_pred_i.target;
    push_write.entry.hint.hist_cnt = override_pred_i.hist_cnt;
    push_write.entry.hint.hist_taken = override_pred_i.hist_taken;
  end

  // slots and hit flag of the final prediction are not kept
  logic unused_pred;
  assign unused_pred = ^{override_pred_i.taken_slot, override_pred_i.btb_hit, override_pred_i.slot};

  // write buffer: drain the oldest, then merge the new write or append it
  always_comb begin
    shifted_valid = wbuf_valid_q;
    shifted = wbuf_q;
    if (drain) begin
      shifted_valid = {1'b0, wbuf_valid_q[WBUF_DEPTH-1:1]};
      shifted = {wbuf_q[WBUF_DEPTH-1], wbuf_q[WBUF_DEPTH-1:1]};
    end

    for (int slot = 0; slot < WBUF_DEPTH; slot++) begin
      merge[slot] = shifted_valid[slot] && (shifted[slot].set == push_write.set)
          && (shifted[slot].way == push_write.way);
    end

    // slots stay packed from 0, so the lowest free slot is the first clear bit
    free_slot = ~shifted_valid & (shifted_valid + 1'b1);

    wbuf_valid_d = shifted_valid;
    wbuf_d = shifted;
    if (push) begin
      for (int slot = 0; slot < WBUF_DEPTH; slot++) begin
        if (merge[slot] || (!(|merge) && free_slot[slot])) begin
          wbuf_valid_d[slot] = 1'b1;
          wbuf_d[slot] = push_write;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      wbuf_valid_q <= '0;
    end else begin
      wbuf_valid_q <= wbuf_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    wbuf_q <= wbuf_d;
  end

endmodule
