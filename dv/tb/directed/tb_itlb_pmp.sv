module tb_itlb_pmp;
  import nfe_pkg::*;

  logic clk_i = 1'b0;
  logic rst_i = 1'b1;
  logic ev_miss;
  int unsigned errors = 0;
  int unsigned checks = 0;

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

  // bare translation only, so the walker never answers
  assign l2tlb.req_ready = 1'b1;
  assign l2tlb.resp_valid = 1'b0;
  assign l2tlb.resp_ppn = '0;
  assign l2tlb.resp_level = '0;
  assign l2tlb.resp_perm = '0;
  assign l2tlb.resp_page_fault = 1'b0;
  assign l2tlb.resp_access_fault = 1'b0;

  localparam logic [7:0] OFF = 8'h00;
  localparam logic [7:0] TOR_X = 8'h0c;
  localparam logic [7:0] NAPOT_X = 8'h1c;
  localparam logic [7:0] NAPOT_R = 8'h19;
  localparam logic [7:0] NA4_X = 8'h14;
  localparam logic [7:0] LOCK = 8'h80;

  task automatic step(int unsigned cycles);
    repeat (cycles) @(posedge clk_i);
    #1;
  endtask

  task automatic clear();
    csr.pmpcfg  = '0;
    csr.pmpaddr = '0;
  endtask

  // napot region of 2^size bytes, size at least 12
  function automatic logic [PMP_ADDR_W-1:0] napot(longint unsigned base, int unsigned size);
    return PMP_ADDR_W'((base >> 2) | ((64'h1 << (size - 3)) - 1));
  endfunction

  // both ports look up the address; the answer comes one cycle later
  task automatic expect_fetch(string name, logic [1:0] priv, longint unsigned address, bit allow);
    csr.priv = priv;
    step(2);
    fetch_port.req = 1'b1;
    fetch_port.vaddr = vaddr_t'(address);
    prefetch_port.req = 1'b1;
    prefetch_port.vaddr = vaddr_t'(address);
    step(1);
    fetch_port.req = 1'b0;
    prefetch_port.req = 1'b0;
    checks++;
    if (!fetch_port.hit || fetch_port.fault !== !allow ||
        (!allow && fetch_port.cause !== EXC_INSTR_ACCESS_FAULT) ||
        prefetch_port.fault !== !allow || fetch_port.ppn !== address[PA_W-1:12]) begin
      errors++;
      $display("FAIL %s: priv %0d address %h expected %s, fetch fault %b cause %0d, prefetch fault %b",
               name, priv, address, allow ? "allow" : "deny", fetch_port.fault, fetch_port.cause,
               prefetch_port.fault);
    end
  endtask

  initial begin
    csr.enable = 1'b1;
    csr.boot_addr = '0;
    csr.satp = '0;
    csr.priv = PRIV_M;
    clear();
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
    step(2);

    // no entry matches: m passes, s and u fail
    expect_fetch("no entry", PRIV_M, 64'h8000_0000, 1);
    expect_fetch("no entry", PRIV_S, 64'h8000_0000, 0);
    expect_fetch("no entry", PRIV_U, 64'h8000_0000, 0);

    // napot of one page
    csr.pmpcfg[3]  = NAPOT_X;
    csr.pmpaddr[3] = napot(64'h8000_2000, 12);
    expect_fetch("napot page", PRIV_S, 64'h8000_2ffe, 1);
    expect_fetch("napot page below", PRIV_S, 64'h8000_1ffe, 0);
    expect_fetch("napot page above", PRIV_U, 64'h8000_3000, 0);

    // napot of 64 KiB
    clear();
    csr.pmpcfg[0]  = NAPOT_X;
    csr.pmpaddr[0] = napot(64'h8001_0000, 16);
    expect_fetch("napot 64k first", PRIV_U, 64'h8001_0000, 1);
    expect_fetch("napot 64k last", PRIV_U, 64'h8001_f000, 1);
    expect_fetch("napot 64k after", PRIV_U, 64'h8002_0000, 0);

    // tor from the previous address, whatever that entry's mode; bits under the granule read as zero
    clear();
    csr.pmpaddr[4] = PMP_ADDR_W'(64'h8001_0000 >> 2);
    csr.pmpcfg[5]  = TOR_X;
    csr.pmpaddr[5] = PMP_ADDR_W'((64'h8002_0000 >> 2) | 64'h3ff);
    expect_fetch("tor inside", PRIV_S, 64'h8001_8000, 1);
    expect_fetch("tor bottom", PRIV_S, 64'h8001_0000, 1);
    expect_fetch("tor below", PRIV_S, 64'h8000_f000, 0);
    expect_fetch("tor top", PRIV_S, 64'h8002_0000, 0);

    // tor of entry 0 starts at zero
    clear();
    csr.pmpcfg[0]  = TOR_X;
    csr.pmpaddr[0] = PMP_ADDR_W'(64'h0000_4000 >> 2);
    expect_fetch("tor from zero", PRIV_U, 64'h0000_0000, 1);
    expect_fetch("tor from zero top", PRIV_U, 64'h0000_4000, 0);

    // the lowest matching entry wins
    clear();
    csr.pmpcfg[1]  = NAPOT_R;
    csr.pmpaddr[1] = napot(64'h8000_5000, 12);
    csr.pmpcfg[2]  = NAPOT_X;
    csr.pmpaddr[2] = '1;
    expect_fetch("priority denied page", PRIV_S, 64'h8000_5000, 0);
    expect_fetch("priority other page", PRIV_S, 64'h8000_6000, 1);
    expect_fetch("priority m unlocked", PRIV_M, 64'h8000_5000, 1);

    // m mode obeys a locked entry
    csr.pmpcfg[1] = NAPOT_R | LOCK;
    expect_fetch("locked m", PRIV_M, 64'h8000_5000, 0);
    expect_fetch("locked m other page", PRIV_M, 64'h8000_6000, 1);
    csr.pmpcfg[1] = NAPOT_X | LOCK;
    expect_fetch("locked m executable", PRIV_M, 64'h8000_5000, 1);

    // na4 reads as off
    clear();
    csr.pmpcfg[0]  = NA4_X;
    csr.pmpaddr[0] = PMP_ADDR_W'(64'h8000_0000 >> 2);
    expect_fetch("na4 is off", PRIV_S, 64'h8000_0000, 0);
    expect_fetch("na4 is off in m", PRIV_M, 64'h8000_0000, 1);

    // every address
    clear();
    csr.pmpcfg[15]  = NAPOT_X;
    csr.pmpaddr[15] = '1;
    expect_fetch("all of memory", PRIV_U, 64'hff_ffff_f000, 1);
    csr.pmpcfg[15] = OFF;
    expect_fetch("all off", PRIV_U, 64'hff_ffff_f000, 0);

    if (errors == 0) $display("PASS tb_itlb_pmp: %0d checks", checks);
    else $display("FAIL tb_itlb_pmp: %0d errors", errors);
    $finish;
  end

endmodule
