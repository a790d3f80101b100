module nfe_succ_chk
  import nfe_pkg::*;
#(
    parameter int unsigned WAYS = 4,
    parameter int unsigned SETS = 512,
    parameter int unsigned BANKS = 4,
    parameter int unsigned WBUF_DEPTH = 4,
    parameter int unsigned WRITE_W = 1,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned WAY_W = $clog2(WAYS)
) (
    input logic clk_i,
    input logic rst_i,
    input logic flush,
    input logic lookup,
    input logic [SET_W-1:0] lookup_set,
    input logic read,
    input logic drain,
    input logic s1_valid,
    input logic s0_wr,
    input logic hit,
    input pred_t pred,
    input logic held_valid,
    input logic prev_valid,
    input logic [WAYS-1:0] set_valid,
    input logic [WAYS-1:0] buf_hit,
    input logic [WAYS-1:0][SETS-1:0] valid,
    input logic push,
    input logic [WRITE_W-1:0] push_write,
    input logic [WBUF_DEPTH-1:0] wbuf_valid,
    input logic [WBUF_DEPTH-1:0][WRITE_W-1:0] wbuf
);

  // a buffered write holds its set, then its way, then the entry
  logic [WBUF_DEPTH-1:0][SET_W-1:0] wbuf_set;
  logic [WBUF_DEPTH-1:0][WAY_W-1:0] wbuf_way;

  for (genvar slot = 0; slot < WBUF_DEPTH; slot++) begin : g_slot
    assign wbuf_set[slot] = wbuf[slot][WRITE_W-1-:SET_W];
    assign wbuf_way[slot] = wbuf[slot][WRITE_W-SET_W-1-:WAY_W];
  end

  function automatic logic holds(logic [WBUF_DEPTH-1:0] slot_valid,
                                 logic [WBUF_DEPTH-1:0][WRITE_W-1:0] slots,
                                 logic [WRITE_W-1:0] write);
    for (int slot = 0; slot < WBUF_DEPTH; slot++) begin
      if (slot_valid[slot] && (slots[slot] == write)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic unique_targets(logic [WBUF_DEPTH-1:0] slot_valid,
                                          logic [WBUF_DEPTH-1:0][SET_W-1:0] sets,
                                          logic [WBUF_DEPTH-1:0][WAY_W-1:0] ways);
    for (int a = 0; a < WBUF_DEPTH; a++) begin
      for (int b = a + 1; b < WBUF_DEPTH; b++) begin
        if (slot_valid[a] && slot_valid[b] && (sets[a] == sets[b]) && (ways[a] == ways[b])) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // reset clears every valid bit and the held entry
  a_reset_clears :
  assert property (@(posedge clk_i) rst_i |=> (valid == '0) && (wbuf_valid == '0)
      && !held_valid && !prev_valid && (set_valid == '0));

  // one access per bank and cycle
  a_bank_single_access :
  assert property (@(posedge clk_i) disable iff (rst_i)
      drain && read |-> wbuf_set[0][BANK_W-1:0] != lookup_set[BANK_W-1:0]);

  a_read_needs_lookup :
  assert property (@(posedge clk_i) disable iff (rst_i) read |-> lookup);

  // write buffer: packed from slot 0, one write per set and way, never dropped
  a_wbuf_packed :
  assert property (@(posedge clk_i) disable iff (rst_i) (wbuf_valid & (wbuf_valid + 1'b1)) == '0);

  a_wbuf_unique :
  assert property (@(posedge clk_i) disable iff (rst_i) unique_targets(
      wbuf_valid, wbuf_set, wbuf_way
  ));

  a_full_drains :
  assert property (@(posedge clk_i) disable iff (rst_i) wbuf_valid[WBUF_DEPTH-1] |-> drain);

  a_push_kept :
  assert property (@(posedge clk_i) disable iff (rst_i) push |=> holds(
      wbuf_valid, wbuf, $past(push_write)
  ));

  a_push_needs_s1 :
  assert property (@(posedge clk_i) disable iff (rst_i) push |-> s1_valid && !flush);

  // hint sources
  a_held_hint_only_without_s1 :
  assert property (@(posedge clk_i) disable iff (rst_i) hit && !s1_valid |-> held_valid);

  a_held_released_by_write :
  assert property (@(posedge clk_i) disable iff (rst_i) !s1_valid && s0_wr |=> !held_valid);

  a_flush_clears :
  assert property (@(posedge clk_i) disable iff (rst_i) flush |=> !held_valid && !prev_valid);

  a_buffered_way_valid :
  assert property (@(posedge clk_i) disable iff (rst_i) (buf_hit & ~set_valid) == '0);

  a_known_hit :
  assert property (@(posedge clk_i) disable iff (rst_i) !$isunknown(hit));

  a_known_hint :
  assert property (@(posedge clk_i) disable iff (rst_i) hit |-> !$isunknown(pred));

endmodule

bind nfe_succ nfe_succ_chk #(
    .WAYS(WAYS),
    .SETS(SETS),
    .BANKS(BANKS),
    .WBUF_DEPTH(WBUF_DEPTH),
    .WRITE_W($bits(write_t))
) u_chk (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .flush(flush_i),
    .lookup(lookup_i),
    .lookup_set(lookup_set),
    .read(read),
    .drain(drain),
    .s1_valid(s1_valid_i),
    .s0_wr(s0_wr_i),
    .hit(hit_o),
    .pred(pred_o),
    .held_valid(held_valid_q),
    .prev_valid(prev_valid_q),
    .set_valid(set_valid_q),
    .buf_hit(buf_hit_q),
    .valid(valid_q),
    .push(push),
    .push_write(push_write),
    .wbuf_valid(wbuf_valid_q),
    .wbuf(wbuf_q)
);
