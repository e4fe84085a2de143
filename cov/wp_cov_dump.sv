// Coverage dump at end of simulation

module wp_cov_dump;
  import "DPI-C" function void wp_cov_write();

  final wp_cov_write();
endmodule

bind wp_noc wp_cov_dump u_cov_dump ();
