module nfe_icache_chk
  import nfe_pkg::*;
#(
    parameter int unsigned LINE_W = PA_W - 6,
    parameter int unsigned INSTALL_HOLD = 4,
    parameter int unsigned OUT_COUNT_W = 3
) (
    input logic clk_i,
    input logic rst_i,

    input logic arvalid_i,
    input logic arready_i,
    input paddr_t araddr_i,
    input logic [AXI_ID_W-1:0] arid_i,
    input logic [7:0] arlen_i,
    input logic [2:0] arsize_i,
    input logic [1:0] arburst_i,
    input logic [2:0] arprot_i,
    input logic [3:0] arcache_i,
    input logic rvalid_i,
    input logic rready_i,
    input logic [AXI_ID_W-1:0] rid_i,
    input logic rlast_i,

    input logic redirect_valid_i,
    input logic blk_valid_i,
    input logic blk_ready_i,
    input ftq_idx_t blk_ftq_idx_i,
    input vaddr_t blk_start_i,
    input logic blk_fault_i,
    input logic [CAUSE_W-1:0] blk_cause_i,
    input logic [OFF_W-1:0] blk_fault_off_i,
    input logic inval_valid_i,
    input logic inval_all_i,
    input logic [IC_SET_W-1:0] inval_set_i,
    input logic [IC_WAY_W-1:0] inval_way_i,
    input logic f_take_i,
    input logic pf_take_i,
    input logic ev_miss_i,

    // prefetch take and the probe it waits for
    input logic pf_take_ready_i,
    input logic pf_probe_busy_i,
    input logic pf_probe_done_i,
    input logic pf_cross_i,
    input logic pf_room_one_i,
    input logic pf_room_two_i,

    input logic [IC_FILL_BUFS-1:0][2:0] fill_state_i,
    input logic [IC_FILL_BUFS-1:0][LINE_W-1:0] fill_line_i,
    input logic [IC_FILL_BUFS-1:0] fill_discard_i,
    input logic [IC_FILL_BUFS-1:0] fill_cover_i,

    // tag stage, parity and fills
    input logic launch_i,
    input logic install_valid_i,
    input logic install_take_i,
    input logic [IC_WAYS-1:0] install_ways_i,
    input logic install_present_i,
    input logic drop_valid_i,
    input logic [IC_SET_W-1:0] drop_set_i,
    input logic [IC_WAY_W-1:0] drop_way_i,
    input logic fence_i,
    input logic out_push_i,
    input logic f2_fault_i,
    input logic f2_cross_i,
    input logic [1:0] f2_data_bad_i,
    input logic [1:0][IC_WAYS-1:0] f2_tag_error_i,
    input logic [1:0][IC_WAYS-1:0] f2_hits_i,
    input logic f2_clean_both_i,
    input logic install_replace_i,
    input logic lookup_valid_i,
    input logic lookup_fault_i,
    input logic lookup_line_cross_i,
    input logic [1:0][IC_SET_W-1:0] lookup_line_set_i,
    input logic [1:0][IC_WAY_W-1:0] lookup_line_way_i,
    input logic [1:0][IC_SET_W-1:0] f2_line_set_i,
    input logic [1:0][IC_WAY_W-1:0] f2_line_way_i,
    input logic next_valid_i,
    input logic [15:0] next_parcel_i,
    input logic [15:0] f2_first_parcel_i,
    input logic [OUT_COUNT_W-1:0] out_count_i,
    input logic [1:0] miss_valid_i,
    input logic [1:0] miss_request_i,
    input logic [1:0] demand_alloc_i,
    input logic fill_free_two_i,
    input logic prefetch_alloc_i,
    input logic [PC_W-VA_W-1:0] wide_high_i,
    input logic [PC_W-1:0] blk_fault_tval_i,
    input logic blk_wide_i
);

  // fill buffer states as encoded in nfe_icache_fill
  localparam logic [2:0] FILL_FREE = 3'd0;
  localparam logic [2:0] FILL_ADDR = 3'd2;
  localparam logic [2:0] FILL_READ = 3'd3;

  // reads outstanding on the bus, tracked from the ports alone
  logic rst_q;
  logic [IC_FILL_BUFS-1:0] outstanding_q;
  logic [IC_FILL_BUFS-1:0][LINE_W-1:0] line_q;
  logic [IC_FILL_BUFS-1:0][1:0] beats_q;
  logic ar_fire;
  logic r_fire;
  logic duplicate;
  int unsigned reading;
  int unsigned outstanding;

  assign ar_fire = arvalid_i && arready_i;
  assign r_fire  = rvalid_i && rready_i;

  always_comb begin
    duplicate = 1'b0;
    reading = 0;
    outstanding = 0;
    for (int b = 0; b < IC_FILL_BUFS; b++) begin
      if (outstanding_q[b] && line_q[b] == araddr_i[PA_W-1:6]) duplicate = 1'b1;
      if (fill_state_i[b] == FILL_READ) reading++;
      if (outstanding_q[b]) outstanding++;
    end
  end

  always_ff @(posedge clk_i) begin
    rst_q <= rst_i;
    if (rst_i) begin
      outstanding_q <= '0;
      beats_q <= '0;
    end else begin
      if (r_fire) begin
        beats_q[rid_i] <= beats_q[rid_i] + 2'd1;
        if (rlast_i) outstanding_q[rid_i] <= 1'b0;
      end
      if (ar_fire) begin
        outstanding_q[arid_i] <= 1'b1;
        line_q[arid_i] <= araddr_i[PA_W-1:6];
        beats_q[arid_i] <= '0;
      end
    end
  end

  // read address channel
  ar_stable :
  assert property (@(posedge clk_i) disable iff (rst_i)
    arvalid_i && !arready_i |=> arvalid_i && $stable(
      araddr_i
  ) && $stable(
      arid_i
  ) && $stable(
      arprot_i
  ));

  ar_fields :
  assert property (@(posedge clk_i) disable iff (rst_i)
    arvalid_i |-> arlen_i == 8'd3 && arsize_i == 3'd4 && arburst_i == 2'b01 &&
        arcache_i == 4'b1111 && arprot_i[2:1] == 2'b11 && araddr_i[5:0] == '0);

  ar_id_free :
  assert property (@(posedge clk_i) disable iff (rst_i) ar_fire |-> !outstanding_q[arid_i]);

  ar_line_unique :
  assert property (@(posedge clk_i) disable iff (rst_i) ar_fire |-> !duplicate);

  ar_buffer_addr :
  assert property (@(posedge clk_i) disable iff (rst_i)
    arvalid_i |-> fill_state_i[arid_i] == FILL_ADDR);

  // read data channel
  r_known_id :
  assert property (@(posedge clk_i) disable iff (rst_i) r_fire |-> outstanding_q[rid_i]);

  r_last_beat :
  assert property (@(posedge clk_i) disable iff (rst_i)
    r_fire |-> rlast_i == (beats_q[rid_i] == 2'd3));

  r_ready_after_reset :
  assert property (@(posedge clk_i) !rst_i && !rst_q |-> rready_i);

  quiet_in_reset :
  assert property (@(posedge clk_i) rst_i || rst_q |-> !arvalid_i && !rready_i);

  // fill buffer accounting
  fill_reading :
  assert property (@(posedge clk_i) disable iff (rst_i) reading == outstanding);

  fill_outstanding_busy :
  assert property (@(posedge clk_i) disable iff (rst_i) (outstanding_q & ~fill_busy()) == '0);

  function automatic logic [IC_FILL_BUFS-1:0] fill_busy();
    logic [IC_FILL_BUFS-1:0] busy;
    for (int b = 0; b < IC_FILL_BUFS; b++) busy[b] = fill_state_i[b] == FILL_READ;
    return busy;
  endfunction

  fill_line_matches :
  assert property (@(posedge clk_i) disable iff (rst_i)
    ar_fire |-> fill_line_i[arid_i] == araddr_i[PA_W-1:6]);

  fill_lines_unique :
  assert property (@(posedge clk_i) disable iff (rst_i) !busy_duplicate());

  function automatic logic busy_duplicate();
    for (int a = 0; a < IC_FILL_BUFS; a++) begin
      for (int b = a + 1; b < IC_FILL_BUFS; b++) begin
        if (fill_state_i[a] != FILL_FREE && fill_state_i[b] != FILL_FREE &&
            !fill_discard_i[a] && !fill_discard_i[b] && fill_line_i[a] == fill_line_i[b]) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // block handed to align is held under backpressure
  blk_hold :
  assert property (@(posedge clk_i) disable iff (rst_i)
    blk_valid_i && !blk_ready_i |=> redirect_valid_i ||
        (blk_valid_i && $stable(
      blk_ftq_idx_i
  ) && $stable(
      blk_start_i
  ) && $stable(
      blk_fault_i
  )));

  blk_fault_cause :
  assert property (@(posedge clk_i) disable iff (rst_i)
    blk_valid_i && blk_fault_i |->
        blk_cause_i == EXC_INSTR_ACCESS_FAULT || blk_cause_i == EXC_INSTR_PAGE_FAULT);

  // parity: a block leaves the tag stage only from good tags and data, and every drop is reported
  parity_clean_delivery :
  assert property (@(posedge clk_i) disable iff (rst_i)
    out_push_i && !f2_fault_i |-> f2_data_bad_i == '0 && f2_tag_error_i[0] == '0 &&
        (!f2_cross_i || f2_tag_error_i[1] == '0));

  // the parcel given behind the head is the first parcel of a clean block pushed behind it
  next_parcel_clean :
  assert property (@(posedge clk_i) disable iff (rst_i)
    next_valid_i |-> out_push_i && !f2_fault_i && (out_count_i == OUT_COUNT_W'(1)) &&
        (next_parcel_i == f2_first_parcel_i));

  next_valid_both :
  assert property (@(posedge clk_i) disable iff (rst_i)
    next_valid_i == ((out_count_i == OUT_COUNT_W'(1)) && !redirect_valid_i && f2_clean_both_i));

  // the port copies of the final-end select agree with the queue side
  lookup_follows_push :
  assert property (@(posedge clk_i) disable iff (rst_i)
    lookup_valid_i == out_push_i && lookup_fault_i == f2_fault_i &&
        lookup_line_cross_i == f2_cross_i && lookup_line_set_i == f2_line_set_i &&
        lookup_line_way_i == f2_line_way_i);

  prefetch_take_follows_probe :
  assert property (@(posedge clk_i) disable iff (rst_i)
    pf_take_i == (pf_take_ready_i && !(pf_probe_busy_i && !pf_probe_done_i) &&
        (pf_cross_i ? pf_room_two_i : pf_room_one_i)));

  inval_follows_drop :
  assert property (@(posedge clk_i) disable iff (rst_i)
    inval_valid_i == (fence_i || install_replace_i || drop_valid_i));

  parity_drop_reported :
  assert property (@(posedge clk_i) disable iff (rst_i)
    drop_valid_i |-> inval_valid_i && !inval_all_i && inval_set_i == drop_set_i &&
        inval_way_i == drop_way_i);

  parity_one_hit :
  assert property (@(posedge clk_i) disable iff (rst_i) out_push_i && !f2_fault_i |-> $onehot(
      f2_hits_i[0]
  ) && (!f2_cross_i || $onehot(
      f2_hits_i[1]
  )));

  // fills: no second copy of a line, both lines of a block requested together
  install_unique :
  assert property (@(posedge clk_i) disable iff (rst_i) install_ways_i != '0 |-> $onehot(
      install_ways_i
  ) && !install_present_i && !fence_i);

  two_misses_together :
  assert property (@(posedge clk_i) disable iff (rst_i)
    miss_request_i == 2'b11 && fill_free_two_i |-> demand_alloc_i == 2'b11);

  demand_before_prefetch :
  assert property (@(posedge clk_i) disable iff (rst_i) demand_alloc_i != '0 |-> !prefetch_alloc_i);

  discarded_covers_nothing :
  assert property (@(posedge clk_i) disable iff (rst_i) (fill_cover_i & fill_discard_i) == '0);

  miss_stalls_launch :
  assert property (@(posedge clk_i) disable iff (rst_i) miss_valid_i != '0 |-> !launch_i);

  // a target beyond 41 bits faults with its own upper bits
  wide_trap_value :
  assert property (@(posedge clk_i) disable iff (rst_i)
    blk_valid_i && blk_fault_i && blk_wide_i |-> blk_fault_tval_i[PC_W-1:VA_W] == wide_high_i);

  // installs wait in the cycles after a redirect, INSTALL_HOLD in a row at most except in
  // the cycle after a redirect
  localparam int unsigned HOLD_W = $clog2(INSTALL_HOLD + 2);

  logic [HOLD_W-1:0] window_left_q;
  logic [HOLD_W-1:0] held_run_q;
  logic install_held;
  logic first_launch_cycle;

  assign install_held = install_valid_i && !install_take_i;
  assign first_launch_cycle = window_left_q == HOLD_W'(INSTALL_HOLD);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      window_left_q <= '0;
      held_run_q <= '0;
    end else begin
      if (redirect_valid_i) window_left_q <= HOLD_W'(INSTALL_HOLD);
      else if (window_left_q != '0) window_left_q <= window_left_q - 1'b1;
      if (!install_held) held_run_q <= '0;
      else if (!(&held_run_q)) held_run_q <= held_run_q + 1'b1;
    end
  end

  install_wait_bounded :
  assert property (@(posedge clk_i) disable iff (rst_i)
      install_held |-> held_run_q < HOLD_W'(INSTALL_HOLD) || first_launch_cycle);

  install_wait_after_redirect :
  assert property (@(posedge clk_i) disable iff (rst_i)
      install_held |-> window_left_q != '0 && (!ev_miss_i || first_launch_cycle));

  install_taken_whole :
  assert property (@(posedge clk_i) disable iff (rst_i) install_ways_i != '0 |-> install_take_i);

  first_launch_unblocked :
  assert property (@(posedge clk_i) disable iff (rst_i)
      first_launch_cycle |-> install_ways_i == '0);

  later_launches_unblocked :
  assert property (@(posedge clk_i) disable iff (rst_i)
      launch_i && window_left_q != '0 && install_ways_i != '0 |-> held_run_q >= HOLD_W'(INSTALL_HOLD));

  install_waited :
  cover property (@(posedge clk_i) disable iff (rst_i) install_held && launch_i);

  // a fill into one way lets the fetch launch go on in the others
  install_beside_launch :
  cover property (@(posedge clk_i) disable iff (rst_i) launch_i && install_ways_i != '0);

  two_lines_missed :
  cover property (@(posedge clk_i) disable iff (rst_i) demand_alloc_i == 2'b11);

  // no unknown outputs out of reset
  known_control :
  assert property (@(posedge clk_i) disable iff (rst_i) !$isunknown(
      {arvalid_i, rready_i, blk_valid_i, inval_valid_i, f_take_i, pf_take_i, ev_miss_i}
  ));

  known_ar :
  assert property (@(posedge clk_i) disable iff (rst_i) arvalid_i |-> !$isunknown(
      {araddr_i, arid_i, arprot_i}
  ));

  known_blk :
  assert property (@(posedge clk_i) disable iff (rst_i) blk_valid_i |-> !$isunknown(
      {blk_ftq_idx_i, blk_start_i, blk_fault_i, blk_cause_i, blk_fault_off_i}
  ));

  known_inval :
  assert property (@(posedge clk_i) disable iff (rst_i) inval_valid_i |-> !$isunknown(
      {inval_all_i, inval_set_i, inval_way_i}
  ));

endmodule

bind nfe_icache nfe_icache_chk #(
    .INSTALL_HOLD(INSTALL_HOLD),
    .OUT_COUNT_W (OUT_CNT_W)
) u_icache_chk (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .arvalid_i(axi.arvalid),
    .arready_i(axi.arready),
    .araddr_i(axi.araddr),
    .arid_i(axi.arid),
    .arlen_i(axi.arlen),
    .arsize_i(axi.arsize),
    .arburst_i(axi.arburst),
    .arprot_i(axi.arprot),
    .arcache_i(axi.arcache),
    .rvalid_i(axi.rvalid),
    .rready_i(axi.rready),
    .rid_i(axi.rid),
    .rlast_i(axi.rlast),
    .redirect_valid_i(redirect.valid),
    .blk_valid_i(blk.valid),
    .blk_ready_i(blk.ready),
    .blk_ftq_idx_i(blk.ftq_idx),
    .blk_start_i(blk.start),
    .blk_fault_i(blk.fault),
    .blk_cause_i(blk.cause),
    .blk_fault_off_i(blk.fault_off),
    .inval_valid_i(inval.valid),
    .inval_all_i(inval.all),
    .inval_set_i(inval.set),
    .inval_way_i(inval.way),
    .f_take_i(ftq.f_take),
    .pf_take_i(ftq.pf_take),
    .ev_miss_i(ev_miss_o),
    .pf_take_ready_i(u_prefetch.take_ready),
    .pf_probe_busy_i(u_prefetch.probe_busy),
    .pf_probe_done_i(u_prefetch.probe_done),
    .pf_cross_i(u_prefetch.pf_cross),
    .pf_room_one_i(u_prefetch.room_one),
    .pf_room_two_i(u_prefetch.room_two),
    .fill_state_i(u_fill.state_q),
    .fill_line_i(u_fill.line_q),
    .fill_discard_i(u_fill.discard_q),
    .fill_cover_i(fill_cover),
    .launch_i(launch),
    .install_valid_i(install_valid),
    .install_take_i(install_take),
    .install_ways_i(install_ways),
    .install_present_i(u_tags.install_present),
    .drop_valid_i(drop_valid),
    .drop_set_i(drop_set),
    .drop_way_i(drop_way),
    .fence_i(fence_i),
    .out_push_i(out_push),
    .f2_fault_i(f2_fault),
    .f2_cross_i(f2_cross),
    .f2_data_bad_i(f2_result_data_bad[f2_cross]),
    .f2_tag_error_i(f2_result_tag_error[f2_cross]),
    .f2_hits_i(f2_hits),
    .f2_clean_both_i(f2_result[0].done && !f2_result[0].fault && f2_result[1].done &&
                     !f2_result[1].fault),
    .install_replace_i(install_replace),
    .lookup_valid_i(uoc_lookup.valid),
    .lookup_fault_i(uoc_lookup.fault),
    .lookup_line_cross_i(uoc_lookup.line_cross),
    .lookup_line_set_i(uoc_lookup.line_set),
    .lookup_line_way_i(uoc_lookup.line_way),
    .f2_line_set_i({f2_cross ? f2_set_next : f2_set, f2_set}),
    .f2_line_way_i({f2_cross ? f2_way[1] : f2_way[0], f2_way[0]}),
    .next_valid_i(blk.next_valid),
    .next_parcel_i(blk.next_parcel),
    .f2_first_parcel_i(f2_out.data[15:0]),
    .out_count_i(out_count_q),
    .miss_valid_i(u_miss.miss_valid_q),
    .miss_request_i(u_miss.request),
    .demand_alloc_i(demand_alloc),
    .fill_free_two_i(fill_free_two),
    .prefetch_alloc_i(prefetch_alloc),
    .wide_high_i(wide_high_q),
    .blk_fault_tval_i(blk.fault_tval),
    .blk_wide_i(out_q[0].wide)
);
