module nfe_ubtb
  import nfe_pkg::*;
#(
    localparam int unsigned IDX_W = $clog2(UBTB_ENTRIES)
) (
    input logic clk_i,
    input logic rst_i,

    // lookup of the s0 block
    input vaddr_t lookup_start_i,
    input logic lookup_used_i,
    output logic hit_o,
    output logic [IDX_W-1:0] hit_idx_o,
    output logic [OFF_W-1:0] end_off_o,
    output logic taken_o,
    output vaddr_t target_o,
    output logic [HIST_CNT_W-1:0] hist_cnt_o,
    output logic hist_taken_o,

    // write of an s1 override
    input logic wr_i,
    input logic wr_hit_i,
    input logic [IDX_W-1:0] wr_hit_idx_i,
    input vaddr_t wr_start_i,
    input logic [OFF_W-1:0] wr_end_off_i,
    input logic wr_taken_i,
    input vaddr_t wr_target_i,
    input logic [HIST_CNT_W-1:0] wr_hist_cnt_i,
    input logic wr_hist_taken_i
);

  typedef struct packed {
    vaddr_t start;
    logic [OFF_W-1:0] end_off;
    logic taken;
    vaddr_t target;
    logic [HIST_CNT_W-1:0] hist_cnt;
    logic hist_taken;
  } ubtb_entry_t;

  localparam int unsigned TREE_NODES = UBTB_ENTRIES - 1;

  logic [UBTB_ENTRIES-1:0] valid_q;
  ubtb_entry_t entry_q[UBTB_ENTRIES];
  logic [TREE_NODES-1:0] plru_q;

  logic [UBTB_ENTRIES-1:0] match;
  ubtb_entry_t hit_entry;

  logic any_free;
  logic [IDX_W-1:0] free_idx;
  logic [IDX_W-1:0] plru_idx;
  logic [IDX_W-1:0] wr_idx;

  logic touch;
  logic [IDX_W-1:0] touch_idx;
  logic [TREE_NODES-1:0] plru_d;

  // tag match and one-hot select
  always_comb begin
    hit_entry = '0;
    hit_idx_o = '0;
    for (int i = 0; i < UBTB_ENTRIES; i++) begin
      match[i] = valid_q[i] && (entry_q[i].start == lookup_start_i);
    end
    for (int i = 0; i < UBTB_ENTRIES; i++) begin
      if (match[i]) begin
        hit_entry = hit_entry | entry_q[i];
        hit_idx_o = hit_idx_o | IDX_W'(i);
      end
    end
  end

  assign hit_o = |match;
  assign end_off_o = hit_entry.end_off;
  assign taken_o = hit_entry.taken;
  assign target_o = hit_entry.target;
  assign hist_cnt_o = hit_entry.hist_cnt;
  assign hist_taken_o = hit_entry.hist_taken;

  // victim: lowest free entry, else the tree
  always_comb begin
    any_free = 1'b0;
    free_idx = '0;
    for (int i = UBTB_ENTRIES - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        any_free = 1'b1;
        free_idx = IDX_W'(i);
      end
    end
  end

  always_comb begin
    int unsigned node;
    node = 0;
    plru_idx = '0;
    for (int level = 0; level < IDX_W; level++) begin
      plru_idx[IDX_W-1-level] = plru_q[node];
      node = 2 * node + 1 + int'(plru_q[node]);
    end
  end

  assign wr_idx = wr_hit_i ? wr_hit_idx_i : any_free ? free_idx : plru_idx;

  // tree update, pointing away from the entry used
  assign touch = wr_i || (lookup_used_i && hit_o);
  assign touch_idx = wr_i ? wr_idx : hit_idx_o;

  always_comb begin
    int unsigned node;
    plru_d = plru_q;
    node   = 0;
    for (int level = 0; level < IDX_W; level++) begin
      plru_d[node] = !touch_idx[IDX_W-1-level];
      node = 2 * node + 1 + int'(touch_idx[IDX_W-1-level]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      valid_q <= '0;
      plru_q  <= '0;
    end else begin
      if (wr_i) begin
        valid_q[wr_idx] <= 1'b1;
      end
      if (touch) begin
        plru_q <= plru_d;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_i) begin
      entry_q[wr_idx] <= '{
          start: wr_start_i,
          end_off: wr_end_off_i,
          taken: wr_taken_i,
          target: wr_target_i,
          hist_cnt: wr_hist_cnt_i,
          hist_taken: wr_hist_taken_i
      };
    end
  end

endmodule
