module nfe_uopq
  import nfe_pkg::*;
#(
    // the build size overrides the package default of the same name
    // verilator lint_off VARHIDDEN
    parameter int unsigned FTQ_DEPTH = nfe_pkg::FTQ_DEPTH,
    // verilator lint_on VARHIDDEN
    // a multiple of UOPQ_IN_W of at least two rows, so that a position splits into row and bank
    parameter int unsigned DEPTH = UOPQ_DEPTH
) (
    input logic clk_i,
    input logic rst_i,
    nfe_redirect_if.unit redirect,
    nfe_uopq_wr_if.uopq dec,
    nfe_uopq_wr_if.uopq uoc,
    output logic [DELIVER_W-1:0] uop_valid_o,
    output uop_t [DELIVER_W-1:0] uop_o,
    input logic uop_ready_i,
    output logic ev_full_o,
    output logic ev_bubble_o
);

  localparam int unsigned BANKS = UOPQ_IN_W;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ROWS = DEPTH / BANKS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned IN_COUNT_W = $clog2(UOPQ_IN_W + 1);
  localparam int unsigned SUM_W = PTR_W + 1;

  if (DEPTH % BANKS != 0 || ROWS < 2) begin : g_depth_check
    $error("nfe_uopq: DEPTH %0d must be a multiple of %0d with at least two rows", DEPTH, BANKS);
  end

  uop_t [ROWS-1:0][BANKS-1:0] entry_q;
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] tail_q;
  logic [COUNT_W-1:0] count_q;
  logic [IN_COUNT_W-1:0] free_q;
  ftq_idx_t expect_q;
  logic open_q;
  logic [DELIVER_W-1:0] present_q;
  logic [UOPQ_IN_W-1:0] beyond_q;

  logic flush_all;
  logic [IN_COUNT_W-1:0] dec_count;
  logic [IN_COUNT_W-1:0] uoc_count;
  logic write;
  logic [UOPQ_IN_W-1:0] write_v;
  uop_t [UOPQ_IN_W-1:0] write_uop;
  logic write_end;
  logic write_fault;
  logic [IN_COUNT_W-1:0] write_count;
  logic [COUNT_W-1:0] shown;
  logic [COUNT_W-1:0] read_count;
  logic [COUNT_W-1:0] count_next;
  logic [COUNT_W-1:0] free_next;
  logic open_next;

  function automatic logic [PTR_W-1:0] wrap(logic [SUM_W-1:0] position);
    return (position >= SUM_W'(DEPTH)) ? PTR_W'(position - SUM_W'(DEPTH)) : PTR_W'(position);
  endfunction

  function automatic logic [ROW_W-1:0] row_next(logic [ROW_W-1:0] row);
    return (row == ROW_W'(ROWS - 1)) ? '0 : row + ROW_W'(1);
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

  // credit to the producers
  assign dec.expect_idx = expect_q;
  assign dec.free = free_q;
  assign dec.open = open_q;
  assign uoc.expect_idx = expect_q;
  assign uoc.free = free_q;
  assign uoc.open = open_q;

  // every offered write is taken, the producers decide it by the credit
  assign dec_count = count_of(dec.uop_v);
  assign uoc_count = count_of(uoc.uop_v);
  assign write = dec.valid || uoc.valid;
  assign write_v = dec.valid ? dec.uop_v : (uoc.valid ? uoc.uop_v : '0);
  assign write_uop = dec.valid ? dec.uop : uoc.uop;
  assign write_end = dec.valid ? dec.block_end : uoc.block_end;
  assign write_count = dec.valid ? dec_count : (uoc.valid ? uoc_count : '0);

  always_comb begin
    write_fault = 1'b0;
    for (int lane = 0; lane < UOPQ_IN_W; lane++) begin
      write_fault = write_fault || (write_v[lane] && write_uop[lane].fault);
    end
  end

  // a fault micro-op closes the queue until a flushing redirect. Only the decoder sees an illegal
  // instruction, so a younger micro-op cache hit would otherwise stream in behind it, also after a
  // predecode correction of its block.
  assign open_next = open_q && !(write && write_fault);

  always_ff @(posedge clk_i) begin
    if (rst_i || flush_all) begin
      open_q <= 1'b1;
    end else begin
      open_q <= open_next;
    end
  end

  // storage banked by position modulo the write width
  logic [BANK_W-1:0] tail_bank;
  logic [ROW_W-1:0] tail_row;
  logic [BANK_W-1:0] head_bank;
  logic [ROW_W-1:0] head_row;
  logic [BANKS-1:0] tail_same_row;
  logic [BANKS-1:0] head_same_row;
  logic [BANKS-1:0] bank_we;
  logic [BANKS-1:0][ROW_W-1:0] bank_write_row;
  uop_t [BANKS-1:0] bank_write_uop;
  logic [BANKS-1:0][ROW_W-1:0] bank_read_row;
  uop_t [BANKS-1:0] bank_read_uop;

  assign tail_bank = tail_q[BANK_W-1:0];
  assign tail_row = tail_q[PTR_W-1:BANK_W];
  assign head_bank = head_q[BANK_W-1:0];
  assign head_row = head_q[PTR_W-1:BANK_W];

  // banks at or above the pointer bank share its row, the ones below take the next row
  assign tail_same_row = {BANKS{1'b1}} << tail_bank;
  assign head_same_row = {BANKS{1'b1}} << head_bank;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [BANK_W-1:0] lane;

    assign lane = BANK_W'(bank) - tail_bank;
    assign bank_we[bank] = write_v[lane];
    assign bank_write_uop[bank] = write_uop[lane];
    assign bank_write_row[bank] = tail_same_row[bank] ? tail_row : row_next(tail_row);

    assign bank_read_row[bank] = head_same_row[bank] ? head_row : row_next(head_row);
    assign bank_read_uop[bank] = entry_q[bank_read_row[bank]][bank];
  end

  always_ff @(posedge clk_i) begin
    for (int row = 0; row < ROWS; row++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (bank_we[bank] && bank_write_row[bank] == ROW_W'(row)) begin
          entry_q[row][bank] <= bank_write_uop[bank];
        end
      end
    end
  end

  // presentation
  assign shown = (count_q > COUNT_W'(DELIVER_W)) ? COUNT_W'(DELIVER_W) : count_q;
  assign read_count = uop_ready_i ? shown : '0;

  for (genvar slot = 0; slot < DELIVER_W; slot++) begin : g_out
    assign uop_o[slot] = bank_read_uop[head_bank+BANK_W'(slot)];
  end

  // valids and events
  nfe_uopq_output_gate u_output_gate (
      .rst_i(rst_i),
      .redirect_valid_i(redirect.valid),
      .redirect_flush_all_i(redirect.flush_all),
      .present_i(present_q),
      .uop_ready_i(uop_ready_i),
      .dec_held_i(dec.held),
      .dec_ftq_idx_i(dec.ftq_idx),
      .dec_uop_v_i(dec.uop_v),
      .uoc_held_i(uoc.held),
      .uoc_ftq_idx_i(uoc.ftq_idx),
      .uoc_uop_v_i(uoc.uop_v),
      .expect_i(expect_q),
      .beyond_i(beyond_q),
      .uop_valid_o(uop_valid_o),
      .ev_full_o(ev_full_o),
      .ev_bubble_o(ev_bubble_o)
  );

  // pointers and credit
  assign count_next = count_q - read_count + COUNT_W'(write_count);
  assign free_next  = COUNT_W'(DEPTH) - count_next;

  always_ff @(posedge clk_i) begin
    if (rst_i || flush_all) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      free_q  <= IN_COUNT_W'(UOPQ_IN_W);
    end else begin
      head_q <= wrap(SUM_W'(head_q) + SUM_W'(read_count));
      tail_q <= wrap(SUM_W'(tail_q) + SUM_W'(write_count));
      count_q <= count_next;
      free_q <= (free_next > COUNT_W'(UOPQ_IN_W)) ? IN_COUNT_W'(UOPQ_IN_W) : IN_COUNT_W'(free_next);
    end
  end

  // presented slots and overflow lanes of the next cycle
  // lanes are packed, so a group is not covered exactly when it has a lane at or beyond the free
  // count. beyond_q holds those lanes, none while the queue is closed.
  always_ff @(posedge clk_i) begin
    if (rst_i || flush_all) begin
      present_q <= '0;
      beyond_q  <= '0;
    end else begin
      for (int slot = 0; slot < DELIVER_W; slot++) begin
        present_q[slot] <= count_next > COUNT_W'(slot);
      end
      for (int lane = 0; lane < UOPQ_IN_W; lane++) begin
        beyond_q[lane] <= open_next && (free_next <= COUNT_W'(lane));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      expect_q <= '0;
    end else if (flush_all) begin
      expect_q <= ftq_next(redirect.ftq_idx);
    end else if (write && write_end) begin
      expect_q <= ftq_next(expect_q);
    end
  end

endmodule
