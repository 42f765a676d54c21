// Doppler delay-commutator between butterfly stages

module mrs_doppler_shuffle
  import mrs_doppler_pkg::*;
#(
  parameter int unsigned DELAY = 32
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   in_valid,
  input  logic       [TAU_W-1:0] in_tau,
  input  mrs_dlane_t             in_data,
  output logic                   out_valid,
  output logic       [TAU_W-1:0] out_tau,
  output mrs_dlane_t             out_data
);

  localparam int unsigned PHASE_BIT = $clog2(DELAY);

  mrs_dsample_t [LANES-1:0] lower_delay  [DELAY];
  mrs_dsample_t [LANES-1:0] upper_delay  [DELAY];
  logic         [DELAY-1:0] valid_delay;
  mrs_dsample_t [LANES-1:0] switch_upper;
  mrs_dsample_t [LANES-1:0] switch_lower;
  logic                     swap;

  // Swap the rails in the second half of every span of 2 DELAY samples
  assign swap = in_tau[PHASE_BIT];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (swap) begin
        switch_upper[lane] = lower_delay[DELAY-1][lane];
        switch_lower[lane] = in_data[lane][0];
      end else begin
        switch_upper[lane] = in_data[lane][0];
        switch_lower[lane] = lower_delay[DELAY-1][lane];
      end
    end
  end

  // Delay the lower input and the upper switch output
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      lower_delay[0][lane] <= in_data[lane][1];
    end
    upper_delay[0] <= switch_upper;
    for (int slot = 1; slot < DELAY; slot++) begin
      lower_delay[slot] <= lower_delay[slot-1];
      upper_delay[slot] <= upper_delay[slot-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_delay <= '0;
    end else begin
      valid_delay <= DELAY'({valid_delay, in_valid});
    end
  end

  // Pair samples DELAY apart
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      out_data[lane][0] = upper_delay[DELAY-1][lane];
      out_data[lane][1] = switch_lower[lane];
    end
  end

  assign out_valid = valid_delay[DELAY-1];
  assign out_tau   = in_tau - TAU_W'(DELAY);

endmodule
