// Snapshot element buffers of the three consumers

module mrs_snap_out
  import mrs_pkg::*;
#(
  parameter  int unsigned DEPTH = 16,
  localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        push,
  input  mrs_elem_t                   elem,
         mrs_hs_if.source             bf_elem,
         mrs_hs_if.source             dml_elem,
         mrs_hs_if.source             el_elem,
  output logic                        bf_in_ready,
  output logic                        dml_in_ready,
  output logic                        el_in_ready,
  output logic            [CNT_W-1:0] bf_count,
  output logic            [CNT_W-1:0] dml_count,
  output logic            [CNT_W-1:0] el_count
);

  mrs_fifo #(
    .WIDTH($bits(mrs_elem_t)),
    .DEPTH(DEPTH)
  ) u_bf_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (push),
    .in_ready (bf_in_ready),
    .in_data  (elem),
    .out_valid(bf_elem.valid),
    .out_ready(bf_elem.ready),
    .out_data (bf_elem.data),
    .count    (bf_count)
  );

  mrs_fifo #(
    .WIDTH($bits(mrs_elem_t)),
    .DEPTH(DEPTH)
  ) u_dml_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (push),
    .in_ready (dml_in_ready),
    .in_data  (elem),
    .out_valid(dml_elem.valid),
    .out_ready(dml_elem.ready),
    .out_data (dml_elem.data),
    .count    (dml_count)
  );

  mrs_fifo #(
    .WIDTH($bits(mrs_elem_t)),
    .DEPTH(DEPTH)
  ) u_el_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (push),
    .in_ready (el_in_ready),
    .in_data  (elem),
    .out_valid(el_elem.valid),
    .out_ready(el_elem.ready),
    .out_data (el_elem.data),
    .count    (el_count)
  );

endmodule
