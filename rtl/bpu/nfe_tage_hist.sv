module nfe_tage_hist
  import nfe_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int unsigned TAGE_TABLES = nfe_pkg::TAGE_TABLES
    // verilator lint_on VARHIDDEN
) (
    input logic clk_i,
    input logic rst_i,

    // history before the s0 block and the buffer it reads
    output hist_t hist_o,
    output logic [GHIST_BUF-1:0] ghist_o,

    // s0 block written with the update that s0 predicted for it
    input logic advance_i,
    input logic [HIST_CNT_W-1:0] advance_cnt_i,
    input logic advance_taken_i,

    // s1 override: history before the s1 block and its final update
    input logic override_i,
    input hist_t override_hist_i,
    input logic [HIST_CNT_W-1:0] override_cnt_i,
    input logic override_taken_i,

    // redirect: snapshot of the named entry and the bits it adds
    input logic repair_i,
    input hist_t repair_hist_i,
    input logic [REPAIR_CNT_W-1:0] repair_cnt_i,
    input logic repair_taken_i
);

  localparam int unsigned FOLD_MAX_W = TAGE_TAG_W;

  typedef logic [FOLD_MAX_W-1:0] fold_word_t;

  // one folded register after cnt shifts, zeros first and the taken bit last
  function automatic fold_word_t fold_shift(fold_word_t fold, int unsigned width, int unsigned len,
                                            logic [HIST_DROP-1:0] drop,
                                            logic [REPAIR_CNT_W-1:0] cnt, logic taken);
    fold_word_t mask;
    fold_word_t value;
    mask  = FOLD_MAX_W'((1 << width) - 1);
    value = fold;
    for (int step = 0; step < int'(HIST_DROP); step++) begin
      if (step < int'(cnt)) begin
        value = ((value << 1) | (value >> (width - 1))) & mask;
        value[len%width] = value[len%width] ^ drop[step];
        if (step == int'(cnt) - 1) begin
          value[0] = value[0] ^ taken;
        end
      end
    end
    return value;
  endfunction

  // pointer and folded registers after cnt shifts; drop bits are read again from the buffer
  function automatic hist_t hist_shift(hist_t hist, logic [REPAIR_CNT_W-1:0] cnt, logic taken);
    hist_t next;
    next = '0;
    // the late count only selects among sums of the early pointer
    unique case (cnt)
      2'd0: next.ptr = hist.ptr;
      2'd1: next.ptr = hist.ptr + GHIST_PTR_W'(1);
      2'd2: next.ptr = hist.ptr + GHIST_PTR_W'(2);
      default: next.ptr = hist.ptr + GHIST_PTR_W'(3);
    endcase
    for (int t = 0; t < int'(TAGE_TABLES); t++) begin
      next.fold[t].idx = TAGE_FOLD_IDX_W'(fold_shift(
          FOLD_MAX_W'(hist.fold[t].idx),
          TAGE_FOLD_IDX_W,
          hist_len(
              TAGE_TABLES, t
          ),
          hist.drop[t],
          cnt,
          taken
      ));
      next.fold[t].tag1 = TAGE_TAG_W'(fold_shift(
          FOLD_MAX_W'(hist.fold[t].tag1),
          TAGE_TAG_W,
          hist_len(
              TAGE_TABLES, t
          ),
          hist.drop[t],
          cnt,
          taken
      ));
      next.fold[t].tag2 = TAGE_TAG2_W'(fold_shift(
          FOLD_MAX_W'(hist.fold[t].tag2),
          TAGE_TAG2_W,
          hist_len(
              TAGE_TABLES, t
          ),
          hist.drop[t],
          cnt,
          taken
      ));
    end
    next.ind_fold = IND_FOLD_W'(fold_shift(FOLD_MAX_W'(hist.ind_fold), IND_FOLD_W, IND_HIST_LEN,
                                           hist.drop[TAGE_MAX_TABLES], cnt, taken));
    return next;
  endfunction

  logic [GHIST_BUF-1:0] ghist_q;
  logic [GHIST_BUF-1:0] ghist_d;
  logic [GHIST_PTR_W-1:0] ptr_q;
  tage_fold_t [TAGE_MAX_TABLES-1:0] fold_q;
  logic [IND_FOLD_W-1:0] ind_fold_q;
  // the drop bits of the next state are read again from the buffer
  // verilator lint_off UNUSEDSIGNAL
  hist_t hist_d;
  // verilator lint_on UNUSEDSIGNAL
  typedef logic [HIST_DROP:1][GHIST_PTR_W-1:0] positions_t;

  positions_t advance_pos;
  positions_t override_pos;
  positions_t repair_pos;
  positions_t source_pos;
  logic [REPAIR_CNT_W-1:0] source_cnt;
  logic source_taken;
  logic update;

  hist_t advance_next;
  hist_t override_next;
  hist_t repair_next;

  // bits that the next three shifts drop, for the s0 block and its snapshot
  always_comb begin
    hist_o = '0;
    hist_o.ptr = ptr_q;
    hist_o.fold = fold_q;
    hist_o.ind_fold = ind_fold_q;
    for (int t = 0; t <= int'(TAGE_TABLES); t++) begin
      int unsigned len;
      int unsigned slot;
      len  = hist_len(TAGE_TABLES, t);
      slot = (t == int'(TAGE_TABLES)) ? TAGE_MAX_TABLES : t;
      for (int step = 0; step < int'(HIST_DROP); step++) begin
        hist_o.drop[slot][step] = ghist_q[GHIST_PTR_W'(ptr_q-GHIST_PTR_W'(len-1-step))];
      end
    end
  end

  assign ghist_o = ghist_q;

  // each source shifted apart, so the late override select only steers the result
  assign advance_next = hist_shift(hist_o, REPAIR_CNT_W'(advance_cnt_i), advance_taken_i);
  assign override_next = hist_shift(
      override_hist_i, REPAIR_CNT_W'(override_cnt_i), override_taken_i
  );
  assign repair_next = hist_shift(repair_hist_i, repair_cnt_i, repair_taken_i);

  always_comb begin
    update       = 1'b1;
    source_pos   = repair_pos;
    source_cnt   = repair_cnt_i;
    source_taken = repair_taken_i;
    hist_d       = repair_next;
    if (!repair_i && override_i) begin
      source_pos   = override_pos;
      source_cnt   = REPAIR_CNT_W'(override_cnt_i);
      source_taken = override_taken_i;
      hist_d       = override_next;
    end else if (!repair_i && advance_i) begin
      source_pos   = advance_pos;
      source_cnt   = REPAIR_CNT_W'(advance_cnt_i);
      source_taken = advance_taken_i;
      hist_d       = advance_next;
    end else if (!repair_i) begin
      update = 1'b0;
    end
  end

  // buffer positions past each source pointer, summed before the source is known
  always_comb begin
    for (int step = 1; step <= int'(HIST_DROP); step++) begin
      advance_pos[step]  = ptr_q + GHIST_PTR_W'(step);
      override_pos[step] = override_hist_i.ptr + GHIST_PTR_W'(step);
      repair_pos[step]   = repair_hist_i.ptr + GHIST_PTR_W'(step);
    end
  end

  // buffer write of the shifted bits
  always_comb begin
    ghist_d = ghist_q;
    for (int step = 1; step <= int'(HIST_DROP); step++) begin
      if (step <= int'(source_cnt)) begin
        ghist_d[source_pos[step]] = (step == int'(source_cnt)) && source_taken;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ghist_q <= '0;
      ptr_q <= '0;
      fold_q <= '0;
      ind_fold_q <= '0;
    end else if (update) begin
      ghist_q <= ghist_d;
      ptr_q <= hist_d.ptr;
      fold_q <= hist_d.fold;
      ind_fold_q <= hist_d.ind_fold;
    end
  end

endmodule
