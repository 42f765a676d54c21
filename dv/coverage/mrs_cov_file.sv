// Coverage file of each test process

module mrs_cov_file;

  import "DPI-C" function void mrs_cov_file_unique();

  // Name the file before the test runs, so that every process keeps its own
  initial mrs_cov_file_unique();

endmodule
