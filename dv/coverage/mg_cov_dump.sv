// Registers its model with the coverage dump
module mg_cov_dump;
  import "DPI-C" context function void mg_cov_register();

  initial mg_cov_register();
endmodule
