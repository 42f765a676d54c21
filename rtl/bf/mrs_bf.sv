// Coarse beamformer

module mrs_bf
  import mrs_pkg::*;
#(
  localparam int unsigned INDEX_W = $clog2(N_AZ + N_EL),
  localparam int unsigned AZ_POS_W = $clog2(N_AZ),
  localparam int unsigned EL_POS_W = $clog2(N_EL),
  localparam int unsigned MAG_W = CAL_W - 1,
  localparam int unsigned SHIFT_W = $clog2(MAG_W + 1),
  localparam int unsigned DATA_W = 17,
  localparam int unsigned POWER_W = 32,
  localparam int unsigned RES_DEPTH = 4,
  localparam int unsigned RES_CNT_W = $clog2(RES_DEPTH + 1),
  localparam int unsigned JOB_W = SHIFT_W + NCI_W + DDM_EXP_W,
  localparam int unsigned EL_RES_W = EL_POS_W + FRAC_W
) (
  input logic                clk,
  input logic                rst_n,
        mrs_stage_if.monitor angle_stage,
        mrs_hs_if.sink       elem,
        mrs_hs_if.source     res
);

  // Detection scale and noise, from the start of its transform to its SNR
  typedef struct packed {
    logic [SHIFT_W-1:0]          shift;
    logic [NCI_W-1:0]            noise;
    logic signed [DDM_EXP_W-1:0] ddm_exp;
  } job_t;

  typedef struct packed {
    logic [EL_POS_W-1:0]      beam;
    logic signed [FRAC_W-1:0] frac;
  } el_res_t;

  // Element buffer, two banks
  mrs_elem_t                     elem_in;
  logic                          take;
  logic                          is_az;
  logic          [    MAG_W-1:0] magnitude;
  logic                          wbank_q;
  logic                          rbank_q;
  logic          [          1:0] full_q;
  logic          [    MAG_W-1:0] az_or_q;
  logic          [    MAG_W-1:0] el_or_q;
  logic          [    MAG_W-1:0] az_or_next;
  logic          [    MAG_W-1:0] el_or_next;
  logic          [    MAG_W-1:0] az_or_bank_q      [2];
  logic          [    MAG_W-1:0] el_or_bank_q      [2];
  logic          [    NCI_W-1:0] noise_bank_q      [2];
  logic signed   [DDM_EXP_W-1:0] ddm_exp_bank_q    [2];
  mrs_cplx_cal_t                 el_bank_q         [2] [N_EL];
  mrs_cplx_cal_t                 az_rdata;

  // Transform scheduling
  logic          [ AZ_POS_W-1:0] phase_q;
  logic                          go;
  logic                          run_q;
  logic                          reading;
  logic          [  SHIFT_W-1:0] az_shift;
  logic          [  SHIFT_W-1:0] el_shift;
  logic          [  SHIFT_W-1:0] az_shift_q;
  logic          [  SHIFT_W-1:0] el_shift_q;
  logic                          az_in_valid_q;
  logic          [ AZ_POS_W-1:0] az_in_pos_q;
  logic                          el_in_valid_q;
  logic          [ EL_POS_W-1:0] el_in_pos_q;
  mrs_cplx_cal_t                 el_in_q;
  mrs_cplx_cal_t                 az_in;
  logic          [RES_CNT_W-1:0] jobs_q;
  logic          [RES_CNT_W-1:0] res_count;
  logic                          credit_ok;

  // Azimuth path
  logic                          az_fft_valid;
  logic          [ AZ_POS_W-1:0] az_fft_pos;
  logic signed   [   DATA_W-1:0] az_fft_i;
  logic signed   [   DATA_W-1:0] az_fft_q;
  logic                          az_pow_valid;
  logic          [ AZ_POS_W-1:0] az_pow_pos;
  logic          [  POWER_W-1:0] az_power;
  logic                          peak_valid;
  logic          [ AZ_POS_W-1:0] peak_beam;
  logic          [  POWER_W-1:0] peak_power;
  logic                          snr_valid;
  logic          [    SNR_W-1:0] snr;
  logic          [ AZ_POS_W-1:0] snr_beam;

  // Elevation path
  logic                          el_fft_valid;
  logic          [ EL_POS_W-1:0] el_fft_pos;
  logic signed   [   DATA_W-1:0] el_fft_i;
  logic signed   [   DATA_W-1:0] el_fft_q;
  logic                          el_pow_valid;
  logic          [ EL_POS_W-1:0] el_pow_pos;
  logic          [  POWER_W-1:0] el_power;
  logic                          el_valid;
  el_res_t                       el_result;

  // Side buffers and result
  job_t                          job_in;
  job_t                          job_out;
  logic                          job_out_valid;
  el_res_t                       el_out;
  logic                          el_out_valid;
  mrs_bf_res_t                   res_in;
  logic                          job_in_ready;
  logic                          el_in_ready;
  logic                          res_in_ready;
  logic          [RES_CNT_W-1:0] job_count;
  logic          [RES_CNT_W-1:0] el_count;
  logic                          unused_side_state;

  // Take elements into the write bank
  assign elem_in    = elem.data;
  assign elem.ready = !full_q[wbank_q];
  assign take       = elem.valid && elem.ready;
  assign is_az      = (elem_in.index < INDEX_W'(N_AZ));
  assign magnitude  = mag(elem_in.value.i) | mag(elem_in.value.q);
  assign az_or_next = az_or_q | (is_az ? magnitude : '0);
  assign el_or_next = el_or_q | (is_az ? '0 : magnitude);

  function automatic logic [MAG_W-1:0] mag(input logic signed [CAL_W-1:0] v);
    return v[CAL_W-1] ? ~v[MAG_W-1:0] : v[MAG_W-1:0];
  endfunction

  mrs_ram_1r1w #(
    .DEPTH(2 * N_AZ),
    .WIDTH($bits(mrs_cplx_cal_t))
  ) u_az_buffer (
    .clk  (clk),
    .we   (take && is_az),
    .waddr({wbank_q, elem_in.index[AZ_POS_W-1:0]}),
    .wdata(elem_in.value),
    .re   (reading),
    .raddr({rbank_q, phase_q}),
    .rdata(az_rdata)
  );

  always_ff @(posedge clk) begin
    if (take && !is_az) begin
      el_bank_q[wbank_q][elem_in.index[EL_POS_W-1:0]] <= elem_in.value;
    end
  end

  // Gather the OR of the magnitudes for the block exponents
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      az_or_q <= '0;
      el_or_q <= '0;
    end else if (take) begin
      az_or_q <= elem_in.last ? '0 : az_or_next;
      el_or_q <= elem_in.last ? '0 : el_or_next;
    end
  end

  always_ff @(posedge clk) begin
    if (take && elem_in.last) begin
      az_or_bank_q[wbank_q]   <= az_or_next;
      el_or_bank_q[wbank_q]   <= el_or_next;
      noise_bank_q[wbank_q]   <= elem_in.noise;
      ddm_exp_bank_q[wbank_q] <= elem_in.ddm_exp;
    end
  end

  // Fill and drain the banks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wbank_q <= 1'b0;
      rbank_q <= 1'b0;
      full_q  <= '0;
    end else begin
      if (take && elem_in.last) begin
        wbank_q         <= !wbank_q;
        full_q[wbank_q] <= 1'b1;
      end
      if (reading && (phase_q == '1)) begin
        rbank_q         <= !rbank_q;
        full_q[rbank_q] <= 1'b0;
      end
    end
  end

  // Start a transform only at phase 0, because the delay-feedback stages run
  // freely and take block positions from the phase. A bank must be full and its
  // result must have room.
  assign credit_ok = (res_count + jobs_q) < RES_CNT_W'(RES_DEPTH);
  assign go        = (phase_q == '0) && full_q[rbank_q] && credit_ok;
  assign reading   = (phase_q == '0) ? go : run_q;
  assign az_shift  = bit_length(az_or_bank_q[rbank_q]);
  assign el_shift  = bit_length(el_or_bank_q[rbank_q]);

  function automatic logic [SHIFT_W-1:0] bit_length(input logic [MAG_W-1:0] v);
    logic [SHIFT_W-1:0] length;
    length = '0;
    for (int i = 0; i < MAG_W; i++) begin
      if (v[i]) begin
        length = SHIFT_W'(i + 1);
      end
    end
    return length;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= '0;
      run_q   <= 1'b0;
    end else begin
      phase_q <= phase_q + 1'b1;
      if (phase_q == '0) begin
        run_q <= go;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      az_shift_q <= az_shift;
      el_shift_q <= el_shift;
    end
  end

  // Feed both transforms, the elevation in the first eight cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      az_in_valid_q <= 1'b0;
      az_in_pos_q   <= '0;
      el_in_valid_q <= 1'b0;
      el_in_pos_q   <= '0;
    end else begin
      az_in_valid_q <= reading;
      az_in_pos_q   <= phase_q;
      el_in_valid_q <= reading && (phase_q < AZ_POS_W'(N_EL));
      el_in_pos_q   <= phase_q[EL_POS_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    el_in_q <= el_bank_q[rbank_q][phase_q[EL_POS_W-1:0]];
  end

  assign az_in = az_in_valid_q ? az_rdata : '0;

  mrs_bf_fft #(
    .POINTS(N_AZ)
  ) u_az_fft (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (az_in_valid_q),
    .in_pos   (az_in_pos_q),
    .in_value (az_in),
    .in_shift (az_shift_q),
    .out_valid(az_fft_valid),
    .out_pos  (az_fft_pos),
    .out_i    (az_fft_i),
    .out_q    (az_fft_q)
  );

  mrs_bf_fft #(
    .POINTS(N_EL)
  ) u_el_fft (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (el_in_valid_q),
    .in_pos   (el_in_pos_q),
    .in_value (el_in_valid_q ? el_in_q : '0),
    .in_shift (el_shift_q),
    .out_valid(el_fft_valid),
    .out_pos  (el_fft_pos),
    .out_i    (el_fft_i),
    .out_q    (el_fft_q)
  );

  // Azimuth peak and SNR
  mrs_bf_power #(
    .POS_W (AZ_POS_W),
    .DATA_W(DATA_W)
  ) u_az_power (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (az_fft_valid),
    .in_pos   (az_fft_pos),
    .in_i     (az_fft_i),
    .in_q     (az_fft_q),
    .out_valid(az_pow_valid),
    .out_pos  (az_pow_pos),
    .power    (az_power)
  );

  mrs_bf_azimuth u_azimuth (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (az_pow_valid),
    .in_pos    (az_pow_pos),
    .in_power  (az_power),
    .peak_valid(peak_valid),
    .peak_beam (peak_beam),
    .peak_power(peak_power)
  );

  mrs_bf_snr #(
    .TAG_W(AZ_POS_W)
  ) u_snr (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (peak_valid),
    .in_power  (peak_power),
    .in_shift  (job_out.shift),
    .in_noise  (job_out.noise),
    .in_ddm_exp(job_out.ddm_exp),
    .in_tag    (peak_beam),
    .out_valid (snr_valid),
    .out_snr   (snr),
    .out_tag   (snr_beam)
  );

  // Elevation peak and refinement
  mrs_bf_power #(
    .POS_W (EL_POS_W),
    .DATA_W(DATA_W)
  ) u_el_power (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (el_fft_valid),
    .in_pos   (el_fft_pos),
    .in_i     (el_fft_i),
    .in_q     (el_fft_q),
    .out_valid(el_pow_valid),
    .out_pos  (el_pow_pos),
    .power    (el_power)
  );

  mrs_bf_elev u_elev (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (el_pow_valid),
    .in_pos   (el_pow_pos),
    .in_power (el_power),
    .out_valid(el_valid),
    .out_beam (el_result.beam),
    .out_frac (el_result.frac)
  );

  // Keep the scale and noise of each started transform for its SNR
  assign job_in.shift   = az_shift;
  assign job_in.noise   = noise_bank_q[rbank_q];
  assign job_in.ddm_exp = ddm_exp_bank_q[rbank_q];

  mrs_fifo #(
    .WIDTH(JOB_W),
    .DEPTH(RES_DEPTH)
  ) u_job_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (go),
    .in_ready (job_in_ready),
    .in_data  (job_in),
    .out_valid(job_out_valid),
    .out_ready(peak_valid),
    .out_data (job_out),
    .count    (job_count)
  );

  // The elevation result of a detection is ready long before its azimuth result
  mrs_fifo #(
    .WIDTH(EL_RES_W),
    .DEPTH(RES_DEPTH)
  ) u_el_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (el_valid),
    .in_ready (el_in_ready),
    .in_data  (el_result),
    .out_valid(el_out_valid),
    .out_ready(snr_valid),
    .out_data (el_out),
    .count    (el_count)
  );

  // Results, with room reserved when the transform started
  assign res_in.az_beam  = snr_beam;
  assign res_in.el_beam  = el_out.beam;
  assign res_in.el_frac  = el_out.frac;
  assign res_in.beam_snr = snr;

  mrs_fifo #(
    .WIDTH($bits(mrs_bf_res_t)),
    .DEPTH(RES_DEPTH)
  ) u_res_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (snr_valid),
    .in_ready (res_in_ready),
    .in_data  (res_in),
    .out_valid(res.valid),
    .out_ready(res.ready),
    .out_data (res.data),
    .count    (res_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_q <= '0;
    end else begin
      jobs_q <= jobs_q + RES_CNT_W'(go) - RES_CNT_W'(snr_valid);
    end
  end

  // The side buffers cannot overflow or run dry because of the result credit,
  // which the checker confirms. A read error needs no action, as its elements
  // are zero.
  assign unused_side_state = ^{job_in_ready, job_out_valid, job_count, el_in_ready, el_out_valid,
                               el_count, res_in_ready, elem_in.read_error};

endmodule
