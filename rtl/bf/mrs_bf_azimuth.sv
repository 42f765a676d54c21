// Azimuth beam peak

module mrs_bf_azimuth
  import mrs_pkg::*;
#(
  localparam int unsigned POS_W   = $clog2(N_AZ),
  localparam int unsigned POWER_W = 32
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic               in_valid,
  input  logic [  POS_W-1:0] in_pos,
  input  logic [POWER_W-1:0] in_power,
  output logic               peak_valid,
  output logic [  POS_W-1:0] peak_beam,
  output logic [POWER_W-1:0] peak_power
);

  logic [  POS_W-1:0] beam;
  logic               take;
  logic [  POS_W-1:0] best_beam_q;
  logic [POWER_W-1:0] best_power_q;
  logic               done_q;

  // Beams leave the transform in bit-reversed order
  always_comb begin
    for (int i = 0; i < POS_W; i++) begin
      beam[i] = in_pos[POS_W-1-i];
    end
  end

  // Keep the strongest beam, the lowest index among equals
  assign take = (in_pos == '0) || (in_power > best_power_q)
             || ((in_power == best_power_q) && (beam < best_beam_q));

  always_ff @(posedge clk) begin
    if (in_valid && take) begin
      best_beam_q  <= beam;
      best_power_q <= in_power;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= in_valid && (in_pos == POS_W'(N_AZ - 1));
    end
  end

  assign peak_valid = done_q;
  assign peak_beam  = best_beam_q;
  assign peak_power = best_power_q;

endmodule
