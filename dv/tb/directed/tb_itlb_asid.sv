module tb_itlb_asid;
  import nfe_pkg::*;

  localparam int unsigned WALK_LATENCY = 4;
  localparam int unsigned PAGES = 8;
  localparam int unsigned LIMIT = 200;
  localparam logic [VPN_W-1:0] BASE_VPN = 27'h7ffff10;
  localparam vaddr_t BASE_VADDR = 41'h1ff_fff1_0170;
  localparam logic [ASID_W-1:0] ASID_A = 16'h00f1;
  localparam logic [ASID_W-1:0] ASID_B = 16'h005f;
  localparam logic [43:0] ROOT_A = 44'h0_0000_0080a;
  localparam logic [43:0] ROOT_B = 44'h0_0000_0080b;
  localparam logic [63:0] SATP_A = {SATP_SV39, ASID_A, ROOT_A};
  localparam logic [63:0] SATP_B = {SATP_SV39, ASID_B, ROOT_B};
  // bare mode with the first ASID and the second space's root
  localparam logic [63:0] SATP_BARE_A = {SATP_BARE, ASID_A, ROOT_B};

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

  // two address spaces map the same pages to different frames, and each faults on one page
  typedef struct packed {
    logic fault;
    logic [PPN_W-1:0] ppn;
  } leaf_t;

  function automatic leaf_t leaf(logic [43:0] root, logic [VPN_W-1:0] vpn);
    leaf_t result;
    int unsigned page;
    page   = int'(vpn - BASE_VPN);
    result = '0;
    if (root == ROOT_A && page < PAGES && page != 7) result.ppn = PPN_W'(28'h00a1000 + page);
    else if (root == ROOT_B && page < PAGES && page != 3) result.ppn = PPN_W'(28'h00b2000 + page);
    else result.fault = 1'b1;
    return result;
  endfunction

  function automatic vaddr_t page_vaddr(int unsigned page);
    return BASE_VADDR + vaddr_t'(page * 'h1000);
  endfunction

  // l2 tlb walking the root that satp holds in the acceptance cycle, whatever its mode
  logic hold_ready;
  int unsigned ready_percent;
  logic chance_q;
  logic pending;
  int unsigned wait_count;
  logic [VPN_W-1:0] walk_vpn;
  logic [43:0] walk_root;
  int unsigned requests;
  int unsigned responses;
  int unsigned foreign;
  logic [VPN_W-1:0] last_vpn;
  logic [ASID_W-1:0] last_asid;

  assign l2tlb.req_ready = !hold_ready && chance_q && !pending;

  always @(posedge clk_i) chance_q <= $urandom_range(99) < ready_percent;

  always @(posedge clk_i) begin
    if (rst_i) begin
      pending <= 1'b0;
      wait_count <= 0;
      l2tlb.resp_valid <= 1'b0;
    end else begin
      l2tlb.resp_valid <= 1'b0;
      if (l2tlb.req_valid && l2tlb.req_ready) begin
        pending <= 1'b1;
        wait_count <= 0;
        walk_vpn <= l2tlb.req_vpn;
        walk_root <= csr.satp[43:0];
        requests <= requests + 1;
        if (csr.satp[63:60] != SATP_SV39 || csr.satp[59:44] != l2tlb.req_asid)
          foreign <= foreign + 1;
        last_vpn  <= l2tlb.req_vpn;
        last_asid <= l2tlb.req_asid;
      end else if (pending && wait_count == WALK_LATENCY) begin
        leaf_t found;
        found = leaf(walk_root, walk_vpn);
        pending <= 1'b0;
        responses <= responses + 1;
        l2tlb.resp_valid <= 1'b1;
        l2tlb.resp_ppn <= found.ppn;
        l2tlb.resp_level <= 2'd0;
        l2tlb.resp_perm <= 8'h49;
        l2tlb.resp_page_fault <= found.fault;
        l2tlb.resp_access_fault <= 1'b0;
      end else if (pending) begin
        wait_count <= wait_count + 1;
      end
    end
  end

  // a waiting request keeps its page and ASID
  logic waited_q;
  logic [VPN_W-1:0] waited_vpn_q;
  logic [ASID_W-1:0] waited_asid_q;

  always_ff @(posedge clk_i) begin
    waited_q <= !rst_i && l2tlb.req_valid && !l2tlb.req_ready;
    waited_vpn_q <= l2tlb.req_vpn;
    waited_asid_q <= l2tlb.req_asid;
  end

  always @(negedge clk_i) begin
    if (!rst_i && waited_q && (!l2tlb.req_valid || l2tlb.req_vpn !== waited_vpn_q ||
                               l2tlb.req_asid !== waited_asid_q)) begin
      errors++;
      $display("FAIL waiting request changed: valid %b vpn %h asid %h, was vpn %h asid %h",
               l2tlb.req_valid, l2tlb.req_vpn, l2tlb.req_asid, waited_vpn_q, waited_asid_q);
    end
    if (!rst_i && l2tlb.req_valid && pending) begin
      errors++;
      $display("FAIL request while a walk is outstanding");
    end
  end

  // answers of a settled context must come from its own tables
  logic settled;
  logic looked_settled_q;
  logic [63:0] looked_satp_q;
  logic [VPN_W-1:0] looked_vpn_q;

  always_ff @(posedge clk_i) begin
    looked_settled_q <= settled;
    looked_satp_q <= csr.satp;
    looked_vpn_q <= fetch_port.vaddr[38:12];
  end

  always @(negedge clk_i) begin
    leaf_t want;
    if (!rst_i && fetch_port.req && fetch_port.hit && looked_settled_q &&
        looked_satp_q[63:60] == SATP_SV39) begin
      want = leaf(looked_satp_q[43:0], looked_vpn_q);
      checks++;
      if (fetch_port.fault !== want.fault || (!want.fault && fetch_port.ppn !== want.ppn) ||
          (want.fault && fetch_port.cause !== EXC_INSTR_PAGE_FAULT)) begin
        errors++;
        $display("FAIL asid %h vpn %h: expected %0s ppn %h, got fault %b ppn %h cause %0d",
                 looked_satp_q[59:44], looked_vpn_q, want.fault ? "fault" : "leaf", want.ppn,
                 fetch_port.fault, fetch_port.ppn, fetch_port.cause);
      end
    end
  end

  task automatic step(int unsigned cycles);
    repeat (cycles) @(posedge clk_i);
    #1;
  endtask

  task automatic switch_context(logic [63:0] satp);
    settled  = 1'b0;
    csr.satp = satp;
  endtask

  task automatic pulse_redirect(redirect_cause_e cause);
    redirect.valid = 1'b1;
    redirect.cause = cause;
    step(1);
    redirect.valid = 1'b0;
  endtask

  // context-change redirect, after which the answers are checked
  task automatic settle();
    pulse_redirect(CAUSE_CONTEXT);
    settled = 1'b1;
  endtask

  task automatic fetch(int unsigned page);
    fetch_port.req   = 1'b1;
    fetch_port.vaddr = page_vaddr(page);
  endtask

  task automatic wait_request(string name, logic [ASID_W-1:0] asid);
    int unsigned waited;
    waited = 0;
    while (!l2tlb.req_valid && waited < LIMIT) begin
      step(1);
      waited++;
    end
    if (!l2tlb.req_valid) begin
      errors++;
      $display("FAIL %s: no walk request", name);
    end else if (l2tlb.req_asid !== asid) begin
      errors++;
      $display("FAIL %s: request asid %h, expected %h", name, l2tlb.req_asid, asid);
    end
  endtask

  task automatic wait_response(string name);
    int unsigned waited;
    waited = 0;
    while (!l2tlb.resp_valid && waited < LIMIT) begin
      step(1);
      waited++;
    end
    if (!l2tlb.resp_valid) begin
      errors++;
      $display("FAIL %s: no walk response", name);
    end
  endtask

  // the monitor checks the hit, this only waits for it
  task automatic expect_translation(string name, int unsigned page);
    int unsigned waited;
    fetch(page);
    step(1);
    waited = 0;
    while (!fetch_port.hit && waited < LIMIT) begin
      step(1);
      waited++;
    end
    if (!fetch_port.hit) begin
      errors++;
      $display("FAIL %s: page %0d never translated", name, page);
    end
    step(1);
    fetch_port.req = 1'b0;
  endtask

  // back to the first space, where the page must come from its own tables
  task automatic check_home(string name, int unsigned page);
    fetch_port.req = 1'b0;
    switch_context(SATP_A);
    settle();
    expect_translation(name, page);
  endtask

  int unsigned seen;

  initial begin
    csr.enable = 1'b1;
    csr.boot_addr = '0;
    csr.satp = SATP_A;
    csr.priv = PRIV_S;
    csr.pmpcfg = '0;
    csr.pmpaddr = '0;
    csr.pmpcfg[0] = 8'h1f;
    csr.pmpaddr[0] = '1;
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
    redirect.sfence_rs1_zero = 1'b1;
    redirect.sfence_rs2_zero = 1'b1;
    redirect.halted = 1'b0;
    fetch_port.req = 1'b0;
    fetch_port.vaddr = '0;
    prefetch_port.req = 1'b0;
    prefetch_port.vaddr = '0;
    hold_ready = 1'b1;
    ready_percent = 100;
    settled = 1'b0;
    requests = 0;
    responses = 0;
    foreign = 0;

    step(3);
    rst_i = 1'b0;
    step(2);
    settle();

    // satp changes one cycle after the walk starts, the request waits and is accepted before
    // the redirect
    fetch(0);
    wait_request("change before acceptance", ASID_A);
    switch_context(SATP_B);
    step(3);
    hold_ready = 1'b0;
    wait_response("change before acceptance");
    step(1);
    wait_request("walk again in the new space", ASID_B);
    step(17);
    settle();
    expect_translation("second space", 0);
    check_home("change before acceptance", 0);

    // satp changes in the redirect cycle, the request is accepted then
    hold_ready = 1'b1;
    fetch(1);
    wait_request("change in the redirect cycle", ASID_A);
    step(2);
    switch_context(SATP_B);
    hold_ready = 1'b0;
    pulse_redirect(CAUSE_CONTEXT);
    settled = 1'b1;
    expect_translation("accepted in the redirect cycle", 1);
    check_home("accepted in the redirect cycle", 1);

    // the same, accepted three cycles after the redirect
    hold_ready = 1'b1;
    fetch(2);
    wait_request("change in the redirect cycle", ASID_A);
    step(2);
    switch_context(SATP_B);
    pulse_redirect(CAUSE_CONTEXT);
    settled = 1'b1;
    step(2);
    hold_ready = 1'b0;
    expect_translation("accepted after the redirect", 2);
    check_home("accepted after the redirect", 2);

    // the other space faults on the page, and no fault is kept under the first ASID
    hold_ready = 1'b1;
    fetch(3);
    wait_request("fault of the other space", ASID_A);
    switch_context(SATP_B);
    step(3);
    hold_ready = 1'b0;
    wait_response("fault of the other space");
    switch_context(SATP_A);
    settled = 1'b1;
    expect_translation("fault of the other space", 3);
    settle();

    // satp changes in the cycle after acceptance, so the leaf is kept and hits later
    hold_ready = 1'b1;
    fetch(4);
    wait_request("change after acceptance", ASID_A);
    hold_ready = 1'b0;
    step(1);
    switch_context(SATP_B);
    wait_response("change after acceptance");
    step(1);
    fetch_port.req = 1'b0;
    step(16);
    settle();
    expect_translation("second space after acceptance", 4);
    seen = requests;
    check_home("change after acceptance", 4);
    if (requests != seen) begin
      errors++;
      $display("FAIL change after acceptance: the leaf walked under its own ASID was not kept");
    end

    // bare mode in the acceptance cycle with the request's ASID field
    hold_ready = 1'b1;
    fetch(5);
    wait_request("bare at acceptance", ASID_A);
    switch_context(SATP_BARE_A);
    step(2);
    hold_ready = 1'b0;
    wait_response("bare at acceptance");
    step(1);
    fetch_port.req = 1'b0;
    step(12);
    settle();
    check_home("bare at acceptance", 5);

    // a walk of another space that an sfence.vma also meets, then a fenced walk of its own space
    hold_ready = 1'b1;
    fetch(6);
    wait_request("fenced walk of the other space", ASID_A);
    switch_context(SATP_B);
    step(1);
    pulse_redirect(CAUSE_SFENCE_VMA);
    hold_ready = 1'b0;
    wait_response("fenced walk of the other space");
    fetch_port.req = 1'b0;
    step(8);
    check_home("fenced walk of the other space", 6);
    hold_ready = 1'b1;
    fetch(0);
    wait_request("fenced walk", ASID_A);
    hold_ready = 1'b0;
    step(2);
    pulse_redirect(CAUSE_SFENCE_VMA);
    wait_response("fenced walk");
    seen = requests;
    expect_translation("fenced walk", 0);
    if (requests == seen) begin
      errors++;
      $display("FAIL fenced walk: the fetch did not walk again");
    end

    // random ready, context switches at random points of the walks, and sfence.vma mostly of
    // one page, so that a wrongly kept entry lives long enough to be hit
    ready_percent = 40;
    for (int round = 0; round < 400; round++) begin
      int unsigned page;
      page = $urandom_range(PAGES - 1);
      fetch(page);
      step($urandom_range(12));
      switch_context(($urandom_range(1) == 0) ? SATP_A : SATP_B);
      if ($urandom_range(7) == 0) begin
        step($urandom_range(3));
        redirect.sfence_rs1_zero = $urandom_range(3) == 0;
        redirect.sfence_vaddr = pc_of(page_vaddr($urandom_range(PAGES - 1)));
        pulse_redirect(CAUSE_SFENCE_VMA);
      end
      if ($urandom_range(3) == 0) begin
        pulse_redirect(CAUSE_CONTEXT);
        settled = 1'b1;
      end else begin
        step($urandom_range(20));
        settle();
      end
      expect_translation("random", page);
    end

    if (errors == 0) begin
      $display("PASS tb_itlb_asid: %0d checks, %0d walks, %0d of them under another context",
               checks, responses, foreign);
    end else begin
      $display("FAIL tb_itlb_asid: %0d errors, %0d walks, %0d of them under another context",
               errors, responses, foreign);
    end
    $finish;
  end

  initial begin
    #1000000;
    $display("FAIL tb_itlb_asid: global timeout");
    $finish;
  end

endmodule
