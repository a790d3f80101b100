module nfe_uoc_flip
  import nfe_pkg::*;
  import nfe_uoc_pkg::*;
#(
    parameter  int unsigned SETS  = 64,
    localparam int unsigned SET_W = $clog2(SETS)
) (
    input logic clk_i,
    input logic rst_i,

    // lookup entering the coverage stage, and the ways it uses
    input logic t2_push_i,
    input logic [1:0][SET_W-1:0] t2_set_i,
    input ways_t [1:0] t2_use_i,

    // hit handed to the stream stage
    input logic load_i,
    input vaddr_t load_start_i,
    input logic [BLOCK_UOP_W-1:0] load_count_i,
    input uoc_pick_t [BLOCK_UOPS-1:0] load_pick_i,
    input logic [1:0][SET_W-1:0] load_set_i,

    // parity clears of both windows, tags then data
    input logic [3:0] clr_valid_i,
    input logic [3:0][SET_W-1:0] clr_set_i,
    input ways_t [3:0] clr_ways_i,

    // line writes and macro reads
    input logic wr_valid_i,
    input logic [SET_W-1:0] wr_set_i,
    input logic [SLOT_W-1:0] wr_way_i,
    input ways_t [1:0] rd_en_i,
    input logic [1:0][DATA_ROW_W-1:0] rd_row_i,
    input logic [SETS-1:0][UOC_WAYS-1:0] valid_i
);

  localparam int unsigned TAG_BITS = $bits(uoc_tag_t);
  localparam int unsigned META_BITS = $bits(uoc_meta_t);
  localparam int unsigned UOP_BITS = $bits(uoc_uop_t);

  import "DPI-C" function int unsigned nfe_uoc_parity_flip_count();

  import "DPI-C" function int unsigned nfe_uoc_parity_flips_due();

  import "DPI-C" function void nfe_flip_shortfall(input string text);

  // one flipped bit at most per tag and per stored micro-op, with the cycle it was made in
  logic [SETS-1:0][UOC_WAYS-1:0] tag_bad;
  longint unsigned tag_at[SETS][UOC_WAYS];
  logic [SETS-1:0][UOC_WAYS-1:0][LINE_UOPS-1:0] slot_bad;
  longint unsigned slot_at[SETS][UOC_WAYS][LINE_UOPS];

  // cycle of the last read of each data macro, whose output the stream stage takes
  longint unsigned read_at[2][UOC_WAYS];

  int unsigned budget;
  int unsigned applied;
  int unsigned applied_tag;
  int unsigned tag_clears;
  int unsigned data_clears;
  longint unsigned cycle;

  logic flip_now;
  logic flip_tag;
  int unsigned flip_set;
  int unsigned flip_way;
  int unsigned flip_slot;
  int unsigned flip_bit;

  initial begin
    budget = nfe_uoc_parity_flip_count();
    applied = 0;
    applied_tag = 0;
    tag_clears = 0;
    data_clears = 0;
    cycle = 0;
    tag_bad = '0;
    slot_bad = '0;
    flip_now = 1'b0;
  end

  // flips are made at the falling edge, between two reads
  always @(negedge clk_i) begin
    if (flip_now) applied++;
  end

  always @(negedge clk_i) begin
    if (flip_now && flip_tag && (flip_bit < TAG_BITS)) begin
      nfe_uoc.u_tags.tag_q[flip_set][flip_way][flip_bit] =
          !nfe_uoc.u_tags.tag_q[flip_set][flip_way][flip_bit];
    end
  end

  // bits past the tag fall in the line's metadata row
  for (genvar bank = 0; bank < 2; bank++) begin : g_meta_bank
    for (genvar way = 0; way < UOC_WAYS; way++) begin : g_way
      always @(negedge clk_i) begin
        if (flip_now && flip_tag && (flip_bit >= TAG_BITS) && (flip_set % 2 == bank) &&
            (flip_way == way)) begin
          nfe_uoc.u_tags.g_meta_bank[bank].g_way[way].u_meta.g_flops.mem[flip_set/2][flip_bit-TAG_BITS] =
              !nfe_uoc.u_tags.g_meta_bank[bank].g_way[way].u_meta.g_flops.mem[flip_set/2][flip_bit-TAG_BITS];
        end
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar way = 0; way < UOC_WAYS; way++) begin : g_way
      always @(negedge clk_i) begin
        if (flip_now && !flip_tag && (flip_set % 2 == bank) && (flip_way == way)) begin
          nfe_uoc.g_bank[bank].g_way[way].u_data.g_flops.mem[flip_set/2][flip_slot*UOP_BITS+flip_bit] =
              !nfe_uoc.g_bank[bank].g_way[way].u_data.g_flops.mem[flip_set/2][flip_slot*UOP_BITS+flip_bit];
        end
      end
    end
  end

  // pick a bit for the next cycle, preferring valid lines
  task automatic pick();
    flip_now = 1'b0;
    if (!rst_i && applied < budget && applied < nfe_uoc_parity_flips_due()) begin
      flip_set = $urandom % SETS;
      flip_way = $urandom % UOC_WAYS;
      for (int tries = 0; tries < 32 && !valid_i[flip_set][flip_way]; tries++) begin
        flip_set = $urandom % SETS;
        flip_way = $urandom % UOC_WAYS;
      end
      flip_tag  = ($urandom % 3) == 0;
      flip_slot = $urandom % LINE_UOPS;
      flip_bit  = flip_tag ? $urandom % (TAG_BITS + META_BITS) : $urandom % UOP_BITS;
      if (flip_tag) flip_now = !tag_bad[flip_set][flip_way];
      else flip_now = !slot_bad[flip_set][flip_way][flip_slot];
      if (flip_now) begin
        if (flip_tag) begin
          applied_tag++;
          tag_bad[flip_set][flip_way] = 1'b1;
          tag_at[flip_set][flip_way]  = cycle + 1;
        end else begin
          slot_bad[flip_set][flip_way][flip_slot] = 1'b1;
          slot_at[flip_set][flip_way][flip_slot]  = cycle + 1;
        end
      end
    end
  endtask

  // a tag taken into the coverage stage was read in the previous cycle
  function automatic logic tag_seen(int unsigned set, int unsigned way);
    return tag_bad[set][way] && (tag_at[set][way] < cycle);
  endfunction

  function automatic logic slot_seen(int unsigned set, int unsigned way, int unsigned slot);
    return slot_bad[set][way][slot] && (slot_at[set][way][slot] <= read_at[set%2][way]);
  endfunction

  function automatic logic holds_flip(int unsigned set, ways_t ways);
    for (int way = 0; way < UOC_WAYS; way++) begin
      if (ways[way] && (tag_bad[set][way] || (slot_bad[set][way] != '0))) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_i) begin
      // no used tag and no streamed micro-op holds a flip that reached its read
      if (t2_push_i) begin
        for (int w = 0; w < 2; w++) begin
          for (int way = 0; way < UOC_WAYS; way++) begin
            if (t2_use_i[w][way] && tag_seen(t2_set_i[w], way)) begin
              $error("micro-op cache tag flip used without detection in set %0d way %0d",
                     t2_set_i[w], way);
            end
          end
        end
      end
      if (load_i) begin
        for (int k = 0; k < BLOCK_UOPS; k++) begin
          if (BLOCK_UOP_W'(k) < load_count_i) begin
            int unsigned set;
            set = load_set_i[load_pick_i[k].parcel[4]];
            if (slot_seen(set, load_pick_i[k].way, load_pick_i[k].slot)) begin
              $error(
                  "micro-op cache data flip streamed without detection in set %0d way %0d slot %0d",
                  set, load_pick_i[k].way, load_pick_i[k].slot);
            end
          end
        end
      end

      // every parity clear names a line that holds a flip
      for (int c = 0; c < 2; c++) begin
        if (clr_valid_i[c]) begin
          tag_clears++;
          if (!holds_flip(clr_set_i[c], clr_ways_i[c])) begin
            $error("micro-op cache tag parity error in set %0d, which holds no flip", clr_set_i[c]);
          end
        end
      end
      if (clr_valid_i[2] || clr_valid_i[3]) begin
        data_clears++;
        if (!(clr_valid_i[2] && holds_flip(
                clr_set_i[2], clr_ways_i[2]
            )) && !(clr_valid_i[3] && holds_flip(
                clr_set_i[3], clr_ways_i[3]
            ))) begin
          $error("micro-op cache data parity error in set %0d, which holds no flip", clr_set_i[2]);
        end
      end

      // a line write replaces the tag and every stored micro-op
      if (wr_valid_i) begin
        tag_bad[wr_set_i][wr_way_i]  = 1'b0;
        slot_bad[wr_set_i][wr_way_i] = '0;
      end
      for (int bank = 0; bank < 2; bank++) begin
        for (int way = 0; way < UOC_WAYS; way++) begin
          if (rd_en_i[bank][way]) read_at[bank][way] = cycle;
        end
      end
    end
    pick();
    cycle++;
  end

  final begin
    if (budget != 0) begin
      $display(
          "uoc parity flips         %0d of %0d made (%0d in tags), %0d tag and %0d data parity clears",
          applied, budget, applied_tag, tag_clears, data_clears);
      if (applied < budget) nfe_flip_shortfall("uoc parity flips: the run ended before every flip was made");
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{load_start_i, rd_row_i};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind nfe_uoc nfe_uoc_flip #(
    .SETS(UOC_SETS)
) u_uoc_flip (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .t2_push_i(u_decide.t2_take),
    .t2_set_i(u_decide.t2_set_q),
    .t2_use_i(u_decide.t2_use),
    .load_i(load),
    .load_start_i(load_start),
    .load_count_i(load_count),
    .load_pick_i(load_pick),
    .load_set_i(load_set),
    .clr_valid_i(clr_valid[3:0]),
    .clr_set_i(clr_set[3:0]),
    .clr_ways_i(clr_ways[3:0]),
    .wr_valid_i(wr_valid),
    .wr_set_i(wr_set),
    .wr_way_i(wr_way),
    .rd_en_i(rd_en),
    .rd_row_i(rd_row),
    .valid_i(tag_valid)
);
