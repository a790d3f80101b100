module nfe_tage_hist_chk
  import nfe_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int unsigned TAGE_TABLES = nfe_pkg::TAGE_TABLES
    // verilator lint_on VARHIDDEN
) (
    input logic clk_i,
    input logic rst_i,
    input logic [GHIST_BUF-1:0] ghist,
    input hist_t hist,
    input logic advance,
    input logic [HIST_CNT_W-1:0] advance_cnt,
    input logic advance_taken,
    input logic override,
    input logic [HIST_CNT_W-1:0] override_cnt,
    input logic override_taken,
    input logic repair,
    input logic [REPAIR_CNT_W-1:0] repair_cnt,
    input logic repair_taken
);

  // fold of the newest len bits of the buffer, computed from scratch
  function automatic logic [TAGE_TAG_W-1:0] fold_of(logic [GHIST_BUF-1:0] buffer,
                                                    logic [GHIST_PTR_W-1:0] ptr, int unsigned len,
                                                    int unsigned width);
    logic [TAGE_TAG_W-1:0] value;
    value = '0;
    for (int unsigned i = 0; i < len; i++) begin
      value[i%width] = value[i%width] ^ buffer[GHIST_PTR_W'(ptr-GHIST_PTR_W'(i))];
    end
    return value;
  endfunction

  function automatic logic folds_match(logic [GHIST_BUF-1:0] buffer, hist_t state);
    logic ok;
    ok = 1'b1;
    for (int unsigned t = 0; t < TAGE_MAX_TABLES; t++) begin
      if (t < TAGE_TABLES) begin
        ok &= TAGE_TAG_W'(state.fold[t].idx) == fold_of(
            buffer, state.ptr, hist_len(TAGE_TABLES, t), TAGE_FOLD_IDX_W
        );
        ok &= state.fold[t].tag1 == fold_of(
            buffer, state.ptr, hist_len(TAGE_TABLES, t), TAGE_TAG_W
        );
        ok &= TAGE_TAG_W'(state.fold[t].tag2) == fold_of(
            buffer, state.ptr, hist_len(TAGE_TABLES, t), TAGE_TAG2_W
        );
      end else begin
        ok &= state.fold[t] == '0;
      end
    end
    ok &= TAGE_TAG_W'(state.ind_fold) == fold_of(buffer, state.ptr, IND_HIST_LEN, IND_FOLD_W);
    return ok;
  endfunction

  // the folded registers always equal the folds of the buffer, which catches a
  // repair that read a bit overwritten by a younger block
  a_folds_match_buffer :
  assert property (@(posedge clk_i) disable iff (rst_i) folds_match(ghist, hist));

  // a block shifts two bits at most, a repair three
  a_advance_count :
  assert property (@(posedge clk_i) disable iff (rst_i) advance |-> advance_cnt <= 2);

  a_override_count :
  assert property (@(posedge clk_i) disable iff (rst_i) override |-> override_cnt <= 2);

  a_taken_needs_bit :
  assert property (@(posedge clk_i) disable iff (rst_i)
      (advance && advance_taken |-> advance_cnt != 0)
      and (override && override_taken |-> override_cnt != 0)
      and (repair && repair_taken |-> repair_cnt != 0));

  // the pointer moves by the shifted bits only
  a_pointer_advance :
  assert property (@(posedge clk_i) disable iff (rst_i)
      advance && !override && !repair |=> hist.ptr == $past(
      hist.ptr + GHIST_PTR_W'(advance_cnt)
  ));

  a_pointer_hold :
  assert property (@(posedge clk_i) disable iff (rst_i)
      !advance && !override && !repair |=> hist.ptr == $past(
      hist.ptr
  ));

  a_known_history :
  assert property (@(posedge clk_i) disable iff (rst_i) !$isunknown({ghist, hist}));

endmodule

bind nfe_tage_hist nfe_tage_hist_chk #(
    .TAGE_TABLES(TAGE_TABLES)
) u_chk (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .ghist(ghist_q),
    .hist(hist_o),
    .advance(advance_i),
    .advance_cnt(advance_cnt_i),
    .advance_taken(advance_taken_i),
    .override(override_i),
    .override_cnt(override_cnt_i),
    .override_taken(override_taken_i),
    .repair(repair_i),
    .repair_cnt(repair_cnt_i),
    .repair_taken(repair_taken_i)
);
