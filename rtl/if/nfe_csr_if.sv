interface nfe_csr_if;
  import nfe_pkg::*;

  logic enable;
  logic [PC_W-1:0] boot_addr;
  logic [63:0] satp;
  logic [1:0] priv;
  logic [PMP_ENTRIES-1:0][7:0] pmpcfg;
  logic [PMP_ENTRIES-1:0][PMP_ADDR_W-1:0] pmpaddr;

  modport top(
      output enable,
      output boot_addr,
      output satp,
      output priv,
      output pmpcfg,
      output pmpaddr
  );

  modport unit(input enable, input boot_addr, input satp, input priv, input pmpcfg, input pmpaddr);
endinterface
