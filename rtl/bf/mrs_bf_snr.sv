// Beam SNR against the CFAR noise estimate

module mrs_bf_snr
  import mrs_pkg::*;
#(
  parameter int unsigned TAG_W = 6,
  localparam int unsigned POWER_W = 32,
  localparam int unsigned SHIFT_W = 5,
  localparam int unsigned SCALE_W = SHIFT_W + 2,
  localparam int unsigned SCALE_FRAC = 5,
  localparam int unsigned P_LOG_W = 10,
  localparam int unsigned N_LOG_W = 9,
  localparam int unsigned SUM_W = 12,
  localparam int signed SCALE_OFFSET = 352
) (
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        in_valid,
  input  logic        [  POWER_W-1:0] in_power,
  input  logic        [  SHIFT_W-1:0] in_shift,
  input  logic        [    NCI_W-1:0] in_noise,
  input  logic signed [DDM_EXP_W-1:0] in_ddm_exp,
  input  logic        [    TAG_W-1:0] in_tag,
  output logic                        out_valid,
  output logic        [    SNR_W-1:0] out_snr,
  output logic        [    TAG_W-1:0] out_tag
);

  logic        [NCI_EXP_W-1:0] noise_exp;
  logic        [ NCI_MANT_W:0] noise_base;
  logic        [  P_LOG_W-1:0] power_log;
  logic        [  N_LOG_W-1:0] base_log;

  logic                        log_valid_q;
  logic        [  P_LOG_W-1:0] power_log_q;
  logic        [  N_LOG_W-1:0] base_log_q;
  logic        [NCI_EXP_W-1:0] noise_exp_q;
  logic signed [  SCALE_W-1:0] scale_q;
  logic                        zero_q;
  logic        [    TAG_W-1:0] log_tag_q;
  logic signed [    SUM_W-1:0] sum;

  logic                        snr_valid_q;
  logic        [    SNR_W-1:0] snr_q;
  logic        [    TAG_W-1:0] snr_tag_q;

  // Noise entry as a 12-bit base times 2^(e - 1)
  assign noise_exp  = in_noise[NCI_W-1-:NCI_EXP_W];
  assign noise_base = {noise_exp != '0, in_noise[NCI_MANT_W-1:0]};

  mrs_log2 #(
    .IN_W(POWER_W)
  ) u_power_log (
    .value(in_power),
    .log2 (power_log)
  );

  mrs_log2 #(
    .IN_W(NCI_MANT_W + 1)
  ) u_noise_log (
    .value(noise_base),
    .log2 (base_log)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_valid_q <= 1'b0;
    end else begin
      log_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    power_log_q <= power_log;
    base_log_q  <= base_log;
    noise_exp_q <= noise_exp;
    scale_q     <= signed'(SCALE_W'(in_shift)) + SCALE_W'(in_ddm_exp);
    zero_q      <= (in_power == '0);
    log_tag_q   <= in_tag;
  end

  // L(P) + 32 (e + e_d) + 128 - L(noise), with e = B - 15
  assign sum = SUM_W'(power_log_q) + (SUM_W'(scale_q) <<< SCALE_FRAC) - SUM_W'(SCALE_OFFSET)
             - SUM_W'(base_log_q)
             - ((noise_exp_q == '0) ? '0 : SUM_W'({noise_exp_q - 1'b1, 4'b0}));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snr_valid_q <= 1'b0;
    end else begin
      snr_valid_q <= log_valid_q;
    end
  end

  // Clamp to the SNR field
  always_ff @(posedge clk) begin
    if (zero_q || (sum < 0)) begin
      snr_q <= '0;
    end else if (sum > SUM_W'((1 << SNR_W) - 1)) begin
      snr_q <= '1;
    end else begin
      snr_q <= SNR_W'(sum);
    end
    snr_tag_q <= log_tag_q;
  end

  assign out_valid = snr_valid_q;
  assign out_snr   = snr_q;
  assign out_tag   = snr_tag_q;

endmodule
