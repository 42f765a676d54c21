// Velocity rotation checker

module mrs_snap_vel_chk
  import mrs_pkg::*;
#(
  parameter int unsigned TAG_W   = 1,
  parameter int unsigned LATENCY = 9
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic                    channel_valid,
  input logic                    rotate,
  input mrs_cplx16_t             sample,
  input logic        [TAG_W-1:0] tag,
  input logic                    out_valid,
  input mrs_cplx16_t             out_sample,
  input logic        [TAG_W-1:0] out_tag
);

  logic        [LATENCY:0] valid_q;
  logic                    rotate_q;
  logic                    rotate_delay_q[LATENCY];
  mrs_cplx16_t             sample_q      [LATENCY];
  logic        [TAG_W-1:0] tag_q         [LATENCY];
  logic                    expect_rotate;
  mrs_cplx16_t             expect_sample;
  logic        [TAG_W-1:0] expect_tag;

  // Delay the inputs by the rotation's latency; the flag comes with the
  // channel, one cycle ahead of the sample
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-1:0], channel_valid};
    end
  end

  always_ff @(posedge clk) begin
    rotate_q          <= rotate;
    rotate_delay_q[0] <= rotate_q;
    sample_q[0]       <= sample;
    tag_q[0]          <= tag;
    for (int stage = 1; stage < LATENCY; stage++) begin
      rotate_delay_q[stage] <= rotate_delay_q[stage-1];
      sample_q[stage]       <= sample_q[stage-1];
      tag_q[stage]          <= tag_q[stage-1];
    end
  end

  assign expect_rotate = rotate_delay_q[LATENCY-1];
  assign expect_sample = sample_q[LATENCY-1];
  assign expect_tag    = tag_q[LATENCY-1];

  // Every element leaves after the same latency, so one enters every cycle
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == valid_q[LATENCY]);

  // The side data and coefficient pass unchanged
  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_tag == expect_tag);

  // An element outside the rotation passes bit for bit
  a_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !expect_rotate |-> out_sample == expect_sample);

  // A rotated zero stays zero
  a_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && expect_sample == '0 |-> out_sample == '0);

endmodule
