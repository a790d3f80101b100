module nfe_ras_ind
  import nfe_pkg::*;
(
    input logic clk_i,
    input logic rst_i,

    // update by the s1 final prediction
    input logic   push_i,
    input logic   pop_i,
    input vaddr_t push_addr_i,

    // repair from an entry snapshot
    input logic   repair_i,
    input snap_t  repair_snap_i,
    input logic   repair_push_i,
    input logic   repair_pop_i,
    input vaddr_t repair_addr_i,

    // top for a predicted return, and the state after this cycle's update
    output vaddr_t top_o,
    output snap_t  snap_o
);

  logic [RAS_PTR_W-1:0] ptr_q;
  vaddr_t stack_q[RAS_ENTRIES];

  logic [RAS_PTR_W-1:0] ptr_up;
  logic [RAS_PTR_W-1:0] ptr_down;
  logic [RAS_PTR_W-1:0] repair_up;
  logic [RAS_PTR_W-1:0] repair_down;

  assign ptr_up = ptr_q + 1'b1;
  assign ptr_down = ptr_q - 1'b1;
  assign repair_up = repair_snap_i.ras_ptr + 1'b1;
  assign repair_down = repair_snap_i.ras_ptr - 1'b1;

  assign top_o = stack_q[ptr_q];

  // bypass of this cycle's update into the next snapshot
  always_comb begin
    if (push_i) begin
      snap_o = '{ras_ptr: ptr_up, ras_top: push_addr_i};
    end else if (pop_i) begin
      snap_o = '{ras_ptr: ptr_down, ras_top: stack_q[ptr_down]};
    end else begin
      snap_o = '{ras_ptr: ptr_q, ras_top: top_o};
    end
  end

  // entries are cleared at reset so that a snapshot never carries an unknown top
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ptr_q <= '0;
      for (int i = 0; i < RAS_ENTRIES; i++) begin
        stack_q[i] <= '0;
      end
    end else if (repair_i) begin
      stack_q[repair_snap_i.ras_ptr] <= repair_snap_i.ras_top;
      if (repair_push_i) begin
        ptr_q <= repair_up;
        stack_q[repair_up] <= repair_addr_i;
      end else if (repair_pop_i) begin
        ptr_q <= repair_down;
      end else begin
        ptr_q <= repair_snap_i.ras_ptr;
      end
    end else if (push_i) begin
      ptr_q <= ptr_up;
      stack_q[ptr_up] <= push_addr_i;
    end else if (pop_i) begin
      ptr_q <= ptr_down;
    end
  end

endmodule
