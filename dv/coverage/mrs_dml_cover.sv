// DML1 cover points

module mrs_dml_cover (
  input logic clk,
  input logic rst_n,
  input logic done,
  input logic read_error,
  input logic edge_hit,
  input logic wanted,
  input logic below_cap
);

  // A single target's argmax at steering index 0 or 255
  target_beyond_grid_edge: cover property (@(posedge clk) disable iff (!rst_n)
    done && !read_error && edge_hit);

  two_target_request: cover property (@(posedge clk) disable iff (!rst_n)
    done && !read_error && wanted && below_cap);

  dml2_request_cap_reached: cover property (@(posedge clk) disable iff (!rst_n)
    done && !read_error && wanted && !below_cap);

endmodule
