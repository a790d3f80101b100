module nfe_icache_miss
  import nfe_pkg::*;
#(
    parameter int unsigned LINE_W = PA_W - 6
) (
    input logic clk_i,
    input logic rst_i,
    input logic flush_i,
    input logic fence_i,
    input logic stop_i,

    // lines that the tag stage found missing
    input logic [1:0] miss_i,
    input logic [1:0][LINE_W-1:0] miss_line_i,

    // installs, seen one cycle late by a miss raised beside them
    input logic install_valid_i,
    input logic [LINE_W-1:0] install_line_i,

    // fill buffers
    input logic [IC_FILL_BUFS-1:0] cover_i,
    input logic [IC_FILL_BUFS-1:0][LINE_W-1:0] line_i,
    input logic [IC_FILL_BUFS-1:0] release_i,
    input logic [IC_FILL_BUFS-1:0] release_error_i,
    input logic free_any_i,
    input logic free_two_i,
    input logic [1:0][AXI_ID_W-1:0] free_id_i,
    output logic [1:0] alloc_o,
    output logic [1:0][LINE_W-1:0] alloc_line_o,

    // lines of the next tag stage whose fill returned an error
    input logic [1:0][LINE_W-1:0] check_line_i,
    output logic [1:0] error_o,

    output logic busy_o
);

  typedef logic [LINE_W-1:0] line_t;

  logic [1:0] miss_valid_q;
  line_t [1:0] miss_line_q;
  logic [1:0] wait_valid_q;
  logic [1:0][AXI_ID_W-1:0] wait_id_q;
  line_t [1:0] wait_line_q;
  logic [1:0] error_valid_q;
  line_t [1:0] error_line_q;
  logic last_install_valid_q;
  line_t last_install_line_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      last_install_valid_q <= 1'b0;
      last_install_line_q  <= '0;
    end else begin
      last_install_valid_q <= install_valid_i && !fence_i;
      last_install_line_q  <= install_line_i;
    end
  end

  // a miss waits on a buffer that will install its line, else takes a new one
  logic [1:0] matched;
  logic [1:0][AXI_ID_W-1:0] match_id;
  logic [1:0] installed;
  logic [1:0] request;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      matched[k]  = 1'b0;
      match_id[k] = '0;
      for (int b = 0; b < IC_FILL_BUFS; b++) begin
        if (cover_i[b] && (line_i[b] == miss_line_q[k])) begin
          matched[k]  = 1'b1;
          match_id[k] = AXI_ID_W'(b);
        end
      end
      installed[k] = last_install_valid_q && (last_install_line_q == miss_line_q[k]);
      request[k]   = miss_valid_q[k] && !installed[k] && !matched[k] && !flush_i;
    end
  end

  // both lines of a block are requested in the same cycle when two buffers are free
  assign alloc_o[0]   = request[0] && free_any_i;
  assign alloc_o[1]   = request[1] && (request[0] ? free_two_i : free_any_i);
  assign alloc_line_o = miss_line_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      miss_valid_q <= '0;
      miss_line_q <= '0;
      wait_valid_q <= '0;
      wait_id_q <= '0;
      wait_line_q <= '0;
      error_valid_q <= '0;
      error_line_q <= '0;
    end else if (flush_i) begin
      miss_valid_q  <= '0;
      wait_valid_q  <= '0;
      error_valid_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (miss_i[k]) begin
          miss_valid_q[k] <= 1'b1;
          miss_line_q[k]  <= miss_line_i[k];
        end else if (miss_valid_q[k]) begin
          if (installed[k]) begin
            miss_valid_q[k] <= 1'b0;
          end else if (matched[k]) begin
            miss_valid_q[k] <= 1'b0;
            if (release_i[match_id[k]]) begin
              if (release_error_i[match_id[k]]) begin
                error_valid_q[k] <= 1'b1;
                error_line_q[k]  <= miss_line_q[k];
              end
            end else begin
              wait_valid_q[k] <= 1'b1;
              wait_id_q[k] <= match_id[k];
              wait_line_q[k] <= miss_line_q[k];
            end
          end else if (alloc_o[k]) begin
            miss_valid_q[k] <= 1'b0;
            wait_valid_q[k] <= 1'b1;
            wait_id_q[k] <= (k == 1 && request[0]) ? free_id_i[1] : free_id_i[0];
            wait_line_q[k] <= miss_line_q[k];
          end
        end

        if (wait_valid_q[k] && release_i[wait_id_q[k]]) begin
          wait_valid_q[k] <= 1'b0;
          if (release_error_i[wait_id_q[k]]) begin
            error_valid_q[k] <= 1'b1;
            error_line_q[k]  <= wait_line_q[k];
          end
        end
      end

      if (stop_i) error_valid_q <= '0;
    end
  end

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      error_o[r] = 1'b0;
      for (int k = 0; k < 2; k++) begin
        if (error_valid_q[k] && (error_line_q[k] == check_line_i[r])) error_o[r] = 1'b1;
      end
    end
  end

  assign busy_o = (|miss_valid_q) || (|wait_valid_q);

endmodule
