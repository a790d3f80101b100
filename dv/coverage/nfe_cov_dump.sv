// the harness owns its simulation context, so coverage is written from a final block
module nfe_cov_dump;
  import "DPI-C" context function void nfe_cov_write();

  final nfe_cov_write();
endmodule

bind nfe_top nfe_cov_dump u_cov_dump ();
