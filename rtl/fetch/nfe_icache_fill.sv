module nfe_icache_fill
  import nfe_pkg::*;
#(
    parameter int unsigned LINE_W = PA_W - 6
) (
    input logic clk_i,
    input logic rst_i,
    input logic fence_i,
    input logic user_i,

    // allocation, both lines of a demand miss first
    input logic [1:0] demand_alloc_i,
    input logic [1:0][LINE_W-1:0] demand_line_i,
    input logic prefetch_alloc_i,
    input logic [LINE_W-1:0] prefetch_line_i,
    output logic free_any_o,
    output logic free_two_o,
    output logic [1:0][AXI_ID_W-1:0] free_id_o,

    // buffers that will install their line, for miss matching
    output logic [IC_FILL_BUFS-1:0] cover_o,
    output logic [IC_FILL_BUFS-1:0][LINE_W-1:0] line_o,

    // completed line, consumed in a cycle with install_ready_i high
    output logic install_valid_o,
    output logic [LINE_W-1:0] install_line_o,
    output logic [IC_LINE_BYTES*8-1:0] install_data_o,
    input logic install_ready_i,

    // a buffer becomes free
    output logic [IC_FILL_BUFS-1:0] release_o,
    output logic [IC_FILL_BUFS-1:0] release_error_o,

    nfe_axi_rd_if.master axi
);

  typedef enum logic [2:0] {
    FILL_FREE,
    FILL_ALLOC,
    FILL_ADDR,
    FILL_READ,
    FILL_FULL
  } fill_e;

  localparam int unsigned BEAT_W = $clog2(AXI_BEATS);

  fill_e [IC_FILL_BUFS-1:0] state_q;
  logic [IC_FILL_BUFS-1:0][LINE_W-1:0] line_q;
  logic [IC_FILL_BUFS-1:0] privileged_q;
  logic [IC_FILL_BUFS-1:0] error_q;
  logic [IC_FILL_BUFS-1:0] discard_q;
  logic [IC_FILL_BUFS-1:0][BEAT_W-1:0] beat_q;
  logic [IC_FILL_BUFS-1:0][AXI_BEATS-1:0][AXI_DATA_W-1:0] data_q;

  logic ar_valid_q;
  logic [AXI_ID_W-1:0] ar_id_q;
  logic rready_q;

  // two lowest free, lowest complete, and waiting for AR in turn
  logic [IC_FILL_BUFS-1:0] free;
  logic [IC_FILL_BUFS-1:0] free_rest;
  logic [IC_FILL_BUFS-1:0] waiting;
  logic [IC_FILL_BUFS-1:0] complete;
  logic waiting_any;
  logic complete_any;
  logic [AXI_ID_W-1:0] waiting_id;
  logic [AXI_ID_W-1:0] complete_id;

  // a line read again after a fence.i waits until the discarded read of it has left the bus
  logic [IC_FILL_BUFS-1:0] behind_discard;

  always_comb begin
    for (int b = 0; b < IC_FILL_BUFS; b++) begin
      behind_discard[b] = 1'b0;
      for (int other = 0; other < IC_FILL_BUFS; other++) begin
        if (other != b && state_q[other] == FILL_READ && discard_q[other] &&
            line_q[other] == line_q[b]) begin
          behind_discard[b] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < IC_FILL_BUFS; b++) begin
      free[b] = state_q[b] == FILL_FREE;
      waiting[b] = (state_q[b] == FILL_ALLOC) && !behind_discard[b];
      complete[b] = (state_q[b] == FILL_FULL) && !discard_q[b];
      cover_o[b] = !free[b] && !discard_q[b];
    end
    free_rest = free & (free - IC_FILL_BUFS'(1));
    free_any_o = |free;
    free_two_o = |free_rest;
    complete_any = |complete;
    free_id_o = '0;
    complete_id = '0;
    for (int b = IC_FILL_BUFS - 1; b >= 0; b--) begin
      if (free[b]) free_id_o[0] = AXI_ID_W'(b);
      if (free_rest[b]) free_id_o[1] = AXI_ID_W'(b);
      if (complete[b]) complete_id = AXI_ID_W'(b);
    end
  end

  assign line_o = line_q;

  // install port
  assign install_valid_o = complete_any;
  assign install_line_o = line_q[complete_id];
  assign install_data_o = data_q[complete_id];

  // read address channel
  logic ar_fire;
  logic ar_load;

  logic [IC_FILL_BUFS-1:0] unused_waiting_grant;

  nfe_arb_rr #(
      .N(IC_FILL_BUFS)
  ) u_ar_arb (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .req_i(waiting),
      .advance_i(ar_load),
      .grant_o(unused_waiting_grant),
      .grant_index_o(waiting_id),
      .grant_any_o(waiting_any)
  );

  assign ar_fire = ar_valid_q && axi.arready;
  assign ar_load = (!ar_valid_q || axi.arready) && waiting_any;

  assign axi.arvalid = ar_valid_q && !rst_i;
  assign axi.arid = ar_id_q;
  assign axi.araddr = {line_q[ar_id_q], 6'b0};
  assign axi.arlen = 8'(AXI_BEATS - 1);
  assign axi.arsize = 3'($clog2(AXI_DATA_W / 8));
  assign axi.arburst = 2'b01;
  assign axi.arprot = {1'b1, 1'b1, privileged_q[ar_id_q]};
  assign axi.arcache = 4'b1111;

  // read data channel, low during reset and the first cycle after it
  logic r_fire;

  assign axi.rready = rready_q && !rst_i;
  assign r_fire = axi.rvalid && axi.rready && (state_q[axi.rid] == FILL_READ);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rready_q <= 1'b0;
      ar_valid_q <= 1'b0;
      ar_id_q <= '0;
    end else begin
      rready_q <= 1'b1;
      if (ar_load) begin
        ar_valid_q <= 1'b1;
        ar_id_q <= waiting_id;
      end else if (ar_fire) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  // buffer states; the second line of a demand miss takes the second free buffer
  logic [1:0] alloc;
  logic [1:0][AXI_ID_W-1:0] alloc_id;
  logic [1:0][LINE_W-1:0] alloc_line;

  always_comb begin
    alloc[0] = (demand_alloc_i[0] || prefetch_alloc_i) && free_any_o;
    alloc_id[0] = free_id_o[0];
    alloc_line[0] = demand_alloc_i[0] ? demand_line_i[0] : prefetch_line_i;
    alloc[1] = demand_alloc_i[1] && (demand_alloc_i[0] ? free_two_o : free_any_o);
    alloc_id[1] = demand_alloc_i[0] ? free_id_o[1] : free_id_o[0];
    alloc_line[1] = demand_line_i[1];
    if (demand_alloc_i[1] && !demand_alloc_i[0]) alloc[0] = 1'b0;
  end

  always_comb begin
    release_o = '0;
    release_error_o = '0;
    for (int b = 0; b < IC_FILL_BUFS; b++) begin
      if (r_fire && axi.rlast && (axi.rid == AXI_ID_W'(b))) begin
        if (error_q[b] || axi.rresp[1] || discard_q[b] || fence_i) begin
          release_o[b] = 1'b1;
          release_error_o[b] = (error_q[b] || axi.rresp[1]) && !discard_q[b] && !fence_i;
        end
      end
      if (state_q[b] == FILL_FULL
          && (discard_q[b] || (install_ready_i && complete_id == AXI_ID_W'(b)))) begin
        release_o[b] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      for (int b = 0; b < IC_FILL_BUFS; b++) begin
        state_q[b] <= FILL_FREE;
        line_q[b] <= '0;
        privileged_q[b] <= 1'b0;
        error_q[b] <= 1'b0;
        discard_q[b] <= 1'b0;
        beat_q[b] <= '0;
      end
    end else begin
      for (int b = 0; b < IC_FILL_BUFS; b++) begin
        if (release_o[b]) state_q[b] <= FILL_FREE;

        // a read issued before a fence.i is never installed
        if (fence_i && (state_q[b] == FILL_READ || state_q[b] == FILL_FULL)) begin
          discard_q[b] <= 1'b1;
        end

        if (r_fire && (axi.rid == AXI_ID_W'(b))) begin
          beat_q[b] <= beat_q[b] + BEAT_W'(1);
          if (axi.rresp[1]) error_q[b] <= 1'b1;
          if (axi.rlast && !release_o[b]) state_q[b] <= FILL_FULL;
        end
      end

      if (ar_load) state_q[waiting_id] <= FILL_ADDR;
      if (ar_fire) state_q[ar_id_q] <= FILL_READ;

      for (int k = 0; k < 2; k++) begin
        if (alloc[k]) begin
          state_q[alloc_id[k]] <= FILL_ALLOC;
          line_q[alloc_id[k]] <= alloc_line[k];
          privileged_q[alloc_id[k]] <= !user_i;
          error_q[alloc_id[k]] <= 1'b0;
          discard_q[alloc_id[k]] <= 1'b0;
          beat_q[alloc_id[k]] <= '0;
        end
      end
    end
  end

  // line data, not reset
  always_ff @(posedge clk_i) begin
    if (r_fire) data_q[axi.rid][beat_q[axi.rid]] <= axi.rdata;
  end

endmodule
