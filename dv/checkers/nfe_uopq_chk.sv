module nfe_uopq_chk
  import nfe_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int unsigned FTQ_DEPTH  = nfe_pkg::FTQ_DEPTH,
    // verilator lint_on VARHIDDEN
    parameter int unsigned DEPTH      = UOPQ_DEPTH,
    parameter int unsigned COUNT_W    = 6,
    parameter int unsigned PTR_W      = 6,
    parameter int unsigned IN_COUNT_W = 4
) (
    input logic clk_i,
    input logic rst_i,
    input logic flush_i,
    input ftq_idx_t flush_idx_i,
    input logic dec_held_i,
    input logic dec_valid_i,
    input logic [UOPQ_IN_W-1:0] dec_uop_v_i,
    input ftq_idx_t dec_ftq_idx_i,
    input logic dec_block_end_i,
    input uop_t [UOPQ_IN_W-1:0] dec_uop_i,
    input logic uoc_held_i,
    input logic uoc_valid_i,
    input logic [UOPQ_IN_W-1:0] uoc_uop_v_i,
    input ftq_idx_t uoc_ftq_idx_i,
    input logic uoc_block_end_i,
    input uop_t [UOPQ_IN_W-1:0] uoc_uop_i,
    input ftq_idx_t expect_i,
    input logic [IN_COUNT_W-1:0] free_i,
    input logic open_i,
    input logic [DELIVER_W-1:0] uop_valid_i,
    input uop_t [DELIVER_W-1:0] uop_i,
    input logic uop_ready_i,
    input logic ev_full_i,
    input logic [COUNT_W-1:0] count_i,
    input logic [PTR_W-1:0] head_i,
    input logic [PTR_W-1:0] tail_i,
    input uop_t [DEPTH-1:0] entry_i
);

  localparam int unsigned SPAN_W = OFF_W + 2;

  logic dec_take;
  logic uoc_take;
  ftq_idx_t expect_q;
  int occupancy_q;
  int occupancy_next;
  logic [DELIVER_W-1:0] order_ok;
  logic [DELIVER_W-1:0] packed_ok;
  logic run_valid_q;
  logic run_last_q;
  ftq_idx_t run_idx_q;
  logic [SPAN_W-1:0] run_next_q;
  logic run_valid;
  logic run_last;
  ftq_idx_t run_idx;
  logic [SPAN_W-1:0] run_next;

  function automatic ftq_idx_t ftq_next(ftq_idx_t index);
    return (index == ftq_idx_t'(FTQ_DEPTH - 1)) ? '0 : index + ftq_idx_t'(1);
  endfunction

  function automatic int ones(logic [UOPQ_IN_W-1:0] valid);
    int total;

    total = 0;
    for (int lane = 0; lane < UOPQ_IN_W; lane++) begin
      total += int'(valid[lane]);
    end
    return total;
  endfunction

  function automatic logic [SPAN_W-1:0] parcels(logic fused, logic rvc);
    if (fused) return SPAN_W'(4);
    return rvc ? SPAN_W'(1) : SPAN_W'(2);
  endfunction

  assign dec_take = dec_valid_i;
  assign uoc_take = uoc_valid_i;

  // reference occupancy and admission order
  always_comb begin
    occupancy_next = occupancy_q;
    if (dec_take) occupancy_next += ones(dec_uop_v_i);
    if (uoc_take) occupancy_next += ones(uoc_uop_v_i);
    if (uop_ready_i) occupancy_next -= $countones(uop_valid_i);
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      expect_q <= '0;
      occupancy_q <= 0;
    end else if (flush_i) begin
      expect_q <= ftq_next(flush_idx_i);
      occupancy_q <= 0;
    end else begin
      occupancy_q <= occupancy_next;
      if ((dec_take && dec_block_end_i) || (uoc_take && uoc_block_end_i)) begin
        expect_q <= ftq_next(expect_q);
      end
    end
  end

  // offsets run on without a gap inside a block
  always_comb begin
    run_valid = run_valid_q;
    run_last  = run_last_q;
    run_idx   = run_idx_q;
    run_next  = run_next_q;
    for (int slot = 0; slot < DELIVER_W; slot++) begin
      order_ok[slot]  = 1'b1;
      packed_ok[slot] = (slot == 0) || !uop_valid_i[slot] || uop_valid_i[slot-1];
      if (uop_valid_i[slot]) begin
        if (run_valid && !run_last) begin
          order_ok[slot] = (uop_i[slot].ftq_idx == run_idx) &&
              (SPAN_W'(uop_i[slot].offset) == run_next);
        end else begin
          order_ok[slot] = (uop_i[slot].offset <= OFF_W'(1));
        end
        run_valid = 1'b1;
        run_last  = uop_i[slot].last;
        run_idx   = uop_i[slot].ftq_idx;
        run_next  = SPAN_W'(uop_i[slot].offset) + parcels(uop_i[slot].fused, uop_i[slot].rvc);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || flush_i) begin
      run_valid_q <= 1'b0;
      run_last_q  <= 1'b0;
      run_idx_q   <= '0;
      run_next_q  <= '0;
    end else if (uop_ready_i) begin
      run_valid_q <= run_valid;
      run_last_q  <= run_last;
      run_idx_q   <= run_idx;
      run_next_q  <= run_next;
    end
  end

  // a block is written from one input only
  logic dec_open_q;
  logic uoc_open_q;

  always_ff @(posedge clk_i) begin
    if (rst_i || flush_i) begin
      dec_open_q <= 1'b0;
      uoc_open_q <= 1'b0;
    end else begin
      if (dec_take) dec_open_q <= !dec_block_end_i;
      if (uoc_take) uoc_open_q <= !uoc_block_end_i;
    end
  end

  // a fault micro-op is the last one admitted until a flushing redirect
  logic [UOPQ_IN_W-1:0] dec_fault;
  logic [UOPQ_IN_W-1:0] uoc_fault;
  logic [UOPQ_IN_W-1:0] dec_after_fault;
  logic [UOPQ_IN_W-1:0] uoc_after_fault;
  logic take_fault;
  logic fault_open_q;

  always_comb begin
    logic dec_seen;
    logic uoc_seen;

    dec_seen = 1'b0;
    uoc_seen = 1'b0;
    for (int lane = 0; lane < UOPQ_IN_W; lane++) begin
      dec_fault[lane] = dec_uop_v_i[lane] && dec_uop_i[lane].fault;
      uoc_fault[lane] = uoc_uop_v_i[lane] && uoc_uop_i[lane].fault;
      dec_after_fault[lane] = dec_seen && dec_uop_v_i[lane];
      uoc_after_fault[lane] = uoc_seen && uoc_uop_v_i[lane];
      dec_seen = dec_seen || dec_fault[lane];
      uoc_seen = uoc_seen || uoc_fault[lane];
    end
  end

  assign take_fault = (dec_take && dec_fault != '0) || (uoc_take && uoc_fault != '0);

  always_ff @(posedge clk_i) begin
    if (rst_i || flush_i) begin
      fault_open_q <= 1'b0;
    end else if (take_fault) begin
      fault_open_q <= 1'b1;
    end
  end

  // one written micro-op is followed to its slot
`ifdef FORMAL
  // the formal testbench drives instruction bit 0 alone, so only that bit is compared
  typedef logic tag_t;

  function automatic tag_t tag_of(uop_t uop);
    return uop.instr[0];
  endfunction
`else
  typedef uop_t tag_t;

  function automatic tag_t tag_of(uop_t uop);
    return uop;
  endfunction
`endif

  logic [UOPQ_IN_W-1:0] take_v;
  uop_t [UOPQ_IN_W-1:0] take_uop;
  logic [UOPQ_IN_W-1:0] candidate;
  logic [$clog2(UOPQ_IN_W)-1:0] pick_lane;
  logic watch_start;
  logic watch_q;
  int watch_pos_q;
  tag_t watch_tag_q;
  tag_t [DEPTH-1:0] stored_tag;
  tag_t [DELIVER_W-1:0] shown_tag;
  int delivered;
  logic watch_shown;
  logic watch_in_place;
  logic watch_stored;
  logic ring_ok;

  function automatic int ring(int position);
    return (position >= int'(DEPTH)) ? position - int'(DEPTH) : position;
  endfunction

  assign take_v = dec_take ? dec_uop_v_i : (uoc_take ? uoc_uop_v_i : '0);
  assign take_uop = dec_take ? dec_uop_i : uoc_uop_i;
  assign delivered = uop_ready_i ? $countones(uop_valid_i) : 0;

  // the first written micro-op with instruction bit 0 set is followed, so a solver picks it through its data
  always_comb begin
    pick_lane = '0;
    for (int lane = UOPQ_IN_W - 1; lane >= 0; lane--) begin
      candidate[lane] = take_v[lane] && take_uop[lane].instr[0];
      if (candidate[lane]) pick_lane = lane[$clog2(UOPQ_IN_W)-1:0];
    end
  end

  assign watch_start = !watch_q && !flush_i && candidate != '0;
  assign watch_shown = watch_q && watch_pos_q < int'(DELIVER_W);
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_stored
    assign stored_tag[entry] = tag_of(entry_i[entry]);
  end

  for (genvar slot = 0; slot < DELIVER_W; slot++) begin : g_shown
    assign shown_tag[slot] = tag_of(uop_i[slot]);
  end

  assign watch_in_place = !flush_i && uop_valid_i[watch_pos_q[$clog2(DELIVER_W)-1:0]]
      && shown_tag[watch_pos_q[$clog2(DELIVER_W)-1:0]] == watch_tag_q;
  assign watch_stored = watch_pos_q < int'(count_i)
      && stored_tag[ring(int'(head_i) + watch_pos_q)] == watch_tag_q;
  assign ring_ok = int'(head_i) < int'(DEPTH) && tail_i == PTR_W'(ring(int'(head_i) + int'(count_i)));

  always_ff @(posedge clk_i) begin
    if (rst_i || flush_i) begin
      watch_q <= 1'b0;
      watch_pos_q <= 0;
    end else if (watch_start) begin
      watch_q <= 1'b1;
      watch_pos_q <= occupancy_q - delivered + int'(pick_lane);
    end else if (watch_q) begin
      watch_q <= watch_pos_q >= delivered;
      watch_pos_q <= watch_pos_q - delivered;
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_start) watch_tag_q <= tag_of(take_uop[pick_lane]);
  end

  // credit rule of each producer
  logic dec_expected;
  logic uoc_expected;
  logic dec_covered;
  logic uoc_covered;
  logic write_open;
  logic write_quiet;
  logic one_input;
  logic no_overflow;
  logic [IN_COUNT_W-1:0] free_ref;

  assign dec_expected = !dec_valid_i || dec_ftq_idx_i == expect_i;
  assign uoc_expected = !uoc_valid_i || uoc_ftq_idx_i == expect_i;
  assign dec_covered = !dec_valid_i || ones(dec_uop_v_i) <= int'(free_i);
  assign uoc_covered = !uoc_valid_i || ones(uoc_uop_v_i) <= int'(free_i);
  assign write_open = !(dec_valid_i || uoc_valid_i) || open_i;
  assign write_quiet = !(rst_i || flush_i) || !(dec_valid_i || uoc_valid_i);
  assign one_input = !(dec_valid_i && uoc_valid_i);
  assign no_overflow = occupancy_q + ones(take_v) <= int'(DEPTH);
  assign free_ref = (int'(DEPTH) - int'(count_i) > int'(UOPQ_IN_W)) ?
      IN_COUNT_W'(UOPQ_IN_W) : IN_COUNT_W'(int'(DEPTH) - int'(count_i));

  // presented slots and the queue full event, from the count and the credit
  logic [DELIVER_W-1:0] valid_ref;
  logic full_ref;

  for (genvar slot = 0; slot < DELIVER_W; slot++) begin : g_valid_ref
    assign valid_ref[slot] = !flush_i && int'(count_i) > slot;
  end

  assign full_ref = open_i && !flush_i &&
      ((dec_held_i && dec_ftq_idx_i == expect_i && ones(dec_uop_v_i) > int'(free_i)) ||
       (uoc_held_i && uoc_ftq_idx_i == expect_i && ones(uoc_uop_v_i) > int'(free_i)));

`ifdef FORMAL
  // the solver starts from an arbitrary state, so the first cycle is held in reset
  // verilator lint_off PROCASSINIT
  logic first_cycle = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) first_cycle <= 1'b0;

  assume property (@(posedge clk_i) !first_cycle || rst_i);

  // producers pack their lanes from lane 0 and follow the credit rule
  assume property (@(posedge clk_i) rst_i || !dec_valid_i || (dec_uop_v_i & (dec_uop_v_i + 1'b1)) == '0);
  assume property (@(posedge clk_i) rst_i || !uoc_valid_i || (uoc_uop_v_i & (uoc_uop_v_i + 1'b1)) == '0);
  assume property (@(posedge clk_i) rst_i || !dec_held_i || (dec_uop_v_i & (dec_uop_v_i + 1'b1)) == '0);
  assume property (@(posedge clk_i) rst_i || !uoc_held_i || (uoc_uop_v_i & (uoc_uop_v_i + 1'b1)) == '0);
  assume property (@(posedge clk_i) dec_expected && uoc_expected);
  assume property (@(posedge clk_i) dec_covered && uoc_covered);
  assume property (@(posedge clk_i) write_open);
  assume property (@(posedge clk_i) write_quiet);
  assume property (@(posedge clk_i) one_input);

  // single-expression forms of the proof properties
  assert property (@(posedge clk_i) rst_i || no_overflow);
  assert property (@(posedge clk_i) rst_i || count_i <= COUNT_W'(DEPTH));
  assert property (@(posedge clk_i) rst_i || occupancy_q == int'(count_i));
  assert property (@(posedge clk_i) rst_i || !dec_take || dec_ftq_idx_i == expect_q);
  assert property (@(posedge clk_i) rst_i || !uoc_take || uoc_ftq_idx_i == expect_q);
  assert property (@(posedge clk_i) rst_i || &packed_ok);
  assert property (@(posedge clk_i) rst_i || !flush_i || uop_valid_i == '0);
  assert property (@(posedge clk_i) rst_i || !watch_shown || flush_i || watch_in_place);
  assert property (@(posedge clk_i) rst_i || !fault_open_q || !(dec_take || uoc_take));

  // invariants that close the induction
  assert property (@(posedge clk_i) rst_i || ring_ok);
  assert property (@(posedge clk_i) rst_i || expect_i == expect_q);
  assert property (@(posedge clk_i) rst_i || free_i == free_ref);
  assert property (@(posedge clk_i) rst_i || !watch_q || watch_stored);
  assert property (@(posedge clk_i) rst_i || fault_open_q == !open_i);
  assert property (@(posedge clk_i) rst_i || uop_valid_i == valid_ref);
  assert property (@(posedge clk_i) rst_i || ev_full_i == full_ref);
`else
  // credit rule, one property each
  a_write_expected :
  assert property (@(posedge clk_i) disable iff (rst_i) dec_expected && uoc_expected)
  else $error("nfe_uopq: write of block %0d, expected %0d", dec_valid_i ? dec_ftq_idx_i : uoc_ftq_idx_i, expect_i);
  a_write_covered :
  assert property (@(posedge clk_i) disable iff (rst_i) dec_covered && uoc_covered)
  else $error("nfe_uopq: write of more micro-ops than the free count %0d", free_i);
  a_write_open :
  assert property (@(posedge clk_i) disable iff (rst_i) write_open)
  else $error("nfe_uopq: write while closed after a fault");
  a_write_quiet :
  assert property (@(posedge clk_i) write_quiet)
  else $error("nfe_uopq: write in reset or under a flushing redirect");
  a_one_input :
  assert property (@(posedge clk_i) disable iff (rst_i) one_input)
  else $error("nfe_uopq: both inputs write block %0d", expect_i);
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (rst_i) no_overflow);

  // a write comes from a held group, and the credit follows the count
  assert property (@(posedge clk_i) disable iff (rst_i) dec_valid_i |-> dec_held_i);
  assert property (@(posedge clk_i) disable iff (rst_i) uoc_valid_i |-> uoc_held_i);
  a_free_matches :
  assert property (@(posedge clk_i) disable iff (rst_i) free_i == free_ref);

  // queue never overflows and matches the reference count
  assert property (@(posedge clk_i) disable iff (rst_i) count_i <= COUNT_W'(DEPTH));
  assert property (@(posedge clk_i) disable iff (rst_i) occupancy_q == int'(count_i));

  // blocks admitted in FTQ order, each from one input
  assert property (@(posedge clk_i) disable iff (rst_i) dec_take |-> dec_ftq_idx_i == expect_q);
  assert property (@(posedge clk_i) disable iff (rst_i) uoc_take |-> uoc_ftq_idx_i == expect_q);
  a_dec_block_one_input :
  assert property (@(posedge clk_i) disable iff (rst_i) dec_take |-> !uoc_open_q);
  a_uoc_block_one_input :
  assert property (@(posedge clk_i) disable iff (rst_i) uoc_take |-> !dec_open_q);

  // lanes packed from lane 0
  a_dec_lanes_packed :
  assert property (@(posedge clk_i) disable iff (rst_i) dec_valid_i |-> (dec_uop_v_i & (dec_uop_v_i + 1'b1)) == '0);
  a_uoc_lanes_packed :
  assert property (@(posedge clk_i) disable iff (rst_i) uoc_valid_i |-> (uoc_uop_v_i & (uoc_uop_v_i + 1'b1)) == '0);

  // a fault micro-op is the last correct-path micro-op until a flushing redirect
  a_fault_ends_stream :
  assert property (@(posedge clk_i) disable iff (rst_i) fault_open_q |-> !(dec_take || uoc_take));
  a_fault_closes :
  assert property (@(posedge clk_i) disable iff (rst_i) fault_open_q == !open_i);
  a_dec_fault_last_lane :
  assert property (@(posedge clk_i) disable iff (rst_i) dec_take |-> dec_after_fault == '0);
  a_uoc_fault_last_lane :
  assert property (@(posedge clk_i) disable iff (rst_i) uoc_take |-> uoc_after_fault == '0);
  a_dec_fault_ends_block :
  assert property (@(posedge clk_i) disable iff (rst_i) dec_take && dec_fault != '0 |-> dec_block_end_i);
  a_uoc_fault_ends_block :
  assert property (@(posedge clk_i) disable iff (rst_i) uoc_take && uoc_fault != '0 |-> uoc_block_end_i);

  // nothing presented in reset or in the cycle after it
  logic reset_q;

  always_ff @(posedge clk_i) reset_q <= rst_i;

  a_quiet_in_reset :
  assert property (@(posedge clk_i) rst_i || reset_q |-> uop_valid_i == '0)
  else $error("nfe_uopq: slots %b presented in reset or in the cycle after it", uop_valid_i);

  // presentation
  a_valid_matches_count :
  assert property (@(posedge clk_i) disable iff (rst_i) uop_valid_i == valid_ref)
  else $error("nfe_uopq: slots %b presented with %0d micro-ops queued", uop_valid_i, count_i);
  assert property (@(posedge clk_i) disable iff (rst_i) &packed_ok);
  assert property (@(posedge clk_i) disable iff (rst_i) flush_i |-> uop_valid_i == '0);
  assert property (@(posedge clk_i) disable iff (rst_i) &order_ok)
  else $error("delivered offsets not contiguous, slots %b ok %b", uop_valid_i, order_ok);

  for (genvar slot = 0; slot < DELIVER_W; slot++) begin : g_known
    assert property (@(posedge clk_i) disable iff (rst_i) uop_valid_i[slot] |-> !$isunknown(
        uop_i[slot]
    ));
  end

  // queue full event
  a_full_event :
  assert property (@(posedge clk_i) disable iff (rst_i) ev_full_i == full_ref)
  else $error("nfe_uopq: queue full event %b, expected %b", ev_full_i, full_ref);

  // a followed micro-op reaches its slot unchanged, after every older one
  a_followed_in_place :
  assert property (@(posedge clk_i) disable iff (rst_i) watch_shown && !flush_i |-> watch_in_place);
  a_followed_stored :
  assert property (@(posedge clk_i) disable iff (rst_i) watch_q |-> watch_stored);
  a_ring_matches_count :
  assert property (@(posedge clk_i) disable iff (rst_i) ring_ok);
  a_expect_matches :
  assert property (@(posedge clk_i) disable iff (rst_i) expect_i == expect_q);
`endif

endmodule

bind nfe_uopq nfe_uopq_chk #(
    .FTQ_DEPTH (FTQ_DEPTH),
    .DEPTH     (DEPTH),
    .COUNT_W   (COUNT_W),
    .PTR_W     (PTR_W),
    .IN_COUNT_W(IN_COUNT_W)
) u_uopq_chk (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .flush_i(flush_all),
    .flush_idx_i(redirect.ftq_idx),
    .dec_held_i(dec.held),
    .dec_valid_i(dec.valid),
    .dec_uop_v_i(dec.uop_v),
    .dec_ftq_idx_i(dec.ftq_idx),
    .dec_block_end_i(dec.block_end),
    .dec_uop_i(dec.uop),
    .uoc_held_i(uoc.held),
    .uoc_valid_i(uoc.valid),
    .uoc_uop_v_i(uoc.uop_v),
    .uoc_ftq_idx_i(uoc.ftq_idx),
    .uoc_block_end_i(uoc.block_end),
    .uoc_uop_i(uoc.uop),
    .expect_i(expect_q),
    .free_i(free_q),
    .open_i(open_q),
    .uop_valid_i(uop_valid_o),
    .uop_i(uop_o),
    .uop_ready_i(uop_ready_i),
    .ev_full_i(ev_full_o),
    .count_i(count_q),
    .head_i(head_q),
    .tail_i(tail_q),
    .entry_i(entry_q)
);
