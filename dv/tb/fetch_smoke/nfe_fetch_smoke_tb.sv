module nfe_fetch_smoke_tb;
  import nfe_pkg::*;

  localparam int unsigned RING = 64;
  localparam paddr_t ERROR_BASE = 40'h7040;
  localparam paddr_t FAULT_PAGE = 40'h9000;
  // two sv39 spaces, the first mapping every page onto itself and the second onto other frames
  localparam logic [43:0] ROOT_B = 44'h80b;
  localparam logic [PPN_W-1:0] FRAME_B = 28'h100;
  localparam logic [63:0] SATP_A = {SATP_SV39, 16'h00f1, 44'h0};
  localparam logic [63:0] SATP_B = {SATP_SV39, 16'h005f, ROOT_B};
  localparam vaddr_t HIGH_BLOCK = 41'h1ff_fff1_0170;

  logic clk_i;
  logic rst_i;

  nfe_csr_if u_csr_if ();
  nfe_redirect_if u_redirect_if ();
  nfe_ftq_fetch_if u_ftq_fetch_if ();
  nfe_ftq_rd_if u_ftq_rd_if ();
  nfe_itlb_if u_itlb_fetch_if ();
  nfe_itlb_if u_itlb_prefetch_if ();
  nfe_l2tlb_if u_l2tlb_if ();
  nfe_axi_rd_if u_axi_if ();
  nfe_fetch_block_if u_blk_if ();
  nfe_inval_if u_inval_if ();
  nfe_uoc_lookup_if u_uoc_lookup_if ();

  logic ev_itlb_miss;
  logic ev_icache_miss;

  nfe_itlb u_itlb (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .csr(u_csr_if.unit),
      .redirect(u_redirect_if.unit),
      .fetch_port(u_itlb_fetch_if.itlb),
      .prefetch_port(u_itlb_prefetch_if.itlb),
      .l2tlb(u_l2tlb_if.itlb),
      .ev_miss_o(ev_itlb_miss)
  );

  nfe_icache u_icache (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .csr(u_csr_if.unit),
      .redirect(u_redirect_if.unit),
      .ftq(u_ftq_fetch_if.fetch),
      .ftq_rd(u_ftq_rd_if.reader),
      .itlb_fetch(u_itlb_fetch_if.fetch),
      .itlb_prefetch(u_itlb_prefetch_if.fetch),
      .axi(u_axi_if.master),
      .blk(u_blk_if.icache),
      .inval(u_inval_if.icache),
      .uoc_lookup(u_uoc_lookup_if.icache),
      .ev_miss_o(ev_icache_miss)
  );

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = !clk_i;
  end

  int unsigned cycle;
  int unsigned errors;
  int unsigned version;

  always @(posedge clk_i) cycle <= cycle + 1;

  // memory contents, changed by bumping version
  function automatic logic [15:0] parcel(paddr_t addr, int unsigned ver);
    return addr[16:1] ^ {addr[24:17], 8'h5a} ^ 16'(ver * 16'h1111);
  endfunction

  // csr and redirect
  initial begin
    u_csr_if.enable = 1'b1;
    u_csr_if.boot_addr = '0;
    u_csr_if.satp = '0;
    u_csr_if.priv = PRIV_M;
    // entry 0 grants every address, so s-mode fetches pass the pmp
    u_csr_if.pmpcfg = '0;
    u_csr_if.pmpaddr = '0;
    u_csr_if.pmpcfg[0] = 8'h1f;
    u_csr_if.pmpaddr[0] = '1;
    u_redirect_if.valid = 1'b0;
    u_redirect_if.cause = CAUSE_MISPREDICT;
    u_redirect_if.ftq_idx = '0;
    u_redirect_if.offset = '0;
    u_redirect_if.target = '0;
    u_redirect_if.target_wide = 1'b0;
    u_redirect_if.target_high = '0;
    u_redirect_if.flush_all = 1'b0;
    u_redirect_if.kind = BR_NONE;
    u_redirect_if.taken = 1'b0;
    u_redirect_if.rvc = 1'b0;
    u_redirect_if.br_target = '0;
    u_redirect_if.sfence_vaddr = '0;
    u_redirect_if.sfence_asid = '0;
    u_redirect_if.sfence_rs1_zero = 1'b1;
    u_redirect_if.sfence_rs2_zero = 1'b1;
    u_redirect_if.halted = 1'b0;
  end

  // ftq model
  vaddr_t ring_start[RING];
  logic [OFF_W-1:0] ring_end[RING];
  int unsigned written;
  int unsigned fetched;
  int unsigned prefetched;

  assign u_ftq_fetch_if.f_valid = fetched < written;
  assign u_ftq_fetch_if.f_idx = ftq_idx_t'(fetched % RING);
  assign u_ftq_fetch_if.f_start = ring_start[fetched%RING];
  assign u_ftq_fetch_if.pf_valid = prefetched < written;
  assign u_ftq_fetch_if.pf_idx = ftq_idx_t'(prefetched % RING);
  assign u_ftq_fetch_if.pf_start = ring_start[prefetched%RING];

  always_comb begin
    u_ftq_fetch_if.pf_pred = '0;
    u_ftq_fetch_if.pf_pred.end_off = ring_end[prefetched%RING];
    u_ftq_rd_if.start = ring_start[u_ftq_rd_if.idx];
    u_ftq_rd_if.pred = '0;
    u_ftq_rd_if.pred.end_off = ring_end[u_ftq_rd_if.idx];
  end

  // like the ftq, a take counts only with a valid block and no redirect
  logic fetch_adv;
  logic prefetch_adv;

  assign fetch_adv = u_ftq_fetch_if.f_take && u_ftq_fetch_if.f_valid && !u_redirect_if.valid;
  assign prefetch_adv = u_ftq_fetch_if.pf_take && u_ftq_fetch_if.pf_valid && !u_redirect_if.valid;

  always @(posedge clk_i) begin
    if (fetch_adv) fetched <= fetched + 1;
    if (u_redirect_if.valid) prefetched <= fetched;
    else if (prefetch_adv) prefetched <= prefetched + 1;
    else if (fetch_adv && prefetched <= fetched) prefetched <= fetched + 1;
  end

  function automatic logic [PPN_W-1:0] frame(logic [43:0] root, logic [VPN_W-1:0] vpn);
    return (root == ROOT_B) ? PPN_W'(vpn) ^ FRAME_B : PPN_W'(vpn);
  endfunction

  // physical address of a block in the current context
  function automatic paddr_t physical(vaddr_t start);
    if (u_csr_if.priv == PRIV_M || u_csr_if.satp[63:60] != SATP_SV39) return paddr_t'(start);
    return {frame(u_csr_if.satp[43:0], start[38:12]), start[11:0]};
  endfunction

  // expected blocks in order
  typedef struct {
    int unsigned index;
    vaddr_t start;
    paddr_t base;
    logic [OFF_W-1:0] last;
  } expect_t;
  expect_t expected[$];
  int unsigned delivered;
  int unsigned faults_seen;
  int unsigned unchecked;
  logic window;

  task automatic push_block(vaddr_t start, int unsigned last);
    expect_t item;
    ring_start[written%RING] = start;
    ring_end[written%RING] = OFF_W'(last);
    item.index = written;
    item.start = start;
    item.base = physical(start);
    item.last = OFF_W'(last);
    expected.push_back(item);
    written = written + 1;
  endtask

  // align model with optional backpressure
  int unsigned ready_percent;

  always @(posedge clk_i) begin
    u_blk_if.ready <= ($urandom_range(99) < ready_percent);
  end

  function automatic logic [OFF_W-1:0] expected_fault_off(vaddr_t start);
    paddr_t addr;
    for (int i = 0; i < 16; i++) begin
      addr = paddr_t'(start) + paddr_t'(2 * i);
      if (addr[PA_W-1:6] == ERROR_BASE[PA_W-1:6]) return OFF_W'(i);
    end
    return '0;
  endfunction

  function automatic logic touches_error(vaddr_t start, logic [OFF_W-1:0] last);
    paddr_t addr;
    for (int i = 0; i <= int'(last); i++) begin
      addr = paddr_t'(start) + paddr_t'(2 * i);
      if (addr[PA_W-1:6] == ERROR_BASE[PA_W-1:6]) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_i && !u_redirect_if.valid && u_blk_if.valid && u_blk_if.ready) begin
      expect_t item;
      if (expected.size() == 0) begin
        $display("%0d: unexpected block %h", cycle, u_blk_if.start);
        errors++;
      end else begin
        item = expected.pop_front();
        delivered++;
        if (u_blk_if.ftq_idx != ftq_idx_t'(item.index % RING) || u_blk_if.start != item.start) begin
          $display("%0d: block order: got idx %0d start %h, expected idx %0d start %h", cycle,
                   u_blk_if.ftq_idx, u_blk_if.start, item.index % RING, item.start);
          errors++;
        end
        // between a satp change and its redirect the blocks may come from either space
        if (window) begin
          unchecked++;
        end else if (item.start[PA_W-1:12] == FAULT_PAGE[PA_W-1:12] && u_csr_if.priv != PRIV_M) begin
          faults_seen++;
          if (!u_blk_if.fault || u_blk_if.cause != EXC_INSTR_PAGE_FAULT || u_blk_if.fault_off != 0) begin
            $display("%0d: expected page fault at %h", cycle, item.start);
            errors++;
          end
        end else if (touches_error(item.start, item.last)) begin
          faults_seen++;
          if (!u_blk_if.fault || u_blk_if.cause != EXC_INSTR_ACCESS_FAULT ||
              u_blk_if.fault_off != expected_fault_off(
                  item.start
              )) begin
            $display("%0d: expected access fault at %h off %0d, got fault %b off %0d", cycle,
                     item.start, expected_fault_off(item.start), u_blk_if.fault,
                     u_blk_if.fault_off);
            errors++;
          end
        end else if (u_blk_if.fault) begin
          $display("%0d: unexpected fault at %h", cycle, item.start);
          errors++;
        end else begin
          for (int i = 0; i <= int'(item.last); i++) begin
            logic [15:0] want;
            want = parcel(item.base + paddr_t'(2 * i), version);
            if (u_blk_if.data[16*i+:16] != want) begin
              $display("%0d: block %h parcel %0d got %h expected %h", cycle, item.start, i,
                       u_blk_if.data[16*i+:16], want);
              errors++;
            end
          end
        end
        if (u_blk_if.fault) expected.delete();
      end
    end
  end

  // axi slave: random address ready, latency 20 to 60, beats of different reads interleaved
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    paddr_t addr;
    int unsigned ver;
    int unsigned due;
    int unsigned beat;
  } read_t;
  read_t reads[$];
  int unsigned ar_count;
  int unsigned inval_all_count;
  int unsigned inval_line_count;
  int current;
  logic continue_beat;

  always @(posedge clk_i) begin
    if (rst_i) begin
      u_axi_if.arready <= 1'b0;
      u_axi_if.rvalid  <= 1'b0;
      reads.delete();
      current = -1;
      continue_beat = 1'b0;
    end else begin
      read_t item;
      int ready_list[$];
      if (u_axi_if.arvalid && u_axi_if.arready) begin
        item.id   = u_axi_if.arid;
        item.addr = u_axi_if.araddr;
        item.ver  = version;
        item.due  = cycle + $urandom_range(60, 20);
        item.beat = 0;
        reads.push_back(item);
        ar_count++;
      end
      u_axi_if.arready <= ($urandom_range(99) < 70);

      if (u_axi_if.rvalid && u_axi_if.rready) begin
        reads[current].beat++;
        if (reads[current].beat == AXI_BEATS) reads.delete(current);
      end else if (u_axi_if.rvalid) begin
        continue_beat = 1'b1;
      end

      if (continue_beat) begin
        continue_beat = 1'b0;
      end else begin
        ready_list = {};
        foreach (reads[i]) if (reads[i].due <= cycle) ready_list.push_back(i);
        if (ready_list.size() != 0 && $urandom_range(99) < 80) begin
          current = ready_list[$urandom_range(ready_list.size()-1)];
          u_axi_if.rvalid <= 1'b1;
          u_axi_if.rid <= reads[current].id;
          u_axi_if.rlast <= reads[current].beat == AXI_BEATS - 1;
          u_axi_if.rresp <= (reads[current].addr[PA_W-1:6] == ERROR_BASE[PA_W-1:6]) ? 2'd2 : 2'd0;
          for (int p = 0; p < 8; p++) begin
            u_axi_if.rdata[16*p+:16] <=
                parcel(reads[current].addr + paddr_t'(16 * reads[current].beat + 2 * p),
                       reads[current].ver);
          end
        end else begin
          current = -1;
          u_axi_if.rvalid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (!rst_i && u_inval_if.valid) begin
      if (u_inval_if.all) inval_all_count++;
      else inval_line_count++;
    end
  end

  // l2 tlb: the root of satp in the acceptance cycle picks the frames, leaf executable, one page
  // faults, ready optionally held or random
  int unsigned walk_due;
  logic walk_busy;
  logic [VPN_W-1:0] walk_vpn;
  logic [43:0] walk_root;
  int unsigned walks;
  int unsigned foreign_walks;
  logic tlb_hold;
  int unsigned tlb_ready_percent;
  logic tlb_chance;

  assign u_l2tlb_if.req_ready = !walk_busy && !tlb_hold && tlb_chance;

  always @(posedge clk_i) tlb_chance <= $urandom_range(99) < tlb_ready_percent;

  always @(posedge clk_i) begin
    if (rst_i) begin
      walk_busy <= 1'b0;
      u_l2tlb_if.resp_valid <= 1'b0;
    end else begin
      u_l2tlb_if.resp_valid <= 1'b0;
      if (u_l2tlb_if.req_valid && u_l2tlb_if.req_ready) begin
        walk_busy <= 1'b1;
        walk_vpn  <= u_l2tlb_if.req_vpn;
        walk_root <= u_csr_if.satp[43:0];
        walk_due  <= cycle + 6;
        walks++;
        if (u_csr_if.satp[63:60] != SATP_SV39 || u_csr_if.satp[59:44] != u_l2tlb_if.req_asid)
          foreign_walks++;
      end else if (walk_busy && cycle >= walk_due) begin
        walk_busy <= 1'b0;
        u_l2tlb_if.resp_valid <= 1'b1;
        u_l2tlb_if.resp_ppn <= frame(walk_root, walk_vpn);
        u_l2tlb_if.resp_level <= 2'd0;
        u_l2tlb_if.resp_perm <= 8'b0100_1001;
        u_l2tlb_if.resp_page_fault <= walk_vpn == VPN_W'(FAULT_PAGE[38:12]);
        u_l2tlb_if.resp_access_fault <= 1'b0;
      end
    end
  end

  // stimulus
  task automatic redirect(redirect_cause_e cause);
    @(negedge clk_i);
    u_redirect_if.valid = 1'b1;
    u_redirect_if.cause = cause;
    if (cause == CAUSE_FENCE_I) version++;
    @(negedge clk_i);
    u_redirect_if.valid = 1'b0;
    expected.delete();
    written = fetched;
    window  = 1'b0;
  endtask

  // satp changes in the cycle in which the context-change redirect is registered
  task automatic switch_with_redirect(logic [63:0] satp);
    @(negedge clk_i);
    u_csr_if.satp = satp;
    window = 1'b1;
    u_redirect_if.valid = 1'b1;
    u_redirect_if.cause = CAUSE_CONTEXT;
    tlb_hold = 1'b0;
    @(negedge clk_i);
    u_redirect_if.valid = 1'b0;
    expected.delete();
    written = fetched;
    window  = 1'b0;
  endtask

  task automatic wait_walk();
    int unsigned waited;
    waited = 0;
    do begin
      @(negedge clk_i);
      waited++;
    end while (!u_l2tlb_if.req_valid && waited < 2000);
    if (!u_l2tlb_if.req_valid) begin
      $display("%0d: no walk request", cycle);
      errors++;
    end
  endtask

  task automatic drain(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (expected.size() != 0 && waited < limit) begin
      @(posedge clk_i);
      waited++;
    end
    if (expected.size() != 0) begin
      $display("%0d: timeout with %0d blocks left, next %h", cycle, expected.size(),
               expected[0].start);
      errors++;
      redirect(CAUSE_MISPREDICT);
    end
  endtask

  task automatic sequential(vaddr_t base, int unsigned blocks);
    for (int i = 0; i < int'(blocks); i++) push_block(base + vaddr_t'(32 * i), 15);
  endtask

  task automatic random_blocks(vaddr_t base, int unsigned count);
    for (int i = 0; i < int'(count); i++) begin
      vaddr_t start;
      int unsigned limit;
      start = base + vaddr_t'(2 * $urandom_range(1023));
      limit = 32'(block_limit(start));
      push_block(start, $urandom_range(limit - 1));
    end
  endtask

  int unsigned start_cycle;
  int unsigned hit_cycles;

  initial begin
    errors = 0;
    version = 1;
    written = 0;
    fetched = 0;
    prefetched = 0;
    ready_percent = 100;
    window = 1'b0;
    unchecked = 0;
    foreign_walks = 0;
    tlb_hold = 1'b0;
    tlb_ready_percent = 100;
    rst_i = 1'b1;
    repeat (4) @(posedge clk_i);
    @(negedge clk_i);
    rst_i = 1'b0;
    repeat (2) @(posedge clk_i);

    // miss then hit on the same lines
    sequential(41'h1000, 24);
    drain(2000);
    @(negedge clk_i);
    start_cycle = cycle;
    sequential(41'h1000, 24);
    drain(2000);
    hit_cycles = cycle - start_cycle;
    $display("second pass of 24 resident blocks took %0d cycles", hit_cycles);
    if (hit_cycles > 24 + 6) begin
      $display("hits are not one block per cycle");
      errors++;
    end

    // blocks crossing a line, and a block ending at the page end
    push_block(41'h3030, 15);
    push_block(41'h3050, 7);
    push_block(41'h30a2, 15);
    push_block(41'h3ff0, 7);
    push_block(41'h3fe2, 14);
    drain(2000);

    // random blocks under backpressure
    ready_percent = 60;
    for (int round = 0; round < 8; round++) begin
      random_blocks(41'h10000 + vaddr_t'(round * 'h800), 40);
      drain(5000);
    end
    ready_percent = 100;

    // twelve pages on the same sets force replacement
    for (int round = 0; round < 2; round++) begin
      for (int page = 0; page < 12; page++) begin
        push_block(41'h40000 + vaddr_t'(page * 'h1000), 15);
        push_block(41'h40030 + vaddr_t'(page * 'h1000), 15);
      end
    end
    drain(5000);
    if (inval_line_count == 0) begin
      $display("no replaced line was reported on inval");
      errors++;
    end

    // fence.i with a fill in flight, then the new contents
    push_block(41'h5000, 15);
    repeat (6) @(posedge clk_i);
    redirect(CAUSE_FENCE_I);
    push_block(41'h5000, 15);
    sequential(41'h1000, 4);
    drain(2000);

    // access fault on the first line, nothing taken after it, then on the tail line
    push_block(41'h7040, 15);
    drain(2000);
    push_block(41'h1000, 15);
    repeat (20) @(posedge clk_i);
    if (fetched == written) begin
      $display("fetch took a block after a fault");
      errors++;
    end
    redirect(CAUSE_MISPREDICT);
    push_block(41'h6ff0, 7);
    drain(2000);
    push_block(41'h7030, 15);
    drain(2000);
    redirect(CAUSE_MISPREDICT);

    // redirects with fills in flight
    ready_percent = 80;
    for (int round = 0; round < 10; round++) begin
      random_blocks(41'h20000 + vaddr_t'(round * 'h400), 20);
      repeat ($urandom_range(40, 5)) @(posedge clk_i);
      redirect(round % 3 == 0 ? CAUSE_FENCE_I : CAUSE_MISPREDICT);
    end
    random_blocks(41'h20000, 30);
    drain(5000);
    ready_percent = 100;

    // sv39 with walks and a page fault
    @(negedge clk_i);
    u_csr_if.priv = PRIV_S;
    u_csr_if.satp = {SATP_SV39, 16'h0005, 44'h0};
    redirect(CAUSE_CONTEXT);
    sequential(41'h1000, 8);
    random_blocks(41'h30000, 20);
    drain(5000);
    push_block(41'(FAULT_PAGE) + 41'h40, 15);
    drain(2000);
    redirect(CAUSE_MISPREDICT);
    sequential(41'h1000, 4);
    drain(2000);

    // satp moves to the other space one cycle after a walk starts and the walk waits for ready,
    // then the page is fetched in both spaces
    @(negedge clk_i);
    u_csr_if.satp = SATP_A;
    redirect(CAUSE_CONTEXT);
    tlb_hold = 1'b1;
    push_block(HIGH_BLOCK, 32'(block_limit(HIGH_BLOCK)) - 1);
    wait_walk();
    u_csr_if.satp = SATP_B;
    window = 1'b1;
    repeat (3) @(negedge clk_i);
    tlb_hold = 1'b0;
    repeat (17) @(negedge clk_i);
    redirect(CAUSE_CONTEXT);
    push_block(HIGH_BLOCK, 32'(block_limit(HIGH_BLOCK)) - 1);
    drain(2000);
    @(negedge clk_i);
    u_csr_if.satp = SATP_A;
    redirect(CAUSE_CONTEXT);
    push_block(HIGH_BLOCK, 32'(block_limit(HIGH_BLOCK)) - 1);
    drain(2000);

    // satp changes in the redirect cycle while the walk of the old space waits for ready
    tlb_hold = 1'b1;
    push_block(HIGH_BLOCK + 41'h1000, 15);
    wait_walk();
    repeat (2) @(negedge clk_i);
    switch_with_redirect(SATP_B);
    push_block(HIGH_BLOCK + 41'h1000, 15);
    drain(2000);
    @(negedge clk_i);
    u_csr_if.satp = SATP_A;
    redirect(CAUSE_CONTEXT);
    push_block(HIGH_BLOCK + 41'h1000, 15);
    drain(2000);

    // random ready of the l2 tlb and context changes with walks in flight. Every other round
    // starts with an sfence.vma, so that its blocks walk again and the next round fetches the
    // same pages in the other space.
    tlb_ready_percent = 60;
    for (int round = 0; round < 16; round++) begin
      vaddr_t base;
      base = (HIGH_BLOCK & ~41'hfff) + vaddr_t'((round / 2 % 3) * 'h1000);
      if (round % 2 == 0) redirect(CAUSE_SFENCE_VMA);
      random_blocks(base, 10);
      repeat ($urandom_range(8)) @(negedge clk_i);
      u_csr_if.satp = (round % 2 == 0) ? SATP_B : SATP_A;
      window = 1'b1;
      repeat ($urandom_range(17)) @(negedge clk_i);
      redirect(CAUSE_CONTEXT);
      random_blocks(base, 10);
      drain(5000);
    end
    tlb_ready_percent = 100;

    repeat (100) @(posedge clk_i);
    if (inval_all_count == 0) begin
      $display("fence.i was never reported on inval");
      errors++;
    end
    $display("blocks %0d, faults %0d, reads %0d, walks %0d, inval all %0d, lines %0d", delivered,
             faults_seen, ar_count, walks, inval_all_count, inval_line_count);
    $display("%0d blocks unchecked beside a satp change, %0d walks under another context",
             unchecked, foreign_walks);
    if (errors == 0) $display("PASS fetch smoke");
    else $display("FAIL fetch smoke: %0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL fetch smoke: global timeout");
    $finish;
  end

endmodule
