module nfe_ctrl_train
  import nfe_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int unsigned TAGE_TABLES = nfe_pkg::TAGE_TABLES
    // verilator lint_on VARHIDDEN
) (
    input logic clk_i,
    input logic rst_i,
    input logic take_i,
    // training needs neither the snapshot nor the predicted targets
    // verilator lint_off UNUSEDSIGNAL
    input ftq_entry_t entry_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic launch_i,
    input logic [$clog2(BTB_BANKS)-1:0] launch_bank_i,
    output logic held_o,
    nfe_train_if.ctrl train
);

  localparam int unsigned BANK_W = $clog2(BTB_BANKS);
  localparam logic [OFF_W:0] FT_FULL = (OFF_W + 1)'(BLOCK_PARCELS);
  localparam logic [PAGE_OFF_W-2:0] PAGE_TAIL = (PAGE_OFF_W - 1)'(2048 - BLOCK_PARCELS);

  typedef struct packed {
    vaddr_t start;
    logic btb_hit;
    btb_slot_t [BTB_SLOTS-1:0] slot;
    meta_t meta;
    logic includes;
    logic [OFF_W-1:0] offset;
    br_kind_e kind;
    logic taken;
    vaddr_t br_target;
    logic [OFF_W:0] last_parcel;
    logic [BTB_SLOTS-1:0] executed;
    logic [BTB_SLOTS-1:0] direction;
    logic at_limit;
    logic page_cross;
  } outcome_t;

  function automatic logic [1:0] ctr_step(logic [1:0] ctr, logic up);
    if (up) return (ctr == 2'd3) ? ctr : ctr + 2'd1;
    return (ctr == 2'd0) ? ctr : ctr - 2'd1;
  endfunction

  function automatic logic [TAGE_CTR_W-1:0] tage_ctr_step(logic [TAGE_CTR_W-1:0] ctr, logic up);
    if (up) return (&ctr) ? ctr : ctr + 1'b1;
    return (ctr == '0) ? ctr : ctr - 1'b1;
  endfunction

  // place a slot among the valid ones by end offset and keep two at most
  function automatic btb_entry_t insert_slot(btb_entry_t entry, btb_slot_t add);
    btb_entry_t result;
    btb_slot_t  keep0;
    btb_slot_t  keep1;
    btb_slot_t  old;
    btb_slot_t  first;
    btb_slot_t  second;

    keep0 = entry.slot[0];
    keep1 = entry.slot[1];
    if (keep0.v && keep1.v) begin
      if (keep1.end_off >= keep0.end_off) keep1 = '0;
      else keep0 = '0;
    end

    old = keep0.v ? keep0 : keep1;
    if (!old.v) begin
      first  = add;
      second = '0;
    end else if (old.end_off < add.end_off) begin
      first  = old;
      second = add;
    end else begin
      first  = add;
      second = old;
    end

    result = entry;
    if (first.kind == BR_COND) begin
      result.slot[0] = first;
      result.slot[1] = second;
    end else begin
      result.slot[0] = '0;
      result.slot[1] = first;
    end
    return result;
  endfunction

  typedef struct packed {
    logic btb;
    logic [BTB_SLOTS-1:0] bim;
    logic [TAGE_MAX_TABLES-1:0][BTB_SLOTS-1:0] tage;
    logic ind;
  } write_en_t;

  outcome_t outcome;
  outcome_t outcome_q;
  logic outcome_v_q;

  btb_entry_t base;
  btb_entry_t update;
  btb_slot_t added;
  logic [BTB_SLOTS-1:0] match;
  logic inserted;
  logic cleared;
  logic btb_write;
  logic [1:0] way;
  logic [BTB_SLOTS-1:0] bim_write;
  logic [BTB_SLOTS-1:0][1:0] bim_next;
  logic [TAGE_MAX_TABLES-1:0][BTB_SLOTS-1:0] tage_we;
  tage_entry_t [TAGE_MAX_TABLES-1:0][BTB_SLOTS-1:0] tage_next;
  logic ind_write;

  // stage 1: what the block executed
  always_comb begin
    logic [OFF_W:0] limit;

    outcome.start = entry_i.start;
    outcome.btb_hit = entry_i.pred.btb_hit;
    outcome.slot = entry_i.pred.slot;
    outcome.meta = entry_i.meta;
    outcome.includes = entry_i.res.v && entry_i.res.inclusive;
    outcome.offset = entry_i.res.offset;
    outcome.kind = entry_i.res.kind;
    outcome.taken = entry_i.res.taken;
    outcome.br_target = entry_i.res.br_target;

    if (!entry_i.res.v) begin
      outcome.last_parcel = {1'b0, entry_i.pred.end_off};
    end else if (entry_i.res.inclusive) begin
      outcome.last_parcel = {1'b0, entry_i.res.offset} + (OFF_W + 1)'(!entry_i.res.rvc);
    end else begin
      outcome.last_parcel = {1'b0, entry_i.res.offset} - 1'b1;
    end

    // an exclusion at offset 0 executed nothing of the block
    for (int slot = 0; slot < BTB_SLOTS; slot++) begin
      outcome.executed[slot] = entry_i.pred.slot[slot].v
          && !(entry_i.res.v && !entry_i.res.inclusive && entry_i.res.offset == '0)
          && ({1'b0, entry_i.pred.slot[slot].end_off} <= outcome.last_parcel);
      if (outcome.includes && entry_i.res.kind == BR_COND
          && {1'b0, entry_i.pred.slot[slot].end_off} == outcome.last_parcel) begin
        outcome.direction[slot] = entry_i.res.taken;
      end else begin
        outcome.direction[slot] = !entry_i.res.v && entry_i.pred.taken
            && (entry_i.pred.taken_slot == 1'(slot));
      end
    end

    limit = block_limit(entry_i.start);
    outcome.at_limit = outcome.last_parcel >= limit;
    outcome.page_cross = outcome.at_limit && (entry_i.start[PAGE_OFF_W-1:1] >= PAGE_TAIL);
  end

  // a held cycle takes no entry and keeps stage 2
  always_ff @(posedge clk_i) begin
    if (rst_i) outcome_v_q <= 1'b0;
    else if (!held_o) outcome_v_q <= take_i;
  end

  always_ff @(posedge clk_i) begin
    if (take_i) outcome_q <= outcome;
  end

  // stage 2: new entry
  always_comb begin
    base = outcome_q.meta.entry;
    if (!outcome_q.btb_hit) begin
      base.tag  = btb_tag(outcome_q.start);
      base.ft   = FT_FULL;
      base.slot = '0;
    end

    added.v = 1'b1;
    added.kind = outcome_q.kind;
    added.end_off = outcome_q.last_parcel[OFF_W-1:0];
    added.target = outcome_q.br_target;

    for (int slot = 0; slot < BTB_SLOTS; slot++) begin
      match[slot] = base.slot[slot].v && ({1'b0, base.slot[slot].end_off} == outcome_q.last_parcel);
    end

    update   = base;
    inserted = 1'b0;
    cleared  = 1'b0;
    if (outcome_q.includes) begin
      if (outcome_q.kind == BR_NONE) begin
        for (int slot = 0; slot < BTB_SLOTS; slot++) begin
          if (match[slot]) begin
            update.slot[slot] = '0;
            cleared = 1'b1;
          end
        end
      end else if (outcome_q.at_limit) begin
        // a branch cut by the block limit starts the next block instead
        if (!outcome_q.page_cross) begin
          update.ft = {1'b0, outcome_q.offset};
          for (int slot = 0; slot < BTB_SLOTS; slot++) begin
            if (base.slot[slot].v && base.slot[slot].end_off >= outcome_q.offset)
              update.slot[slot] = '0;
          end
        end
      end else if (|match) begin
        if (match[1]) begin
          update.slot[1].kind   = outcome_q.kind;
          update.slot[1].target = outcome_q.br_target;
        end
        if (match[0]) begin
          if (outcome_q.kind == BR_COND) begin
            update.slot[0].target = outcome_q.br_target;
          end else begin
            update.slot[0] = '0;
            inserted = 1'b1;
          end
        end
      end else if (outcome_q.taken) begin
        inserted = 1'b1;
        if (base.ft <= outcome_q.last_parcel) update.ft = FT_FULL;
      end

      if (inserted) update = insert_slot(update, added);
    end

    btb_write = outcome_q.includes && (outcome_q.kind != BR_NONE || cleared)
        && (outcome_q.btb_hit ? (update != outcome_q.meta.entry) : inserted);

    // way on a miss: lowest invalid, else by address
    way = btb_victim(outcome_q.start);
    if (outcome_q.btb_hit) begin
      way = outcome_q.meta.hit_way;
    end else begin
      for (int candidate = BTB_WAYS - 1; candidate >= 0; candidate--) begin
        if (!outcome_q.meta.set_valid[candidate]) way = 2'(candidate);
      end
    end
  end

  // counters of the cond slots of the new entry
  always_comb begin
    for (int slot = 0; slot < BTB_SLOTS; slot++) begin
      logic [1:0] ctr;
      logic same;
      logic other;

      same = outcome_q.slot[slot].v && outcome_q.slot[slot].kind == BR_COND
          && outcome_q.slot[slot].end_off == update.slot[slot].end_off;
      other = outcome_q.slot[1-slot].v && outcome_q.slot[1-slot].kind == BR_COND
          && outcome_q.slot[1-slot].end_off == update.slot[slot].end_off;

      if (same) begin
        ctr = outcome_q.meta.bim_ctr[slot];
        bim_next[slot] = outcome_q.executed[slot] ? ctr_step(ctr, outcome_q.direction[slot]) : ctr;
        bim_write[slot] = bim_next[slot] != ctr;
      end else if (other) begin
        ctr = outcome_q.meta.bim_ctr[1-slot];
        bim_next[slot] = outcome_q.executed[1-slot] ? ctr_step(ctr, outcome_q.direction[1-slot]) :
            ctr;
        bim_write[slot] = 1'b1;
      end else begin
        ctr = 2'd1;
        if (outcome_q.includes && outcome_q.kind == BR_COND && outcome_q.taken
            && {1'b0, update.slot[slot].end_off} == outcome_q.last_parcel) begin
          ctr = 2'd2;
        end
        bim_next[slot]  = ctr;
        bim_write[slot] = 1'b1;
      end

      if (!update.slot[slot].v || update.slot[slot].kind != BR_COND) bim_write[slot] = 1'b0;
    end
  end

  // tagged tables, per slot position of the prediction
  always_comb begin
    tage_we   = '0;
    tage_next = '0;
    for (int slot = 0; slot < BTB_SLOTS; slot++) begin
      logic trained;
      logic direction;
      logic mispredicted;
      logic provider_pred;
      logic alt_pred;
      logic provider_u_zero;
      logic any_free;
      logic allocated;
      logic [TAGE_MAX_TABLES-1:0] hit;
      logic [TAGE_MAX_TABLES-1:0] provider;
      logic [TAGE_MAX_TABLES-1:0] alternate;
      logic [TAGE_MAX_TABLES-1:0] candidate;
      logic [TAGE_MAX_TABLES-1:0] free;
      logic [TAGE_MAX_TABLES-1:0] touched;
      int unsigned seen;

      trained = outcome_q.slot[slot].v && (outcome_q.slot[slot].kind == BR_COND)
          && outcome_q.executed[slot];
      direction = outcome_q.direction[slot];

      // provider, alternate and the tables above the provider
      hit = '0;
      for (int t = 0; t < int'(TAGE_TABLES); t++) begin
        hit[t] = outcome_q.meta.tage[t].slot[slot].v
            && (outcome_q.meta.tage[t].slot[slot].tag == outcome_q.meta.tage[t].tag);
      end
      provider = '0;
      alternate = '0;
      candidate = '0;
      seen = 0;
      for (int t = int'(TAGE_TABLES) - 1; t >= 0; t--) begin
        if (hit[t]) begin
          if (seen == 0) provider[t] = 1'b1;
          else if (seen == 1) alternate[t] = 1'b1;
          seen++;
        end
        candidate[t] = (seen == 0);
      end

      provider_pred = 1'b0;
      provider_u_zero = 1'b0;
      alt_pred = outcome_q.meta.bim_ctr[slot][1];
      for (int t = 0; t < int'(TAGE_TABLES); t++) begin
        if (provider[t]) begin
          provider_pred   = outcome_q.meta.tage[t].slot[slot].ctr[TAGE_CTR_W-1];
          provider_u_zero = outcome_q.meta.tage[t].slot[slot].u == '0;
        end
        if (alternate[t]) begin
          alt_pred = outcome_q.meta.tage[t].slot[slot].ctr[TAGE_CTR_W-1];
        end
      end

      // the direction as predicted comes from the metadata, because a redirect rewrites
      // the taken bit of the FTQ entry
      mispredicted = direction != ((|provider) ? provider_pred : outcome_q.meta.bim_ctr[slot][1]);

      // lowest free table above the provider
      free = '0;
      for (int t = 0; t < int'(TAGE_TABLES); t++) begin
        free[t] = candidate[t] && (!outcome_q.meta.tage[t].slot[slot].v
            || (outcome_q.meta.tage[t].slot[slot].u == '0));
      end
      any_free  = |free;

      touched   = '0;
      allocated = 1'b0;
      for (int t = 0; t < int'(TAGE_TABLES); t++) begin
        tage_read_t  read;
        tage_entry_t next;

        read = outcome_q.meta.tage[t].slot[slot];
        next = '{tag: read.tag, ctr: read.ctr, u: read.u};
        if (provider[t]) begin
          touched[t] = 1'b1;
          next.ctr   = tage_ctr_step(read.ctr, direction);
          if (provider_pred != alt_pred) begin
            next.u = ctr_step(read.u, provider_pred == direction);
          end
        end else if (alternate[t]) begin
          touched[t] = provider_u_zero;
          next.ctr   = tage_ctr_step(read.ctr, direction);
        end else if (mispredicted && candidate[t]) begin
          if (!any_free) begin
            touched[t] = 1'b1;
            next.u = read.u - 1'b1;
          end else if (free[t] && !allocated) begin
            allocated = 1'b1;
            touched[t] = 1'b1;
            next = '{
                tag: outcome_q.meta.tage[t].tag,
                ctr: direction ? TAGE_CTR_W'(4) : TAGE_CTR_W'(3),
                u: '0
            };
          end
        end

        tage_next[t][slot] = next;
        tage_we[t][slot]   = trained && touched[t] && ({1'b1, next} != read);
      end
    end
  end

  // indirect table, on a named ind or icall inside the block
  assign ind_write = outcome_q.includes && !outcome_q.at_limit
      && ((outcome_q.kind == BR_IND) || (outcome_q.kind == BR_ICALL))
      && !(outcome_q.meta.ind.v && (outcome_q.meta.ind.entry.tag == outcome_q.meta.ind.tag)
          && (outcome_q.meta.ind.entry.target == outcome_q.br_target));

  // stage 3: array writes
  write_en_t step_we;
  write_en_t due_we;
  write_en_t held_we_q;
  logic [BANK_W-1:0] due_btb_bank;
  logic [BANK_W-1:0] due_ind_bank;
  logic hold;
  logic held_q;

  always_comb begin
    step_we = '0;
    if (outcome_v_q) begin
      step_we.btb  = btb_write;
      step_we.bim  = bim_write;
      step_we.tage = tage_we;
      step_we.ind  = ind_write;
    end
  end

  // a held step waits in the write registers
  assign due_we = held_q ? held_we_q : step_we;
  assign due_btb_bank = held_q ? train.btb_set[BANK_W-1:0] : pred_bank(outcome_q.start);
  assign due_ind_bank = held_q ? train.ind_idx[BANK_W-1:0] : outcome_q.meta.ind.idx[BANK_W-1:0];

  // the first lookup after a redirect keeps its bank, and training stalls for that cycle
  assign hold = launch_i && ((due_we.btb && due_btb_bank == launch_bank_i)
      || (due_we.ind && due_ind_bank == launch_bank_i));
  assign held_o = held_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      held_q <= 1'b0;
      held_we_q <= '0;
      train.btb_we <= 1'b0;
      train.bim_we <= '0;
      train.tage_we <= '0;
      train.ind_we <= 1'b0;
    end else begin
      held_q <= hold;
      if (hold) begin
        held_we_q <= due_we;
        train.btb_we <= 1'b0;
        train.bim_we <= '0;
        train.tage_we <= '0;
        train.ind_we <= 1'b0;
      end else begin
        train.btb_we  <= due_we.btb;
        train.bim_we  <= due_we.bim;
        train.tage_we <= due_we.tage;
        train.ind_we  <= due_we.ind;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (outcome_v_q && !held_q) begin
      train.btb_set   <= btb_set(outcome_q.start);
      train.btb_way   <= way;
      train.btb_entry <= update;
      train.bim_idx   <= bim_index(outcome_q.start);
      train.bim_ctr   <= bim_next;
      for (int t = 0; t < TAGE_MAX_TABLES; t++) begin
        train.tage_idx[t] <= outcome_q.meta.tage[t].idx;
      end
      train.tage_entry <= tage_next;
      train.ind_idx <= outcome_q.meta.ind.idx;
      train.ind_entry <= '{tag: outcome_q.meta.ind.tag, target: outcome_q.br_target};
    end
  end

endmodule
