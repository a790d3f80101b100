module nfe_fill_monitor
  import nfe_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    input logic [IC_FILL_BUFS-1:0] alloc_i,
    input logic [IC_FILL_BUFS-1:0][FTQ_IDX_W-1:0] alloc_ftq_idx_i
);

  import "DPI-C" function void nfe_fill_dpi_present();

  import "DPI-C" function void nfe_fill_dpi_alloc(
    input int unsigned buffer,
    input int unsigned ftq_idx
  );

  initial nfe_fill_dpi_present();

  always @(posedge clk_i) begin
    if (!rst_i) begin
      for (int i = 0; i < IC_FILL_BUFS; i++) begin
        if (alloc_i[i]) nfe_fill_dpi_alloc(i, 32'(alloc_ftq_idx_i[i]));
      end
    end
  end

endmodule

bind nfe_top nfe_fill_monitor u_fill_monitor (
    .clk_i(clk_i),
    .rst_i(rst_i),
    .alloc_i(u_icache_fill_if.alloc),
    .alloc_ftq_idx_i(u_icache_fill_if.alloc_ftq_idx)
);
