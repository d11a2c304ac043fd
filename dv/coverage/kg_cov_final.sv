module kg_cov_final;

  import "DPI-C" function void kg_cov_write();

  final kg_cov_write();

endmodule

bind kg_top kg_cov_final u_cov_final ();
