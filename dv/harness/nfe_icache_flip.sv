module nfe_icache_flip
  import nfe_pkg::*;
(
    input logic clk_i,
    input logic rst_i,

    // block leaving the tag stage
    input logic push_i,
    input logic fault_i,
    input logic cross_i,
    input logic start_half_i,
    input logic [1:0][IC_SET_W-1:0] set_i,
    input logic [1:0][IC_WAY_W-1:0] way_i,

    // fills and parity drops
    input logic [IC_WAYS-1:0] install_ways_i,
    input logic [IC_SET_W-1:0] install_set_i,
    input logic drop_i,
    input logic [IC_SET_W-1:0] drop_set_i,
    input logic [IC_WAY_W-1:0] drop_way_i,
    input logic [IC_SETS-1:0][IC_WAYS-1:0] valid_i
);

  localparam int unsigned WORDS = IC_LINE_BYTES / 8;
  localparam int unsigned TAG_BITS = PPN_W + 1;
  localparam int unsigned HALF_BITS = IC_LINE_BYTES * 4 + WORDS;

  import "DPI-C" function int unsigned nfe_parity_flip_count();

  import "DPI-C" function int unsigned nfe_parity_flips_due();

  import "DPI-C" function void nfe_icache_parity_drop(
    input int unsigned set,
    input longint unsigned tag,
    input bit tag_flipped
  );

  import "DPI-C" function void nfe_flip_shortfall(input string text);

  // words holding one flipped bit; a second flip in the same word is never made
  logic [IC_SETS-1:0][IC_WAYS-1:0] tag_bad;
  logic [IC_SETS-1:0][IC_WAYS-1:0][1:0][WORDS-1:0] word_bad;

  int unsigned budget;
  int unsigned applied;
  int unsigned applied_tag;
  int unsigned drops;
  int unsigned drops_flipped;
  longint unsigned cycle;

  // the flip of the next cycle, made at its falling edge before any read
  logic flip_now;
  logic flip_tag;
  int unsigned flip_set;
  int unsigned flip_way;
  int unsigned flip_half;
  int unsigned flip_bit;
  longint unsigned flip_cycle;

  initial begin
    budget = nfe_parity_flip_count();
    applied = 0;
    applied_tag = 0;
    drops = 0;
    drops_flipped = 0;
    cycle = 0;
    tag_bad = '0;
    word_bad = '0;
    flip_now = 1'b0;
    flip_cycle = '1;
  end

  function automatic int unsigned word_of(int unsigned bit_index);
    return (bit_index < WORDS * 32) ? bit_index / 32 : bit_index - WORDS * 32;
  endfunction

  always @(negedge clk_i) begin
    if (flip_now) applied++;
  end

  // tag array
  always @(negedge clk_i) begin
    if (flip_now && flip_tag) begin
      if (flip_bit == PPN_W) begin
        nfe_icache.u_tags.parity_q[flip_set][flip_way] =
            !nfe_icache.u_tags.parity_q[flip_set][flip_way];
      end else begin
        nfe_icache.u_tags.tag_q[flip_set][flip_way][flip_bit] =
            !nfe_icache.u_tags.tag_q[flip_set][flip_way][flip_bit];
      end
    end
  end

  // data and check macros
  for (genvar way = 0; way < IC_WAYS; way++) begin : g_way
    for (genvar half = 0; half < 2; half++) begin : g_half
      always @(negedge clk_i) begin
        if (flip_now && !flip_tag && flip_way == way && flip_half == half) begin
          if (flip_bit < WORDS * 32) begin
            nfe_icache.g_way[way].g_half[half].u_data.g_flops.mem[flip_set][flip_bit] =
                !nfe_icache.g_way[way].g_half[half].u_data.g_flops.mem[flip_set][flip_bit];
          end else begin
            nfe_icache.g_way[way].g_half[half].u_check.g_flops.mem[flip_set][flip_bit-WORDS*32] =
                !nfe_icache.g_way[way].g_half[half].u_check.g_flops.mem[flip_set][flip_bit-WORDS*32];
          end
        end
      end
    end
  end

  // a flip made in this cycle is not in the rows or data that the tag stage reads now
  function automatic logic seen_tag(int unsigned set, int unsigned way);
    return tag_bad[set][way] && !(flip_cycle == cycle && flip_tag && flip_set == set &&
                                  flip_way == way);
  endfunction

  function automatic logic seen_half(int unsigned set, int unsigned way, int unsigned half);
    logic [WORDS-1:0] words;
    words = word_bad[set][way][half];
    if (flip_cycle == cycle && !flip_tag && flip_set == set && flip_way == way &&
        flip_half == half) begin
      words[word_of(flip_bit)] = 1'b0;
    end
    return |words;
  endfunction

  // pick a bit for the next cycle, preferring valid lines
  task automatic pick();
    flip_now = 1'b0;
    if (!rst_i && applied < budget && applied < nfe_parity_flips_due()) begin
      flip_set = $urandom % IC_SETS;
      flip_way = $urandom % IC_WAYS;
      for (int tries = 0; tries < 16 && !valid_i[flip_set][flip_way]; tries++) begin
        flip_set = $urandom % IC_SETS;
        flip_way = $urandom % IC_WAYS;
      end
      flip_tag  = ($urandom % 5) == 0;
      flip_half = $urandom % 2;
      flip_bit  = flip_tag ? $urandom % TAG_BITS : $urandom % HALF_BITS;
      if (flip_tag) flip_now = !tag_bad[flip_set][flip_way];
      else flip_now = !word_bad[flip_set][flip_way][flip_half][word_of(flip_bit)];
      if (flip_now) begin
        flip_cycle = cycle + 1;
        if (flip_tag) begin
          applied_tag++;
          tag_bad[flip_set][flip_way] = 1'b1;
        end else begin
          word_bad[flip_set][flip_way][flip_half][word_of(flip_bit)] = 1'b1;
        end
      end
    end
  endtask

  // no delivered block reads a flipped bit, and a fill rewrites the whole line
  always @(posedge clk_i) begin
    if (!rst_i) begin
      if (push_i && !fault_i) begin
        if (seen_tag(
                set_i[0], way_i[0]
            ) || seen_half(
                set_i[0], way_i[0], start_half_i
            ) || (!start_half_i && seen_half(
                set_i[0], way_i[0], 1
            )) || (cross_i && (seen_tag(
                set_i[1], way_i[1]
            ) || seen_half(
                set_i[1], way_i[1], 0
            )))) begin
          $error("parity flip read without detection in set %0d way %0d", set_i[0], way_i[0]);
        end
      end
      if (drop_i) begin
        drops++;
        nfe_icache_parity_drop(drop_set_i, longint'(nfe_icache.u_tags.tag_q[drop_set_i][drop_way_i]),
                               tag_bad[drop_set_i][drop_way_i]);
        if (tag_bad[drop_set_i][drop_way_i] || word_bad[drop_set_i][drop_way_i] != '0) begin
          drops_flipped++;
        end else begin
          $error("parity error reported in set %0d way %0d, which holds no flipped bit",
                 drop_set_i, drop_way_i);
        end
      end
      for (int w = 0; w < IC_WAYS; w++) begin
        if (install_ways_i[w]) begin
          tag_bad[install_set_i][w]  = 1'b0;
          word_bad[install_set_i][w] = '0;
        end
      end
    end
    pick();
    cycle++;
  end

  final begin
    if (budget != 0) begin
      $display(
          "parity flips             %0d of %0d made (%0d in tags), %0d lines dropped on a parity error (%0d holding a flip)",
          applied, budget, applied_tag, drops, drops_flipped);
      if (applied < budget) nfe_flip_shortfall("parity flips: the run ended before every flip was made");
    end
  end

endmodule

bind nfe_icache nfe_icache_flip u_icache_flip (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .push_i(out_push),
    .fault_i(f2_fault),
    .cross_i(f2_cross),
    .start_half_i(f2_start_q[5]),
    .set_i(f2_out.line_set),
    .way_i(f2_out.line_way),
    .install_ways_i(install_ways),
    .install_set_i(install_set),
    .drop_i(drop_valid),
    .drop_set_i(drop_set),
    .drop_way_i(drop_way),
    .valid_i(u_tags.valid_q)
);
