module ila_cover_file;

  import "DPI-C" function void ila_cover_file();

  initial ila_cover_file();

endmodule
