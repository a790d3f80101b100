interface nfe_l2tlb_if;
  import nfe_pkg::*;

  logic req_valid;
  logic req_ready;
  logic [VPN_W-1:0] req_vpn;
  logic [ASID_W-1:0] req_asid;

  logic resp_valid;
  logic [PPN_W-1:0] resp_ppn;
  logic [1:0] resp_level;
  logic [7:0] resp_perm;
  logic resp_page_fault;
  logic resp_access_fault;

  modport itlb(
      output req_valid,
      input req_ready,
      output req_vpn,
      output req_asid,
      input resp_valid,
      input resp_ppn,
      input resp_level,
      input resp_perm,
      input resp_page_fault,
      input resp_access_fault
  );

  modport walker(
      input req_valid,
      output req_ready,
      input req_vpn,
      input req_asid,
      output resp_valid,
      output resp_ppn,
      output resp_level,
      output resp_perm,
      output resp_page_fault,
      output resp_access_fault
  );
endinterface
