module nfe_uoc_cover
  import nfe_pkg::*;
  import nfe_uoc_pkg::*;
#(
    parameter int unsigned WAYS = UOC_WAYS
) (
    input logic [OFF_W-1:0] first_i,
    input logic [OFF_W-1:0] end_off_i,
    input logic taken_i,
    input br_kind_e kind_i,
    input logic [1:0][WAYS-1:0] match_i,
    input uoc_tag_t [1:0][WAYS-1:0] tag_i,
    input uoc_meta_t [1:0][WAYS-1:0] meta_i,

    // windows whose matching lines fail tag or metadata parity
    output logic [1:0] tag_error_o,
    output logic [1:0][WAYS-1:0] use_o,

    // per entry offset: 0 at the block start, 1 past a straddling tail
    output logic [1:0] hit_o,
    output logic [1:0] skip_next_o,
    output logic [1:0][BLOCK_UOP_W-1:0] count_o,
    output uoc_pick_t [1:0][BLOCK_UOPS-1:0] pick_o
);

  localparam int unsigned BOTH = 2 * WIN_PARCELS;

  // running count of the set bits below each position, as a parallel prefix
  function automatic logic [BOTH-1:0][BLOCK_UOP_W-1:0] count_below(logic [BOTH-1:0] bits);
    logic [BOTH-1:0][BLOCK_UOP_W-1:0] sum;
    for (int p = 0; p < BOTH; p++) sum[p] = BLOCK_UOP_W'(bits[p]);
    for (int span = 1; span < BOTH; span = span * 2) begin
      for (int p = BOTH - 1; p >= span; p--) sum[p] = sum[p] + sum[p-span];
    end
    count_below[0] = '0;
    for (int p = 1; p < BOTH; p++) count_below[p] = sum[p-1];
  endfunction

  // chain of each window, from every matching line; a parity error makes the block miss at the end
  // rather than take its lines out here, which keeps the parity trees off the chain
  logic [1:0][WIN_PARCELS-1:0] starts;
  logic [1:0][WIN_PARCELS-1:0] cont;
  logic [1:0][WIN_PARCELS-1:0] fint;
  logic [1:0][WIN_PARCELS:0] bend;
  br_kind_e [1:0][WIN_PARCELS:0] bkind;
  logic [1:0][NEXT_W-1:0] next;
  logic [1:0][WIN_PARCELS-1:0] held;
  logic [1:0][WIN_PARCELS-1:0][SLOT_W-1:0] owner;
  logic [1:0][WIN_PARCELS-1:0][SLOT_W-1:0] slot;
  logic [1:0][WAYS-1:0][BOTH-1:0][BLOCK_UOP_W-1:0] below;
  logic [1:0][2*WIN_PARCELS-1:0] beyond;

  always_comb begin
    for (int window = 0; window < 2; window++) begin
      tag_error_o[window] = 1'b0;
      for (int way = 0; way < WAYS; way++) begin
        if (match_i[window][way] && ((^tag_i[window][way]) || (^meta_i[window][way]))) begin
          tag_error_o[window] = 1'b1;
        end
      end
      use_o[window] = tag_error_o[window] ? '0 : match_i[window];
    end
  end

  // slots of the starts in each line, and how far each chain reaches (next > t) without the
  // maximum over the lines, which the picks would otherwise wait for
  always_comb begin
    for (int window = 0; window < 2; window++) begin
      for (int way = 0; way < WAYS; way++) begin
        below[window][way] = count_below(BOTH'(tag_i[window][way].starts));
      end
      for (int t = 0; t < 2 * WIN_PARCELS; t++) begin
        beyond[window][t] = 1'b0;
        for (int way = 0; way < WAYS; way++) begin
          beyond[window][t] |= match_i[window][way] && (tag_i[window][way].next > NEXT_W'(t));
        end
      end
    end
  end

  always_comb begin
    held = '0;
    for (int window = 0; window < 2; window++) begin
      starts[window] = '0;
      cont[window]   = '0;
      fint[window]   = '0;
      bend[window]   = '0;
      next[window]   = '0;
      for (int p = 0; p <= WIN_PARCELS; p++) bkind[window][p] = BR_NONE;
      for (int p = 0; p < WIN_PARCELS; p++) begin
        owner[window][p] = '0;
        slot[window][p]  = '0;
      end
      for (int way = 0; way < WAYS; way++) begin
        if (match_i[window][way]) begin
          starts[window] = starts[window] | tag_i[window][way].starts;
          for (int p = 0; p < WIN_PARCELS; p++) begin
            if ((NEXT_W'(p) >= NEXT_W'(tag_i[window][way].first)) &&
                (NEXT_W'(p) < tag_i[window][way].next)) begin
              held[window][p] = 1'b1;
            end
          end
          cont[window] = cont[window] | meta_i[window][way].cont;
          fint[window] = fint[window] | meta_i[window][way].fint;
          if (tag_i[window][way].next > next[window]) next[window] = tag_i[window][way].next;
          for (int p = 0; p <= WIN_PARCELS; p++) begin
            if (meta_i[window][way].bkind[p] != BR_NONE) begin
              bend[window][p]  = 1'b1;
              bkind[window][p] = br_kind_e'(bkind[window][p] | meta_i[window][way].bkind[p]);
            end
          end
          for (int p = 0; p < WIN_PARCELS; p++) begin
            if (tag_i[window][way].starts[p]) begin
              owner[window][p] = owner[window][p] | SLOT_W'(way);
              slot[window][p]  = slot[window][p] | below[window][way][p][SLOT_W-1:0];
            end
          end
        end
      end
    end
  end

  // the final end arrives late, so every end is judged from the registered start and the lines,
  // and the end only selects among the results
  logic [PARCEL_W-1:0] first;

  assign first = {1'b0, first_i};

  for (genvar entry = 0; entry < 2; entry++) begin : g_entry
    logic [PARCEL_W-1:0] from;
    logic [PARCEL_W-1:0] join_at;
    logic [WIN_PARCELS-1:0] joined;
    logic [BOTH-1:0] take;
    logic [BOTH-1:0][BLOCK_UOP_W-1:0] rank;
    logic [WIN_PARCELS-1:0] end_fit;
    logic [WIN_PARCELS-1:0] end_cont;
    logic [WIN_PARCELS-1:0] end_branch;
    br_kind_e [WIN_PARCELS-1:0] end_kind;
    logic [WIN_PARCELS-1:0][BLOCK_UOP_W-1:0] end_count;

    assign from = first + PARCEL_W'(entry);

    // where the second window's part begins after the first window's chain
    assign join_at = from[4] ? '0 : (next[0] - PARCEL_W'(WIN_PARCELS));

    // micro-ops of the block in order, up to the last parcel of both windows; a later end only
    // keeps a prefix of them
    // a parcel of the second window is past the join when the first chain ends in [16, 16 + p]
    always_comb begin
      for (int p = 0; p < WIN_PARCELS; p++) begin
        joined[p] = from[4] || (beyond[0][WIN_PARCELS-1] && !beyond[0][WIN_PARCELS+p]);
        take[p] = starts[0][p] && (PARCEL_W'(p) >= from);
        take[p+WIN_PARCELS] = starts[1][p] && joined[p];
      end
    end

    assign rank = count_below(take);

    // the ranks of the taken parcels are distinct, so every pick is an OR of one-hot terms
    always_comb begin
      for (int k = 0; k < BLOCK_UOPS; k++) begin
        pick_o[entry][k] = '0;
        for (int p = 0; p < BOTH; p++) begin
          logic hot;
          hot = 1'b0;
          if (take[p] && (rank[p] == BLOCK_UOP_W'(k))) begin
            hot = 1'b1;
          end
          pick_o[entry][k].parcel |= hot ? PARCEL_W'(p) : '0;
          pick_o[entry][k].way |= hot ? owner[p/WIN_PARCELS][p%WIN_PARCELS] : '0;
          pick_o[entry][k].slot |= hot ? slot[p/WIN_PARCELS][p%WIN_PARCELS] : '0;
        end
      end
    end

    // every possible end
    always_comb begin
      for (int e = 0; e < WIN_PARCELS; e++) begin
        logic [PARCEL_W-1:0] last;
        logic [PARCEL_W-1:0] last_w0;
        logic [PARCEL_W-1:0] last_w1;
        logic [1:0] gapless;
        logic covered;
        logic [BLOCK_UOP_W-1:0] count;

        last = first + PARCEL_W'(e);
        last_w1 = last - PARCEL_W'(WIN_PARCELS);
        last_w0 = last[4] ? PARCEL_W'(WIN_PARCELS - 1) : last;

        // every parcel from the first micro-op to the end sits in a line of the chain, so a line
        // lost from the middle of a chain is never bridged
        gapless = 2'b11;
        for (int p = 0; p < WIN_PARCELS; p++) begin
          if ((PARCEL_W'(p) >= from) && (PARCEL_W'(p) <= last_w0) && !from[4] && !held[0][p]) begin
            gapless[0] = 1'b0;
          end
          if (last[4] && (PARCEL_W'(p) >= (from[4] ? '0 : join_at)) &&
              (PARCEL_W'(p) <= last_w1) && !held[1][p]) begin
            gapless[1] = 1'b0;
          end
        end

        covered = 1'b0;
        if (from > last) begin
          covered = 1'b0;
        end else if (!from[4]) begin
          covered = starts[0][from[3:0]] && (next[0] > last_w0);
          if (last[4] && (join_at <= last_w1)) begin
            covered = covered && starts[1][join_at[3:0]] && (next[1] > last_w1);
          end
        end else begin
          covered = starts[1][0] && (next[1] > last_w1);
        end

        // the parcel at the end, in the chain that owns it
        end_cont[e] = 1'b0;
        end_branch[e] = 1'b0;
        end_kind[e] = BR_NONE;
        end_fit[e] = covered && (&gapless) && !(tag_error_o[1] && last[4]);
        if (!last[4]) begin
          end_cont[e] = cont[0][last[3:0]];
          end_fit[e] = end_fit[e] && !fint[0][last[3:0]];
          end_branch[e] = bend[0][{1'b0, last[3:0]}];
          end_kind[e] = bkind[0][{1'b0, last[3:0]}];
        end else if (last_w1 < join_at) begin
          end_branch[e] = bend[0][WIN_PARCELS];
          end_kind[e] = bkind[0][WIN_PARCELS];
        end else begin
          end_cont[e] = cont[1][last_w1[3:0]];
          end_fit[e] = end_fit[e] && !fint[1][last_w1[3:0]];
          end_branch[e] = bend[1][{1'b0, last_w1[3:0]}];
          end_kind[e] = bkind[1][{1'b0, last_w1[3:0]}];
        end

        count = '0;
        for (int p = 0; p < BOTH; p++) begin
          if (take[p] && (PARCEL_W'(p) <= last) && ((p < WIN_PARCELS) || last[4])) begin
            count = count + BLOCK_UOP_W'(1);
          end
        end
        end_count[e] = count;
      end
    end

    // the final end selects, and a window with a parity error keeps a block that needs it out
    assign hit_o[entry] = end_fit[end_off_i] && !(tag_error_o[0] && !from[4]) &&
        (!taken_i || (end_branch[end_off_i] && (end_kind[end_off_i] == kind_i)));
    assign skip_next_o[entry] = end_cont[end_off_i];
    assign count_o[entry] = end_count[end_off_i];
  end

endmodule
