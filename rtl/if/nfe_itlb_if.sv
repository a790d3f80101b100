interface nfe_itlb_if;
  import nfe_pkg::*;

  // vaddr is looked up in its cycle and answered with the pmp result in the next, in which
  // req is high when the answer is used and a miss may start a walk
  logic req;
  vaddr_t vaddr;
  logic hit;
  logic [PPN_W-1:0] ppn;
  logic fault;
  logic [CAUSE_W-1:0] cause;
  logic [1:0] level;
  logic global_page;

  modport itlb(
      input req,
      input vaddr,
      output hit,
      output ppn,
      output fault,
      output cause,
      output level,
      output global_page
  );

  modport fetch(
      output req,
      output vaddr,
      input hit,
      input ppn,
      input fault,
      input cause,
      input level,
      input global_page
  );
endinterface
