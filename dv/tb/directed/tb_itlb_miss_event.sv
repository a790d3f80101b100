module tb_itlb_miss_event;
  import nfe_pkg::*;

  localparam int unsigned WALK_LATENCY = 6;

  logic clk_i = 1'b0;
  logic rst_i = 1'b1;
  logic ev_miss;
  int unsigned errors = 0;
  int unsigned walk_cycles = 0;

  nfe_csr_if csr ();
  nfe_redirect_if redirect ();
  nfe_itlb_if fetch_port ();
  nfe_itlb_if prefetch_port ();
  nfe_l2tlb_if l2tlb ();

  nfe_itlb dut (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .csr(csr.unit),
      .redirect(redirect.unit),
      .fetch_port(fetch_port.itlb),
      .prefetch_port(prefetch_port.itlb),
      .l2tlb(l2tlb.itlb),
      .ev_miss_o(ev_miss)
  );

  always #5 clk_i = ~clk_i;

  // l2 tlb answers a fixed time after the request
  int unsigned wait_count;
  logic pending;

  assign l2tlb.req_ready = 1'b1;
  assign l2tlb.resp_valid = pending && (wait_count == WALK_LATENCY);
  assign l2tlb.resp_ppn = 28'h80123;
  assign l2tlb.resp_level = 2'd0;
  assign l2tlb.resp_perm = 8'h48;
  assign l2tlb.resp_page_fault = 1'b0;
  assign l2tlb.resp_access_fault = 1'b0;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      pending <= 1'b0;
      wait_count <= 0;
    end else if (l2tlb.req_valid) begin
      pending <= 1'b1;
      wait_count <= 0;
    end else if (l2tlb.resp_valid) begin
      pending <= 1'b0;
    end else if (pending) begin
      wait_count <= wait_count + 1;
    end
  end

  // a redirect during a walk leaves no fetch waiting for it
  logic stale;

  always_ff @(posedge clk_i) begin
    if (rst_i || l2tlb.resp_valid) stale <= 1'b0;
    else if (redirect.valid && (l2tlb.req_valid || pending)) stale <= 1'b1;
  end

  // the event is high exactly while a demand fetch waits for its walk
  always @(negedge clk_i) begin
    if (!rst_i) begin
      if (ev_miss !== ((l2tlb.req_valid || pending) && !stale)) begin
        errors++;
        $display("FAIL ev_miss_o is %b with req_valid %b, walk %s%s", ev_miss, l2tlb.req_valid,
                 pending ? "outstanding" : "idle", stale ? ", stale" : "");
      end
      if (ev_miss) walk_cycles++;
    end
  end

  task automatic step(int unsigned cycles);
    repeat (cycles) @(posedge clk_i);
    #1;
  endtask

  initial begin
    csr.enable = 1'b1;
    csr.boot_addr = '0;
    csr.satp = {SATP_SV39, 16'h0005, 44'h0};
    csr.priv = PRIV_S;
    csr.pmpcfg = '0;
    csr.pmpaddr = '0;
    redirect.valid = 1'b0;
    redirect.cause = CAUSE_MISPREDICT;
    redirect.ftq_idx = '0;
    redirect.offset = '0;
    redirect.target = '0;
    redirect.target_wide = 1'b0;
    redirect.target_high = '0;
    redirect.flush_all = 1'b0;
    redirect.inclusive = 1'b0;
    redirect.kind = BR_NONE;
    redirect.taken = 1'b0;
    redirect.rvc = 1'b0;
    redirect.br_target = '0;
    redirect.sfence_vaddr = '0;
    redirect.sfence_asid = '0;
    redirect.sfence_rs1_zero = 1'b0;
    redirect.sfence_rs2_zero = 1'b0;
    redirect.halted = 1'b0;
    fetch_port.req = 1'b0;
    fetch_port.vaddr = '0;
    prefetch_port.req = 1'b0;
    prefetch_port.vaddr = '0;

    step(3);
    rst_i = 1'b0;

    // idle after reset
    step(5);

    // miss, walk, then hit
    fetch_port.req   = 1'b1;
    fetch_port.vaddr = 41'h0_4000_2040;
    step(1);
    for (int cycle = 0; cycle < 50 && !fetch_port.hit; cycle++) step(1);
    if (!fetch_port.hit) begin
      errors++;
      $display("FAIL no hit after the walk");
    end
    fetch_port.req = 1'b0;
    step(5);
    if (walk_cycles < WALK_LATENCY) begin
      errors++;
      $display("FAIL ev_miss_o high for %0d cycles of a walk of at least %0d", walk_cycles,
               WALK_LATENCY);
    end

    // a miss abandoned by a redirect stops counting
    fetch_port.req   = 1'b1;
    fetch_port.vaddr = 41'h0_4000_7000;
    step(3);
    fetch_port.req = 1'b0;
    redirect.valid = 1'b1;
    step(1);
    redirect.valid = 1'b0;
    step(2 * WALK_LATENCY);

    if (errors == 0) $display("PASS tb_itlb_miss_event: %0d walk cycles", walk_cycles);
    else $display("FAIL tb_itlb_miss_event: %0d errors", errors);
    $finish;
  end

endmodule
