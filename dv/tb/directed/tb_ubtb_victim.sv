module tb_ubtb_victim;
  import nfe_pkg::*;

  localparam int unsigned IDX_W = $clog2(UBTB_ENTRIES);

  logic clk_i = 1'b0;
  logic rst_i = 1'b1;
  int unsigned errors = 0;

  vaddr_t lookup_start;
  logic lookup_used;
  logic hit;
  logic [IDX_W-1:0] hit_idx;
  logic [OFF_W-1:0] end_off;
  logic taken;
  vaddr_t target;
  logic wr;
  logic wr_hit;
  logic [IDX_W-1:0] wr_hit_idx;
  vaddr_t wr_start;
  logic [OFF_W-1:0] wr_end_off;

  nfe_ubtb dut (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .lookup_start_i(lookup_start),
      .lookup_used_i(lookup_used),
      .hit_o(hit),
      .hit_idx_o(hit_idx),
      .end_off_o(end_off),
      .taken_o(taken),
      .target_o(target),
      .hist_cnt_o(),
      .hist_taken_o(),
      .wr_i(wr),
      .wr_hit_i(wr_hit),
      .wr_hit_idx_i(wr_hit_idx),
      .wr_start_i(wr_start),
      .wr_end_off_i(wr_end_off),
      .wr_taken_i(1'b1),
      .wr_target_i(wr_start + vaddr_t'(64)),
      .wr_hist_cnt_i('0),
      .wr_hist_taken_i(1'b0)
  );

  always #5 clk_i = ~clk_i;

  function automatic vaddr_t block(int unsigned n);
    return vaddr_t'(64'h8000_0000 + 64'(n) * 32);
  endfunction

  task automatic step();
    @(posedge clk_i);
    #1;
  endtask

  // look up a block and use the answer, checking the hit unless told not to
  task automatic touch(int unsigned n, logic expect_hit, string what, bit check = 1'b1);
    lookup_start = block(n);
    lookup_used  = 1'b1;
    #1;
    if (check && hit !== expect_hit) begin
      errors++;
      $display("FAIL %s: block %0d hit %b, expected %b", what, n, hit, expect_hit);
    end
    if (check && hit && (end_off !== OFF_W'(n) || !taken || target !== block(
            n
        ) + vaddr_t'(64))) begin
      errors++;
      $display("FAIL %s: block %0d reads end %0d taken %b target %h", what, n, end_off, taken,
               target);
    end
    step();
    lookup_used = 1'b0;
  endtask

  // write a block that missed
  task automatic install(int unsigned n);
    lookup_start = block(n);
    #1;
    wr = 1'b1;
    wr_hit = hit;
    wr_hit_idx = hit_idx;
    wr_start = block(n);
    wr_end_off = OFF_W'(n);
    step();
    wr = 1'b0;
  endtask

  initial begin
    lookup_start = '0;
    lookup_used = 1'b0;
    wr = 1'b0;
    wr_hit = 1'b0;
    wr_hit_idx = '0;
    wr_start = '0;
    wr_end_off = '0;
    repeat (3) step();
    rst_i = 1'b0;
    step();

    // fill every entry
    for (int unsigned n = 0; n < UBTB_ENTRIES; n++) install(n);
    for (int unsigned n = 0; n < UBTB_ENTRIES; n++) touch(n, 1'b1, "after fill");

    // the entry used last is never the next victim
    for (int unsigned n = 0; n < UBTB_ENTRIES; n++) begin
      touch(n, 1'b1, "before replacement", 1'b0);
      if (!hit) continue;
      install(UBTB_ENTRIES + n);
      touch(n, 1'b1, "used last, then one replacement");
      touch(UBTB_ENTRIES + n, 1'b1, "just installed");
    end

    if (errors == 0) $display("PASS tb_ubtb_victim");
    else $display("FAIL tb_ubtb_victim: %0d errors", errors);
    $finish;
  end

endmodule
