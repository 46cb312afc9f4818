// Coverage data writer

module mfrb_cov_dump;

  import "DPI-C" function void mfrb_cov_write();

  // Write the counts once the harness calls final
  final mfrb_cov_write();

endmodule
