`timescale 1ns / 1ps

// Every flop and macro word of the netlist starts at X, as Icarus leaves them. Inputs are held
// at idle values with the address channel and the walk request always accepted and nothing
// ever returned, so the fetch of the boot block misses and waits forever.
module tb_gates_reset;

  localparam int unsigned SLOTS = 6;
  localparam int unsigned PC_W = 64;
  localparam int unsigned FTQ_IDX_W = 6;
  localparam int unsigned OFF_W = 4;
  localparam int unsigned CAUSE_W = 5;
  localparam int unsigned PMP_ENTRIES = 16;
  localparam int unsigned PMP_ADDR_W = 38;
  localparam int unsigned PA_W = 40;
  localparam int unsigned AXI_ID_W = 3;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned VPN_W = 27;
  localparam int unsigned ASID_W = 16;
  localparam int unsigned PPN_W = 28;
  localparam int unsigned EVENTS = 9;
  localparam logic [PC_W-1:0] BOOT_ADDR = 64'h8000_0000;
  localparam real HALF_PERIOD = 1.25;
  localparam real DRIVE_DELAY = 0.5;
  localparam real SAMPLE_DELAY = 1.25;

  int unsigned reset_cycles;
  int unsigned enable_delay;
  int unsigned run_cycles;
  int unsigned cycle;
  int unsigned last_cycle;
  int unsigned first_read;
  int unsigned reads;
  int unsigned walks;
  int unsigned errors;
  int unsigned event_cycles[EVENTS];
  string event_text;
  string first_error;
  string unknown_names[$];

  logic clk;
  logic rst;
  logic enable;

  logic [SLOTS-1:0] uop_valid;
  logic [SLOTS*PC_W-1:0] uop_pc;
  logic [SLOTS*32-1:0] uop_instr;
  logic [SLOTS*32-1:0] uop_einstr;
  logic [SLOTS*32-1:0] uop_instr2;
  logic [SLOTS-1:0] uop_rvc;
  logic [SLOTS-1:0] uop_fused;
  logic [SLOTS*4-1:0] uop_fu;
  logic [SLOTS*3-1:0] uop_br;
  logic [SLOTS*5-1:0] uop_rd;
  logic [SLOTS-1:0] uop_rd_v;
  logic [SLOTS-1:0] uop_rd_fp;
  logic [SLOTS*5-1:0] uop_rs1;
  logic [SLOTS-1:0] uop_rs1_v;
  logic [SLOTS-1:0] uop_rs1_fp;
  logic [SLOTS*5-1:0] uop_rs2;
  logic [SLOTS-1:0] uop_rs2_v;
  logic [SLOTS-1:0] uop_rs2_fp;
  logic [SLOTS*5-1:0] uop_rs3;
  logic [SLOTS-1:0] uop_rs3_v;
  logic [SLOTS*64-1:0] uop_imm;
  logic [SLOTS*FTQ_IDX_W-1:0] uop_ftq_idx;
  logic [SLOTS*OFF_W-1:0] uop_offset;
  logic [SLOTS-1:0] uop_last;
  logic [SLOTS-1:0] uop_pred_taken;
  logic [SLOTS*PC_W-1:0] uop_pred_target;
  logic [SLOTS-1:0] uop_fault;
  logic [SLOTS*CAUSE_W-1:0] uop_cause;
  logic [SLOTS*64-1:0] uop_tval;
  logic arvalid;
  logic [PA_W-1:0] araddr;
  logic [AXI_ID_W-1:0] arid;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [2:0] arprot;
  logic [3:0] arcache;
  logic rready;
  logic tlb_req_valid;
  logic [VPN_W-1:0] tlb_req_vpn;
  logic [ASID_W-1:0] tlb_req_asid;
  logic [EVENTS-1:0] events;

  nfe_top u_dut (
      .clk_i                  (clk),
      .rst_i                  (rst),
      .enable_i               (enable),
      .boot_addr_i            (BOOT_ADDR),
      .satp_i                 (64'd0),
      .priv_i                 (2'd3),
      .pmpcfg_i               ({(PMP_ENTRIES * 8) {1'b0}}),
      .pmpaddr_i              ({(PMP_ENTRIES * PMP_ADDR_W) {1'b0}}),
      .uop_valid_o            (uop_valid),
      .uop_ready_i            (1'b1),
      .uop_pc_o               (uop_pc),
      .uop_instr_o            (uop_instr),
      .uop_einstr_o           (uop_einstr),
      .uop_instr2_o           (uop_instr2),
      .uop_rvc_o              (uop_rvc),
      .uop_fused_o            (uop_fused),
      .uop_fu_o               (uop_fu),
      .uop_br_o               (uop_br),
      .uop_rd_o               (uop_rd),
      .uop_rd_v_o             (uop_rd_v),
      .uop_rd_fp_o            (uop_rd_fp),
      .uop_rs1_o              (uop_rs1),
      .uop_rs1_v_o            (uop_rs1_v),
      .uop_rs1_fp_o           (uop_rs1_fp),
      .uop_rs2_o              (uop_rs2),
      .uop_rs2_v_o            (uop_rs2_v),
      .uop_rs2_fp_o           (uop_rs2_fp),
      .uop_rs3_o              (uop_rs3),
      .uop_rs3_v_o            (uop_rs3_v),
      .uop_imm_o              (uop_imm),
      .uop_ftq_idx_o          (uop_ftq_idx),
      .uop_offset_o           (uop_offset),
      .uop_last_o             (uop_last),
      .uop_pred_taken_o       (uop_pred_taken),
      .uop_pred_target_o      (uop_pred_target),
      .uop_fault_o            (uop_fault),
      .uop_cause_o            (uop_cause),
      .uop_tval_o             (uop_tval),
      .redirect_valid_i       (1'b0),
      .redirect_cause_i       (3'd0),
      .redirect_ftq_idx_i     ({FTQ_IDX_W{1'b0}}),
      .redirect_offset_i      ({OFF_W{1'b0}}),
      .redirect_target_i      ({PC_W{1'b0}}),
      .redirect_kind_i        (3'd0),
      .redirect_taken_i       (1'b0),
      .redirect_rvc_i         (1'b0),
      .redirect_br_target_i   ({PC_W{1'b0}}),
      .sfence_vaddr_i         ({PC_W{1'b0}}),
      .sfence_asid_i          ({ASID_W{1'b0}}),
      .sfence_rs1_zero_i      (1'b0),
      .sfence_rs2_zero_i      (1'b0),
      .commit_valid_i         ({SLOTS{1'b0}}),
      .commit_ftq_idx_i       ({(SLOTS * FTQ_IDX_W) {1'b0}}),
      .commit_last_i          ({SLOTS{1'b0}}),
      .m_axi_arvalid_o        (arvalid),
      .m_axi_arready_i        (1'b1),
      .m_axi_araddr_o         (araddr),
      .m_axi_arid_o           (arid),
      .m_axi_arlen_o          (arlen),
      .m_axi_arsize_o         (arsize),
      .m_axi_arburst_o        (arburst),
      .m_axi_arprot_o         (arprot),
      .m_axi_arcache_o        (arcache),
      .m_axi_rvalid_i         (1'b0),
      .m_axi_rready_o         (rready),
      .m_axi_rdata_i          ({AXI_DATA_W{1'b0}}),
      .m_axi_rid_i            ({AXI_ID_W{1'b0}}),
      .m_axi_rresp_i          (2'd0),
      .m_axi_rlast_i          (1'b0),
      .tlb_req_valid_o        (tlb_req_valid),
      .tlb_req_ready_i        (1'b1),
      .tlb_req_vpn_o          (tlb_req_vpn),
      .tlb_req_asid_o         (tlb_req_asid),
      .tlb_resp_valid_i       (1'b0),
      .tlb_resp_ppn_i         ({PPN_W{1'b0}}),
      .tlb_resp_level_i       (2'd0),
      .tlb_resp_perm_i        (8'd0),
      .tlb_resp_page_fault_i  (1'b0),
      .tlb_resp_access_fault_i(1'b0),
      .event_o                (events)
  );

  function automatic bit unknown(input logic [SLOTS*PC_W-1:0] value);
    return (^value) === 1'bx;
  endfunction

  task automatic fail(input string text);
    errors++;
    if (errors == 1) first_error = $sformatf("cycle %0d: %s", cycle, text);
    if (errors <= 20) $display("cycle %0d: %s", cycle, text);
  endtask

  function automatic string bits(input logic [SLOTS*PC_W-1:0] value, input int unsigned width);
    string text;
    text = "";
    for (int index = int'(width) - 1; index >= 0; index--) begin
      text = {text, $sformatf("%b", value[index])};
    end
    return text;
  endfunction

  // each output is reported in the first cycle it is unknown, and counted in every cycle
  task automatic expect_known(input string name, input logic [SLOTS*PC_W-1:0] value,
                              input int unsigned width);
    bit seen;
    if (!unknown(value)) return;
    seen = 1'b0;
    foreach (unknown_names[index]) begin
      if (unknown_names[index] == name) seen = 1'b1;
    end
    if (seen) begin
      errors++;
      return;
    end
    unknown_names.push_back(name);
    fail($sformatf("%s is %s", name, bits(value, width)));
  endtask

  task automatic expect_low(input string name, input logic [SLOTS*PC_W-1:0] value);
    if (value !== '0) fail($sformatf("%s is not low", name));
  endtask

  // control outputs
  task automatic check_control();
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      expect_known($sformatf("uop_valid_o[%0d]", slot), uop_valid[slot], 1);
    end
    expect_known("m_axi_arvalid_o", arvalid, 1);
    expect_known("m_axi_rready_o", rready, 1);
    expect_known("tlb_req_valid_o", tlb_req_valid, 1);
    for (int unsigned bit_index = 0; bit_index < EVENTS; bit_index++) begin
      expect_known($sformatf("event_o[%0d]", bit_index), events[bit_index], 1);
    end
  endtask

  // fields qualified by a valid that is high
  task automatic check_payload();
    if (arvalid === 1'b1) begin
      expect_known("m_axi_araddr_o", araddr, PA_W);
      expect_known("m_axi_arid_o", arid, AXI_ID_W);
      expect_known("m_axi_arlen_o", arlen, 8);
      expect_known("m_axi_arsize_o", arsize, 3);
      expect_known("m_axi_arburst_o", arburst, 2);
      expect_known("m_axi_arprot_o", arprot, 3);
      expect_known("m_axi_arcache_o", arcache, 4);
    end
    if (tlb_req_valid === 1'b1) begin
      expect_known("tlb_req_vpn_o", tlb_req_vpn, VPN_W);
      expect_known("tlb_req_asid_o", tlb_req_asid, ASID_W);
    end
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (uop_valid[slot] === 1'b1) begin
        expect_known($sformatf("uop_pc_o[%0d]", slot), uop_pc[slot*PC_W+:PC_W], PC_W);
        expect_known($sformatf("uop_fault_o[%0d]", slot), uop_fault[slot], 1);
        expect_known($sformatf("uop_last_o[%0d]", slot), uop_last[slot], 1);
        expect_known($sformatf("uop_ftq_idx_o[%0d]", slot), uop_ftq_idx[slot*FTQ_IDX_W+:FTQ_IDX_W],
                     FTQ_IDX_W);
        expect_known($sformatf("uop_offset_o[%0d]", slot), uop_offset[slot*OFF_W+:OFF_W], OFF_W);
      end
    end
  endtask

  // no transfer while rst_i is high and in the first cycle after it falls
  task automatic check_quiet();
    expect_low("uop_valid_o", uop_valid);
    expect_low("m_axi_arvalid_o", arvalid);
    expect_low("m_axi_rready_o", rready);
    expect_low("tlb_req_valid_o", tlb_req_valid);
  endtask

  // rising edges at the end of each cycle, the first at 2.5 ns
  initial begin
    clk = 1'b0;
    #(HALF_PERIOD);
    forever begin
      #(HALF_PERIOD) clk = 1'b1;
      #(HALF_PERIOD) clk = 1'b0;
    end
  end

  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;
    if (!$value$plusargs("enable_delay=%d", enable_delay)) enable_delay = 2;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 200;
    last_cycle = reset_cycles + run_cycles - 1;
    errors = 0;
    foreach (event_cycles[bit_index]) event_cycles[bit_index] = 0;
    reads = 0;
    walks = 0;
    first_read = 0;
    rst = 1'b1;
    enable = 1'b0;

    // inputs change shortly after each edge and outputs are sampled before the next
    for (cycle = 0; cycle <= last_cycle; cycle++) begin
      #(DRIVE_DELAY);
      rst = cycle < reset_cycles;
      enable = cycle >= reset_cycles + enable_delay;
      #(SAMPLE_DELAY);

      // the power-up cycle has no edge before it
      if (cycle > 0 && cycle <= reset_cycles) check_quiet();
      if (cycle >= reset_cycles) begin
        check_control();
        check_payload();
        if (cycle > reset_cycles && rready !== 1'b1)
          fail("m_axi_rready_o is not high out of reset");
        if (arvalid === 1'b1) begin
          reads++;
          if (reads == 1) first_read = cycle;
        end
        walks += tlb_req_valid === 1'b1;
        for (int unsigned bit_index = 0; bit_index < EVENTS; bit_index++) begin
          event_cycles[bit_index] += events[bit_index] === 1'b1;
        end
        if (uop_valid !== '0) fail("a micro-op is presented although no line was returned");
      end

      @(posedge clk);
    end

    $display(
        "reset %0d cycles, enable after %0d more, %0d cycles checked out of reset (cycles %0d to %0d)",
        reset_cycles, enable_delay, run_cycles, reset_cycles, last_cycle);
    if (reads > 0) begin
      $display("first AXI read in cycle %0d, %0d reads accepted, %0d walk requests", first_read,
               reads, walks);
    end else begin
      cycle = last_cycle;
      fail("no AXI read was issued, so fetch never started");
    end
    event_text = "";
    for (int unsigned bit_index = 0; bit_index < EVENTS; bit_index++) begin
      event_text = {event_text, $sformatf(" %0d", event_cycles[bit_index])};
    end
    $display("cycles with each event_o bit high, bit 0 first:%s", event_text);
    if (errors == 0) $display("gates reset: PASS");
    else $display("gates reset: FAIL, %0d errors, first at %s", errors, first_error);
    $finish;
  end

endmodule
