// DDM demultiplexer checker

module mrs_snap_ddm_chk
  import mrs_pkg::*;
#(
  parameter int unsigned ADDR_W = 7
) (
  input logic              clk,
  input logic              rst_n,
  input logic              frame_start,
  input logic              enable,
  input logic [  TX_W-1:0] rows,
  input logic [       1:0] busy,
  input logic [       1:0] summed,
  input logic [       1:0] ready,
  input logic              lanes,
  input logic              lanes_start,
  input logic              lane_half,
  input logic              pair_read,
  input logic [  TX_W-1:0] pair_index,
  input logic              row_valid,
  input logic              row_writing,
  input logic              ram_we,
  input logic [ADDR_W-1:0] ram_waddr,
  input logic              done,
  input logic              done_half,
  input logic              measure,
  input logic              measure_start,
  input logic              measure_half,
  input logic              power_re,
  input logic [ADDR_W-1:0] power_raddr,
  input logic              pick_done,
  input logic [  TX_W-1:0] rotation,
  input logic              cal_read,
  input logic              cal_half,
  input logic              head_taken,
  input logic              head_half,
  input logic              release_valid,
  input logic              release_half
);

  logic write_half;
  logic power_half;

  assign write_half = ram_waddr[ADDR_W-1];
  assign power_half = power_raddr[ADDR_W-1];

  // Only DDM snapshots enter the lanes, one block of the M slots per read
  a_lanes_ddm :
  assert property (@(posedge clk) disable iff (!rst_n) lanes || pair_read |-> enable);
  a_pair_index :
  assert property (@(posedge clk) disable iff (!rst_n) pair_read |-> pair_index < rows);

  // A half is taken only when free, and its states follow in order
  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_start |-> !busy[lane_half]);
  for (genvar h = 0; h < 2; h++) begin : g_half
    a_summed_busy :
    assert property (@(posedge clk) disable iff (!rst_n) summed[h] |-> busy[h] && !ready[h]);
    a_ready_busy :
    assert property (@(posedge clk) disable iff (!rst_n) ready[h] |-> busy[h]);
  end

  // No word is written to a half that is summed, measured or read out
  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    ram_we |-> busy[write_half] && !summed[write_half] && !ready[write_half]
               && !(measure && measure_half == write_half));
  a_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    done |-> busy[done_half] && !summed[done_half] && !ready[done_half]);

  // The rows of the lanes never overlap in the row stage
  a_row_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> !row_writing);

  // Band power reads only a summed half, and never with a calibration read
  a_measure_summed :
  assert property (@(posedge clk) disable iff (!rst_n) measure_start |-> summed[measure_half]);
  a_power_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    power_re |-> measure && power_half == measure_half && busy[power_half] && !ready[power_half]);
  a_port_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(power_re && cal_read));

  // The rotation names one of the M bands
  a_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) pick_done |-> measure && rotation < rows);

  // Calibration reads a half only once its result is complete, and frees it after
  a_cal_ready :
  assert property (@(posedge clk) disable iff (!rst_n) cal_read |-> ready[cal_half]);
  a_head_ready :
  assert property (@(posedge clk) disable iff (!rst_n) head_taken |-> ready[head_half]);
  a_release_ready :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> ready[release_half]);

  // A new angle stage finds every half free
  a_idle_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_start |-> busy == '0 && summed == '0 && ready == '0 && !lanes && !measure);

endmodule
