module nfe_itlb
  import nfe_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    nfe_csr_if.unit csr,
    nfe_redirect_if.unit redirect,
    nfe_itlb_if.itlb fetch_port,
    nfe_itlb_if.itlb prefetch_port,
    nfe_l2tlb_if.itlb l2tlb,
    output logic ev_miss_o
);

  localparam int unsigned ENTRY_W = $clog2(ITLB_ENTRIES);
  localparam logic [1:0] LEVEL_2M = 2'd1;
  localparam logic [1:0] LEVEL_1G = 2'd2;

  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    logic [ASID_W-1:0] asid;
    logic global_page;
    logic [1:0] level;
    logic [PPN_W-1:0] ppn;
    logic exec;
    logic user;
    logic accessed;
  } entry_t;

  typedef struct packed {
    logic hit;
    logic [PPN_W-1:0] ppn;
    logic fault;
    logic [CAUSE_W-1:0] cause;
    logic [1:0] level;
    logic global_page;
  } answer_t;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_REQ,
    WALK_WAIT
  } walk_e;

  logic [ITLB_ENTRIES-1:0] valid_q;
  entry_t [ITLB_ENTRIES-1:0] entry_q;
  logic [ENTRY_W-1:0] replace_q;

  walk_e walk_q;
  logic [VPN_W-1:0] walk_vpn_q;
  logic [ASID_W-1:0] walk_asid_q;
  logic walk_fenced_q;
  logic walk_stale_q;
  logic walk_foreign_q;

  logic record_valid_q;
  logic [VPN_W-1:0] record_vpn_q;
  logic [ASID_W-1:0] record_asid_q;
  logic [CAUSE_W-1:0] record_cause_q;

  logic walk_start;
  logic walk_resp;
  logic walk_fault;
  logic walk_install;
  logic walk_record;
  logic walk_foreign;

  // context
  logic translate;
  logic [ASID_W-1:0] asid;
  logic user_mode;

  assign translate = (csr.satp[63:60] == SATP_SV39) && (csr.priv < PRIV_M);
  assign asid = csr.satp[59:44];
  assign user_mode = csr.priv == PRIV_U;

  // vpn compare at the entry's page level
  function automatic logic level_match(logic [VPN_W-1:0] tag, logic [1:0] level,
                                       logic [VPN_W-1:0] vpn);
    logic upper;
    logic middle;
    logic lower;
    upper  = tag[26:18] == vpn[26:18];
    middle = tag[17:9] == vpn[17:9];
    lower  = tag[8:0] == vpn[8:0];
    if (level == LEVEL_1G) return upper;
    if (level == LEVEL_2M) return upper && middle;
    return upper && middle && lower;
  endfunction

  // 4 KiB ppn inside a superpage
  function automatic logic [PPN_W-1:0] page_ppn(logic [PPN_W-1:0] ppn, logic [1:0] level,
                                                logic [17:0] vpn_low);
    if (level == LEVEL_1G) return {ppn[27:18], vpn_low};
    if (level == LEVEL_2M) return {ppn[27:9], vpn_low[8:0]};
    return ppn;
  endfunction

  function automatic logic canonical(logic [2:0] top_bits);
    return (top_bits == 3'b000) || (top_bits == 3'b111);
  endfunction

  typedef struct packed {
    logic [PPN_W-1:0] ppn;
    logic [1:0] level;
    logic global_page;
    logic fault;
  } leaf_t;

  typedef struct packed {
    answer_t answer;
    logic [PPN_W-1:0] page;
  } lookup_t;

  localparam int unsigned TREE_DEPTH = $clog2(ITLB_ENTRIES);

  // lowest matching entry wins, so a stale overlapping superpage cannot mix ppns. a tree of
  // pairs picks it, which keeps the page a few gates behind the match for the pmp compare
  function automatic lookup_t lookup(
      vaddr_t vaddr, logic [ITLB_ENTRIES-1:0] valid, entry_t [ITLB_ENTRIES-1:0] entries,
      logic [ASID_W-1:0] cur_asid, logic is_translate, logic is_user);
    lookup_t result;
    answer_t answer;
    logic [TREE_DEPTH:0][ITLB_ENTRIES-1:0] any;
    leaf_t [TREE_DEPTH:0][ITLB_ENTRIES-1:0] leaf;
    logic [VPN_W-1:0] vpn;

    vpn  = vaddr[38:12];
    any  = '0;
    leaf = '0;
    for (int i = 0; i < ITLB_ENTRIES; i++) begin
      any[0][i] = valid[i] && (entries[i].global_page || entries[i].asid == cur_asid) &&
          level_match(entries[i].vpn, entries[i].level, vpn);
      leaf[0][i].ppn = page_ppn(entries[i].ppn, entries[i].level, vpn[17:0]);
      leaf[0][i].level = entries[i].level;
      leaf[0][i].global_page = entries[i].global_page;
      leaf[0][i].fault = !(entries[i].exec && entries[i].accessed &&
                           (is_user ? entries[i].user : !entries[i].user));
    end

    for (int depth = 0; depth < TREE_DEPTH; depth++) begin
      for (int n = 0; n < (ITLB_ENTRIES >> (depth + 1)); n++) begin
        any[depth+1][n]  = any[depth][2*n] || any[depth][2*n+1];
        leaf[depth+1][n] = any[depth][2*n] ? leaf[depth][2*n] : leaf[depth][2*n+1];
      end
    end

    answer = '0;
    answer.cause = EXC_INSTR_PAGE_FAULT;
    if (!is_translate) begin
      answer.hit   = 1'b1;
      answer.ppn   = vaddr[PA_W-1:PAGE_OFF_W];
      answer.fault = vaddr[VA_W-1];
      answer.cause = EXC_INSTR_ACCESS_FAULT;
    end else if (!canonical(vaddr[40:38])) begin
      answer.hit   = 1'b1;
      answer.fault = 1'b1;
    end else if (any[TREE_DEPTH][0]) begin
      answer.hit = 1'b1;
      answer.ppn = leaf[TREE_DEPTH][0].ppn;
      answer.level = leaf[TREE_DEPTH][0].level;
      answer.global_page = leaf[TREE_DEPTH][0].global_page;
      answer.fault = leaf[TREE_DEPTH][0].fault;
    end

    // the pmp only needs the page of a hit without a fault
    result.answer = answer;
    result.page   = is_translate ? leaf[TREE_DEPTH][0].ppn : vaddr[PA_W-1:PAGE_OFF_W];
    return result;
  endfunction

  // lookups, registered and then checked against the pmp, which compares the page in the
  // lookup cycle
  lookup_t fetch_lookup;
  lookup_t prefetch_lookup;
  answer_t fetch_answer;
  answer_t prefetch_answer;
  answer_t fetch_answer_q;
  answer_t prefetch_answer_q;
  logic fetch_blind_q;
  logic fetch_record_q;
  logic [VPN_W-1:0] fetch_vpn_q;
  logic record_match;
  logic [1:0] pmp_allow;

  assign record_match = record_valid_q && translate && canonical(
      fetch_port.vaddr[40:38]
  ) && (record_vpn_q == fetch_port.vaddr[38:12]) && (record_asid_q == asid);

  always_comb begin
    fetch_lookup = lookup(fetch_port.vaddr, valid_q, entry_q, asid, translate, user_mode);
    prefetch_lookup = lookup(prefetch_port.vaddr, valid_q, entry_q, asid, translate, user_mode);
    fetch_answer = fetch_lookup.answer;
    prefetch_answer = prefetch_lookup.answer;
    if (record_match) begin
      fetch_answer.hit   = 1'b1;
      fetch_answer.fault = 1'b1;
      fetch_answer.cause = record_cause_q;
    end
  end

  // a lookup beside an install may miss on the entry being written, so it starts no walk
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      fetch_blind_q <= 1'b1;
      fetch_record_q <= 1'b0;
      fetch_answer_q <= '0;
      prefetch_answer_q <= '0;
      fetch_vpn_q <= '0;
    end else begin
      fetch_blind_q <= redirect.valid || walk_install;
      fetch_record_q <= record_match && !walk_record;
      fetch_answer_q <= fetch_answer;
      prefetch_answer_q <= prefetch_answer;
      fetch_vpn_q <= fetch_port.vaddr[38:12];
    end
  end

  nfe_pmp #(
      .PORTS(2)
  ) u_pmp (
      .clk_i  (clk_i),
      .rst_i  (rst_i),
      .cfg_i  (csr.pmpcfg),
      .addr_i (csr.pmpaddr),
      .priv_i (csr.priv),
      .ppn_i  ({prefetch_lookup.page, fetch_lookup.page}),
      .allow_o(pmp_allow)
  );

  // a translation fault comes before the pmp check of its physical page
  function automatic answer_t checked(answer_t answer, logic allow);
    answer_t result;
    result = answer;
    if (answer.hit && !answer.fault && !allow) begin
      result.fault = 1'b1;
      result.cause = EXC_INSTR_ACCESS_FAULT;
    end
    return result;
  endfunction

  answer_t fetch_result;
  answer_t prefetch_result;

  assign fetch_result = checked(fetch_answer_q, pmp_allow[0]);
  assign prefetch_result = checked(prefetch_answer_q, pmp_allow[1]);

  assign fetch_port.hit = fetch_result.hit;
  assign fetch_port.ppn = fetch_result.ppn;
  assign fetch_port.fault = fetch_result.fault;
  assign fetch_port.cause = fetch_result.cause;
  assign fetch_port.level = fetch_result.level;
  assign fetch_port.global_page = fetch_result.global_page;

  assign prefetch_port.hit = prefetch_result.hit;
  assign prefetch_port.ppn = prefetch_result.ppn;
  assign prefetch_port.fault = prefetch_result.fault;
  assign prefetch_port.cause = prefetch_result.cause;
  assign prefetch_port.level = prefetch_result.level;
  assign prefetch_port.global_page = prefetch_result.global_page;

  // sfence.vma
  logic sfence;
  logic [VPN_W-1:0] sfence_vpn;
  logic [ITLB_ENTRIES-1:0] sfence_kill;

  assign sfence = redirect.valid && (redirect.cause == CAUSE_SFENCE_VMA);
  assign sfence_vpn = redirect.sfence_vaddr[38:12];

  always_comb begin
    for (int i = 0; i < ITLB_ENTRIES; i++) begin
      sfence_kill[i] = sfence &&
          (redirect.sfence_rs1_zero || level_match(entry_q[i].vpn, entry_q[i].level, sfence_vpn)) &&
          (redirect.sfence_rs2_zero ||
           (!entry_q[i].global_page && entry_q[i].asid == redirect.sfence_asid));
    end
  end

  // walk control
  // fetch_port.req comes with the answer, from a block that entered the tag stage
  assign walk_start = (walk_q == WALK_IDLE) && fetch_port.req && !fetch_blind_q &&
      !fetch_answer_q.hit && !redirect.valid;
  assign walk_resp = (walk_q == WALK_WAIT) && l2tlb.resp_valid;
  assign walk_fault = l2tlb.resp_page_fault || l2tlb.resp_access_fault;
  assign walk_install = walk_resp && !walk_fault && !walk_fenced_q && !walk_foreign_q && !sfence;
  assign walk_record = walk_resp && walk_fault && !walk_fenced_q && !walk_foreign_q &&
      !walk_stale_q && !redirect.valid;

  // the walker takes its root from satp in the acceptance cycle, so a walk accepted under
  // another mode or ASID than its request is neither installed nor recorded
  assign walk_foreign = (csr.satp[63:60] != SATP_SV39) || (asid != walk_asid_q);

  assign l2tlb.req_valid = (walk_q == WALK_REQ) && !rst_i;
  assign l2tlb.req_vpn = walk_vpn_q;
  assign l2tlb.req_asid = walk_asid_q;

  assign ev_miss_o = (walk_q != WALK_IDLE) && !walk_stale_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      walk_q <= WALK_IDLE;
      walk_vpn_q <= '0;
      walk_asid_q <= '0;
      walk_fenced_q <= 1'b0;
      walk_stale_q <= 1'b0;
      walk_foreign_q <= 1'b0;
    end else begin
      case (walk_q)
        WALK_IDLE: begin
          if (walk_start) begin
            walk_q <= WALK_REQ;
            walk_vpn_q <= fetch_vpn_q;
            walk_asid_q <= asid;
            walk_fenced_q <= 1'b0;
            walk_stale_q <= 1'b0;
            walk_foreign_q <= 1'b0;
          end
        end
        WALK_REQ: begin
          if (l2tlb.req_ready) begin
            walk_q <= WALK_WAIT;
            walk_foreign_q <= walk_foreign;
          end
        end
        default: begin
          if (l2tlb.resp_valid) walk_q <= WALK_IDLE;
        end
      endcase
      if (walk_q != WALK_IDLE) begin
        if (sfence) walk_fenced_q <= 1'b1;
        if (redirect.valid) walk_stale_q <= 1'b1;
      end
    end
  end

  // walk fault record
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      record_valid_q <= 1'b0;
      record_vpn_q   <= '0;
      record_asid_q  <= '0;
      record_cause_q <= '0;
    end else if (redirect.valid) begin
      record_valid_q <= 1'b0;
    end else if (walk_record) begin
      record_valid_q <= 1'b1;
      record_vpn_q   <= walk_vpn_q;
      record_asid_q  <= walk_asid_q;
      record_cause_q <= l2tlb.resp_access_fault ? EXC_INSTR_ACCESS_FAULT : EXC_INSTR_PAGE_FAULT;
    end else if (fetch_port.req && fetch_record_q) begin
      record_valid_q <= 1'b0;
    end
  end

  // install, free entry first, else round robin
  logic [ITLB_ENTRIES-1:0] free_first;
  logic [ENTRY_W-1:0] victim;
  entry_t fill_entry;

  always_comb begin
    free_first = ~valid_q & (valid_q + ITLB_ENTRIES'(1));
    victim = replace_q;
    for (int i = ITLB_ENTRIES - 1; i >= 0; i--) begin
      if (free_first[i]) victim = ENTRY_W'(i);
    end
  end

  always_comb begin
    fill_entry.vpn = walk_vpn_q;
    fill_entry.asid = walk_asid_q;
    fill_entry.global_page = l2tlb.resp_perm[5];
    fill_entry.level = l2tlb.resp_level;
    fill_entry.ppn = l2tlb.resp_ppn;
    fill_entry.exec = l2tlb.resp_perm[3];
    fill_entry.user = l2tlb.resp_perm[4];
    fill_entry.accessed = l2tlb.resp_perm[6];
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      valid_q   <= '0;
      replace_q <= '0;
    end else begin
      valid_q <= valid_q & ~sfence_kill;
      if (walk_install) begin
        valid_q[victim] <= 1'b1;
        if (&valid_q) replace_q <= replace_q + ENTRY_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_install) entry_q[victim] <= fill_entry;
  end

  // redirect fields of prediction and the csr fields that translation does not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{
    csr.enable,
    csr.boot_addr,
    csr.satp[43:0],
    redirect.ftq_idx,
    redirect.offset,
    redirect.target,
    redirect.flush_all,
    redirect.kind,
    redirect.taken,
    redirect.rvc,
    redirect.br_target,
    redirect.halted,
    redirect.sfence_vaddr[63:39],
    redirect.sfence_vaddr[11:0],
    l2tlb.resp_perm[7],
    l2tlb.resp_perm[2:0],
    prefetch_port.req
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
