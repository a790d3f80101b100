interface nfe_inval_if;
  import nfe_pkg::*;

  logic valid;
  logic [IC_SET_W-1:0] set;
  logic [IC_WAY_W-1:0] way;
  logic all;

  modport icache(output valid, output set, output way, output all);

  modport uoc(input valid, input set, input way, input all);
endinterface
