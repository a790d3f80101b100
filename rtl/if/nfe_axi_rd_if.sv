interface nfe_axi_rd_if;
  import nfe_pkg::*;

  logic arvalid;
  logic arready;
  paddr_t araddr;
  logic [AXI_ID_W-1:0] arid;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [2:0] arprot;
  logic [3:0] arcache;

  logic rvalid;
  logic rready;
  logic [AXI_DATA_W-1:0] rdata;
  logic [AXI_ID_W-1:0] rid;
  logic [1:0] rresp;
  logic rlast;

  modport master(
      output arvalid,
      input arready,
      output araddr,
      output arid,
      output arlen,
      output arsize,
      output arburst,
      output arprot,
      output arcache,
      input rvalid,
      output rready,
      input rdata,
      input rid,
      input rresp,
      input rlast
  );

  modport slave(
      input arvalid,
      output arready,
      input araddr,
      input arid,
      input arlen,
      input arsize,
      input arburst,
      input arprot,
      input arcache,
      output rvalid,
      input rready,
      output rdata,
      output rid,
      output rresp,
      output rlast
  );
endinterface
