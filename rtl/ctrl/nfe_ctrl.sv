module nfe_ctrl
  import nfe_pkg::*;
#(
    // the build sizes override the package defaults, and FTQ_DEPTH is not read here
    // verilator lint_off VARHIDDEN
    // verilator lint_off UNUSEDPARAM
    parameter int unsigned FTQ_DEPTH   = nfe_pkg::FTQ_DEPTH,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned TAGE_TABLES = nfe_pkg::TAGE_TABLES
    // verilator lint_on VARHIDDEN
) (
    input logic clk_i,
    input logic rst_i,

    input logic redirect_valid_i,
    input logic [2:0] redirect_cause_i,
    input logic [FTQ_IDX_W-1:0] redirect_ftq_idx_i,
    input logic [OFF_W-1:0] redirect_offset_i,
    input logic [PC_W-1:0] redirect_target_i,
    // fetch addresses keep bits 40:0, the rest is their sign extension
    // verilator lint_off UNUSEDSIGNAL
    input logic [2:0] redirect_kind_i,
    input logic redirect_taken_i,
    input logic redirect_rvc_i,
    input logic [PC_W-1:0] redirect_br_target_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [PC_W-1:0] sfence_vaddr_i,
    input logic [ASID_W-1:0] sfence_asid_i,
    input logic sfence_rs1_zero_i,
    input logic sfence_rs2_zero_i,

    input logic [COMMIT_W-1:0] commit_valid_i,
    input logic [COMMIT_W-1:0][FTQ_IDX_W-1:0] commit_ftq_idx_i,
    input logic [COMMIT_W-1:0] commit_last_i,

    nfe_correction_if.ctrl correction,
    nfe_redirect_if.ctrl redirect,
    nfe_ftq_ctrl_if.ctrl ftq,
    nfe_train_if.ctrl train,

    input logic ev_override_i,
    input logic ev_ftq_full_i,
    input logic ev_itlb_miss_i,
    input logic ev_icache_miss_i,
    input logic ev_uoc_miss_i,
    input logic ev_uopq_full_i,
    input logic ev_delivery_bubble_i,
    input logic uop_delivered_i,
    output logic [NUM_EVENTS-1:0] event_o
);

  redirect_cause_e cause_in;
  logic ports_open_q;
  logic backend;
  logic correction_younger;
  logic correction_ok;
  logic recovering_q;
  logic recovery;
  logic applied_backend_q;
  logic applied_correction_q;
  logic applied_launch_q;
  ftq_idx_t applied_correction_idx_q;
  logic [OFF_W-1:0] applied_correction_offset_q;

  assign cause_in = redirect_cause_e'(redirect_cause_i);

  // no transfer is accepted in the first cycle after reset
  always_ff @(posedge clk_i) begin
    if (rst_i) ports_open_q <= 1'b0;
    else ports_open_q <= 1'b1;
  end

  // arbitration
  assign backend = ports_open_q && redirect_valid_i && cause_in != CAUSE_PREDECODE;

  // ring order relative to the training pointer, which no live entry precedes
  always_comb begin
    logic corr_wrapped;
    logic applied_wrapped;

    corr_wrapped = correction.ftq_idx < ftq.tr_idx;
    applied_wrapped = applied_correction_idx_q < ftq.tr_idx;
    if (corr_wrapped == applied_wrapped) begin
      correction_younger = (correction.ftq_idx > applied_correction_idx_q)
          || (correction.ftq_idx == applied_correction_idx_q
              && correction.offset > applied_correction_offset_q);
    end else begin
      correction_younger = corr_wrapped;
    end
  end

  assign correction_ok = ports_open_q && correction.valid && !backend && !redirect.halted
      && !applied_backend_q && !(applied_correction_q && correction_younger);

  // registered redirect
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      redirect.valid  <= 1'b0;
      redirect.halted <= 1'b0;
    end else begin
      redirect.valid <= backend || correction_ok;
      if (backend) redirect.halted <= cause_in == CAUSE_DEBUG_HALT;
    end
  end

  // The FTQ takes the redirect index at 100 ps, so the valid, cause and index flops drive the
  // ports alone. Arbitration, training and the events read these copies instead, and each copy
  // differs in function from its port flop to keep synthesis from merging the two.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      applied_backend_q <= 1'b0;
      applied_correction_q <= 1'b0;
      applied_launch_q <= 1'b0;
    end else begin
      applied_backend_q <= backend;
      applied_correction_q <= correction_ok;
      applied_launch_q <= (backend && cause_in != CAUSE_DEBUG_HALT) || correction_ok;
    end
  end

  always_ff @(posedge clk_i) begin
    if (correction_ok) begin
      applied_correction_idx_q <= correction.ftq_idx;
      applied_correction_offset_q <= correction.offset;
    end
  end

  always_ff @(posedge clk_i) begin
    if (backend) begin
      redirect.cause <= cause_in;
      redirect.ftq_idx <= redirect_ftq_idx_i;
      redirect.offset <= redirect_offset_i;
      redirect.target <= redirect_target_i[VA_W-1:0];
      redirect.target_wide <= redirect_target_i[PC_W-1:VA_W] != {(PC_W - VA_W) {redirect_target_i[VA_W-1]}};
      redirect.target_high <= redirect_target_i[PC_W-1:VA_W];
      redirect.flush_all <= 1'b1;
      redirect.inclusive <= !(cause_in inside {CAUSE_EXCEPTION, CAUSE_INTERRUPT, CAUSE_DEBUG_HALT});
      redirect.rvc <= redirect_rvc_i;
      redirect.br_target <= redirect_br_target_i[VA_W-1:0];
      redirect.sfence_vaddr <= sfence_vaddr_i;
      redirect.sfence_asid <= sfence_asid_i;
      redirect.sfence_rs1_zero <= sfence_rs1_zero_i;
      redirect.sfence_rs2_zero <= sfence_rs2_zero_i;

      // branch fields belong to a mispredict only
      if (cause_in == CAUSE_MISPREDICT) begin
        redirect.kind  <= br_kind_e'(redirect_kind_i);
        redirect.taken <= redirect_taken_i;
      end else begin
        redirect.kind  <= BR_NONE;
        redirect.taken <= 1'b0;
      end
    end else if (correction_ok) begin
      redirect.cause <= CAUSE_PREDECODE;
      redirect.ftq_idx <= correction.ftq_idx;
      redirect.offset <= correction.offset;
      redirect.target <= correction.target;
      redirect.target_wide <= 1'b0;
      redirect.target_high <= {(PC_W - VA_W) {correction.target[VA_W-1]}};
      redirect.flush_all <= 1'b0;
      redirect.inclusive <= 1'b1;
      redirect.kind <= correction.kind;
      redirect.taken <= correction.taken;
      redirect.rvc <= correction.rvc;
      redirect.br_target <= correction.br_target;
      redirect.sfence_vaddr <= '0;
      redirect.sfence_asid <= '0;
      redirect.sfence_rs1_zero <= 1'b0;
      redirect.sfence_rs2_zero <= 1'b0;
    end
  end

  // registered commit port
  always_ff @(posedge clk_i) begin
    if (rst_i) ftq.cm_valid <= '0;
    else ftq.cm_valid <= ports_open_q ? commit_valid_i : '0;
  end

  always_ff @(posedge clk_i) begin
    ftq.cm_idx  <= commit_ftq_idx_i;
    ftq.cm_last <= commit_last_i;
  end

  // training, one entry per cycle unless held for the first lookup after a redirect
  logic train_launch;
  logic train_held;
  logic train_take;

  // the FTQ qualifies the take with its own valid, so the take leaves from the hold flop alone
  assign train_launch = applied_launch_q;
  assign ftq.tr_take  = !train_held;
  assign train_take   = ftq.tr_valid && !train_held;

  nfe_ctrl_train #(
      .TAGE_TABLES(TAGE_TABLES)
  ) u_train (
      .clk_i        (clk_i),
      .rst_i        (rst_i),
      .take_i       (train_take),
      .entry_i      (ftq.tr_entry),
      .launch_i     (train_launch),
      .launch_bank_i(pred_bank(redirect.target)),
      .held_o       (train_held),
      .train        (train)
  );

  // stall events
  assign recovery = applied_backend_q || applied_correction_q || (recovering_q && !uop_delivered_i);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      recovering_q <= 1'b0;
      event_o <= '0;
    end else begin
      recovering_q <= recovery;
      event_o[EV_DELIVERY_BUBBLE] <= ev_delivery_bubble_i;
      event_o[EV_ICACHE_MISS] <= ev_icache_miss_i;
      event_o[EV_ITLB_MISS] <= ev_itlb_miss_i;
      event_o[EV_UOC_MISS] <= ev_uoc_miss_i;
      event_o[EV_OVERRIDE_BUBBLE] <= ev_override_i && !applied_backend_q && !applied_correction_q;
      event_o[EV_PREDECODE_CORRECTION] <= applied_correction_q;
      event_o[EV_REDIRECT_RECOVERY] <= recovery;
      event_o[EV_FTQ_FULL] <= ev_ftq_full_i && !redirect.halted;
      event_o[EV_UOPQ_FULL] <= ev_uopq_full_i;
    end
  end

endmodule
