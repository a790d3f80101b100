module nfe_uopq
  import nfe_pkg::*;
#(
    // the build size overrides the package default of the same name
    // verilator lint_off VARHIDDEN
    parameter int unsigned FTQ_DEPTH = nfe_pkg::FTQ_DEPTH,
    // verilator lint_on VARHIDDEN
    // at least UOPQ_IN_W, so that a full write fits and one subtraction wraps every write position
    parameter int unsigned DEPTH = UOPQ_DEPTH
) (
    input logic clk_i,
    input logic rst_i,
    nfe_redirect_if.unit redirect,
    nfe_uop_wr_if.uopq dec,
    nfe_uop_wr_if.uopq uoc,
    output logic [DELIVER_W-1:0] uop_valid_o,
    output uop_t [DELIVER_W-1:0] uop_o,
    input logic uop_ready_i,
    output logic ev_full_o,
    output logic ev_bubble_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned IN_COUNT_W = $clog2(UOPQ_IN_W + 1);
  localparam int unsigned SUM_W = PTR_W + 1;

  uop_t [DEPTH-1:0] entry_q;
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] tail_q;
  logic [COUNT_W-1:0] count_q;
  ftq_idx_t expect_q;
  logic stopped_q;

  logic flush_all;
  logic [COUNT_W-1:0] space;
  logic [IN_COUNT_W-1:0] dec_count;
  logic [IN_COUNT_W-1:0] uoc_count;
  logic dec_match;
  logic uoc_match;
  logic dec_take;
  logic uoc_take;
  logic write;
  logic [UOPQ_IN_W-1:0] write_v;
  uop_t [UOPQ_IN_W-1:0] write_uop;
  logic write_end;
  logic write_fault;
  logic [IN_COUNT_W-1:0] write_count;
  logic [COUNT_W-1:0] shown;
  logic [COUNT_W-1:0] read_count;

  function automatic logic [PTR_W-1:0] wrap(logic [SUM_W-1:0] position);
    return (position >= SUM_W'(DEPTH)) ? PTR_W'(position - SUM_W'(DEPTH)) : PTR_W'(position);
  endfunction

  function automatic ftq_idx_t ftq_next(ftq_idx_t index);
    return (index == ftq_idx_t'(FTQ_DEPTH - 1)) ? '0 : index + ftq_idx_t'(1);
  endfunction

  function automatic logic [IN_COUNT_W-1:0] count_of(logic [UOPQ_IN_W-1:0] valid);
    logic [IN_COUNT_W-1:0] total;

    total = '0;
    for (int lane = 0; lane < UOPQ_IN_W; lane++) begin
      total = total + IN_COUNT_W'(valid[lane]);
    end
    return total;
  endfunction

  assign flush_all = redirect.valid && redirect.flush_all;
  assign space = COUNT_W'(DEPTH) - count_q;

  // admission in FTQ order
  assign dec_count = count_of(dec.uop_v);
  assign uoc_count = count_of(uoc.uop_v);
  assign dec_match = (dec.ftq_idx == expect_q);
  assign uoc_match = (uoc.ftq_idx == expect_q) && !(dec.valid && dec_match);

  assign dec.ready = !flush_all && !stopped_q && dec_match && (COUNT_W'(dec_count) <= space);
  assign uoc.ready = !flush_all && !stopped_q && uoc_match && (COUNT_W'(uoc_count) <= space);
  assign dec_take = dec.valid && dec.ready;
  assign uoc_take = uoc.valid && uoc.ready;
  assign write = dec_take || uoc_take;

  assign write_v = dec_take ? dec.uop_v : uoc.uop_v;
  assign write_uop = dec_take ? dec.uop : uoc.uop;
  assign write_end = dec_take ? dec.block_end : uoc.block_end;
  assign write_count = write ? (dec_take ? dec_count : uoc_count) : '0;

  always_comb begin
    write_fault = 1'b0;
    for (int lane = 0; lane < UOPQ_IN_W; lane++) begin
      write_fault = write_fault || (write_v[lane] && write_uop[lane].fault);
    end
  end

  // a fault micro-op ends the stream until a flushing redirect. Only the decoder sees an illegal
  // instruction, so a younger micro-op cache hit would otherwise stream in behind it, also after a
  // predecode correction of its block.
  always_ff @(posedge clk_i) begin
    if (rst_i || flush_all) begin
      stopped_q <= 1'b0;
    end else if (write && write_fault) begin
      stopped_q <= 1'b1;
    end
  end

  // presentation
  assign shown = (count_q > COUNT_W'(DELIVER_W)) ? COUNT_W'(DELIVER_W) : count_q;
  assign read_count = uop_ready_i ? shown : '0;

  for (genvar slot = 0; slot < DELIVER_W; slot++) begin : g_out
    assign uop_valid_o[slot] = !flush_all && (count_q > COUNT_W'(slot));
    assign uop_o[slot] = entry_q[wrap(SUM_W'(head_q)+SUM_W'(slot))];
  end

  assign ev_full_o = !stopped_q && ((dec.valid && dec_match && !dec.ready && !flush_all) ||
      (uoc.valid && uoc_match && !uoc.ready && !flush_all));
  assign ev_bubble_o = uop_ready_i && !uop_valid_o[0];

  // storage, one enable per entry so that it stays in flops
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      for (int lane = 0; lane < UOPQ_IN_W; lane++) begin
        if (write && write_v[lane] && wrap(SUM_W'(tail_q) + SUM_W'(lane)) == PTR_W'(entry)) begin
          entry_q[entry] <= write_uop[lane];
        end
      end
    end
  end

  // pointers
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      head_q   <= '0;
      tail_q   <= '0;
      count_q  <= '0;
      expect_q <= '0;
    end else if (flush_all) begin
      head_q   <= '0;
      tail_q   <= '0;
      count_q  <= '0;
      expect_q <= ftq_next(redirect.ftq_idx);
    end else begin
      head_q  <= wrap(SUM_W'(head_q) + SUM_W'(read_count));
      tail_q  <= wrap(SUM_W'(tail_q) + SUM_W'(write_count));
      count_q <= count_q - read_count + COUNT_W'(write_count);
      if (write && write_end) begin
        expect_q <= ftq_next(expect_q);
      end
    end
  end

endmodule
