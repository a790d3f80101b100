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

  // chain of each window
  logic [1:0][WIN_PARCELS-1:0] starts;
  logic [1:0][WIN_PARCELS-1:0] cont;
  logic [1:0][WIN_PARCELS-1:0] fint;
  logic [1:0][WIN_PARCELS:0] bend;
  br_kind_e [1:0][WIN_PARCELS:0] bkind;
  logic [1:0][NEXT_W-1:0] next;
  logic [1:0][WIN_PARCELS-1:0] held;
  logic [1:0][WIN_PARCELS-1:0][SLOT_W-1:0] owner;
  logic [1:0][WIN_PARCELS-1:0][SLOT_W-1:0] slot;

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

  always_comb begin
    logic [SLOT_W-1:0] below;
    below = '0;
    held  = '0;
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
        if (use_o[window][way]) begin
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
          below = '0;
          for (int p = 0; p < WIN_PARCELS; p++) begin
            if (tag_i[window][way].starts[p]) begin
              owner[window][p] = owner[window][p] | SLOT_W'(way);
              slot[window][p] = slot[window][p] | below;
              below = below + SLOT_W'(1);
            end
          end
        end
      end
    end
  end

  // block in parcels of both windows
  logic [PARCEL_W-1:0] first;
  logic [PARCEL_W-1:0] last;
  logic [PARCEL_W-1:0] last_w1;
  logic [PARCEL_W-1:0] last_w0;

  assign first = {1'b0, first_i};
  assign last = first + PARCEL_W'(end_off_i);
  assign last_w1 = last - PARCEL_W'(WIN_PARCELS);
  assign last_w0 = last[4] ? PARCEL_W'(WIN_PARCELS - 1) : last;

  for (genvar entry = 0; entry < 2; entry++) begin : g_entry
    logic [PARCEL_W-1:0] from;
    logic [PARCEL_W-1:0] join_at;
    logic covered;
    logic at_cont;
    logic at_fint;
    logic at_branch;
    logic [BOTH-1:0] take;
    logic [BOTH-1:0][BLOCK_UOP_W-1:0] rank;

    assign from = first + PARCEL_W'(entry);

    // where the second window's part begins after the first window's chain
    assign join_at = from[4] ? '0 : (next[0] - PARCEL_W'(WIN_PARCELS));

    // every parcel from the first micro-op to the end sits in a line of the chain, so a line
    // lost from the middle of a chain is never bridged
    logic [1:0] gapless;

    always_comb begin
      gapless = 2'b11;
      for (int p = 0; p < WIN_PARCELS; p++) begin
        if ((PARCEL_W'(p) >= from) && (PARCEL_W'(p) <= last_w0) && !from[4] && !held[0][p]) begin
          gapless[0] = 1'b0;
        end
        if (last[4] && (PARCEL_W'(p) >= (from[4] ? '0 : join_at)) && (PARCEL_W'(p) <= last_w1) &&
            !held[1][p]) begin
          gapless[1] = 1'b0;
        end
      end
    end

    always_comb begin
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
    end

    // the parcel at the final end, in the chain that owns it
    always_comb begin
      at_cont   = 1'b0;
      at_fint   = 1'b0;
      at_branch = 1'b0;
      if (!last[4]) begin
        at_cont   = cont[0][last[3:0]];
        at_fint   = fint[0][last[3:0]];
        at_branch = bend[0][{1'b0, last[3:0]}] && (bkind[0][{1'b0, last[3:0]}] == kind_i);
      end else if (last_w1 < join_at) begin
        at_branch = bend[0][WIN_PARCELS] && (bkind[0][WIN_PARCELS] == kind_i);
      end else begin
        at_cont   = cont[1][last_w1[3:0]];
        at_fint   = fint[1][last_w1[3:0]];
        at_branch = bend[1][{1'b0, last_w1[3:0]}] && (bkind[1][{1'b0, last_w1[3:0]}] == kind_i);
      end
    end

    assign hit_o[entry] = covered && (&gapless) && !at_fint && (!taken_i || at_branch);
    assign skip_next_o[entry] = at_cont;

    // micro-ops of the block in order
    always_comb begin
      for (int p = 0; p < WIN_PARCELS; p++) begin
        take[p] = starts[0][p] && (PARCEL_W'(p) >= from) && (PARCEL_W'(p) <= last);
        take[p+WIN_PARCELS] = starts[1][p] && (PARCEL_W'(p) >= join_at) &&
            (PARCEL_W'(p + WIN_PARCELS) <= last) && last[4];
      end
    end

    always_comb begin
      logic [BLOCK_UOP_W-1:0] running;
      running = '0;
      for (int p = 0; p < BOTH; p++) begin
        rank[p] = running;
        running = running + BLOCK_UOP_W'(take[p]);
      end
      count_o[entry] = running;
    end

    always_comb begin
      for (int k = 0; k < BLOCK_UOPS; k++) begin
        pick_o[entry][k] = '0;
        for (int p = 0; p < BOTH; p++) begin
          if (take[p] && (rank[p] == BLOCK_UOP_W'(k))) begin
            pick_o[entry][k].parcel = PARCEL_W'(p);
            pick_o[entry][k].way = owner[p/WIN_PARCELS][p%WIN_PARCELS];
            pick_o[entry][k].slot = slot[p/WIN_PARCELS][p%WIN_PARCELS];
          end
        end
      end
    end
  end

endmodule
