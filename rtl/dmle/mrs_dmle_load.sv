// Elevation subarray intake, block exponent and energy

module mrs_dmle_load
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
  import mrs_dmle_pkg::*;
(
  input  logic                                    clk,
  input  logic                                    rst_n,
         mrs_hs_if.sink                           elem,
  input  logic          [EL_LEN_W-1:0]            len,
  input  logic          [   TAU_W-1:0]            tau1,
  input  logic          [   TAU_W-1:0]            tau_noise,
  input  logic                                    row_taken,
  output logic                                    row_ready,
  output logic          [  EL_LEN-1:0][CAL_W-1:0] raw_i,
  output logic          [  EL_LEN-1:0][CAL_W-1:0] raw_q,
  output logic signed   [  BEXP_W-1:0]            bexp,
  output logic          [ DML_P_W-1:0]            energy,
  output logic          [ DML_P_W-1:0]            limit1,
  output logic          [ LIMIT_W-1:0]            limit_noise,
  output logic                                    read_error
);

  localparam int unsigned ACC_STAGE = 6;
  localparam int unsigned FINISH = ACC_STAGE + 11;
  localparam int unsigned TM_W = TAU_W + NCI_MANT_FULL_W;
  localparam int unsigned SH_W = 8;
  localparam int unsigned AMOUNT_W = 6;
  localparam int unsigned LEFT_MAX = LIMIT_W;
  localparam int unsigned RIGHT_MAX = TM_W;
  localparam int unsigned WIDE_W = TM_W + LEFT_MAX;
  localparam int unsigned LKSQ_W = 20;
  localparam int unsigned CHUNK_W = 12;
  localparam int unsigned CHUNK_P_W = CHUNK_W + 1 + LKSQ_W + 1;
  localparam int unsigned KY_W = DML_P_W + CHUNK_W + 1;
  localparam int unsigned TOP_SHIFT = 2 * CHUNK_W - KSQ_SHIFT;
  localparam int unsigned HALF_W = DML_P_W / 2;
  localparam int unsigned HALF_P_W = 2 * (HALF_W + 1);
  localparam int unsigned TM_P_W = TAU_W + 1 + NCI_MANT_FULL_W + 1;

  mrs_elem_t in;
  logic      accept;
  logic      full;

  assign in         = elem.data;
  assign accept     = elem.valid && elem.ready;
  assign elem.ready = !full;

  // Hold the detection from its last element until it is taken
  logic [FINISH:0] tail;

  assign tail[0] = accept && in.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail[FINISH:1] <= '0;
    end else begin
      tail[FINISH:1] <= tail[FINISH-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full      <= 1'b0;
      row_ready <= 1'b0;
    end else begin
      if (tail[0]) begin
        full <= 1'b1;
      end else if (row_taken) begin
        full <= 1'b0;
      end
      if (tail[FINISH]) begin
        row_ready <= 1'b1;
      end else if (row_taken) begin
        row_ready <= 1'b0;
      end
    end
  end

  // Store the populated subarray elements and zero the others
  logic                        in_subarray;
  logic                        populated;
  logic        [EL_ELEM_W-1:0] element;
  logic        [    MAG_W-1:0] mag;
  logic        [    MAG_W-1:0] mag_or;
  logic        [    NCI_W-1:0] noise;
  logic signed [DDM_EXP_W-1:0] ddm_exp;

  assign element = in.index[EL_ELEM_W-1:0];
  assign in_subarray = accept && (in.index[6:EL_ELEM_W] == (7 - EL_ELEM_W)'(EL_FIRST >> EL_ELEM_W));
  assign populated = in_subarray && (EL_LEN_W'(element) < len);
  assign mag = (in.value.i[MAG_W-1:0] ^ {MAG_W{in.value.i[CAL_W-1]}})
             | (in.value.q[MAG_W-1:0] ^ {MAG_W{in.value.q[CAL_W-1]}});

  for (genvar k = 0; k < EL_LEN; k++) begin : g_store
    always_ff @(posedge clk) begin
      if (in_subarray && (element == EL_ELEM_W'(k))) begin
        raw_i[k] <= populated ? in.value.i : '0;
        raw_q[k] <= populated ? in.value.q : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept && in.last) begin
      noise   <= in.noise;
      ddm_exp <= in.ddm_exp;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || row_taken) begin
      mag_or     <= '0;
      read_error <= 1'b0;
    end else if (accept) begin
      if (populated) begin
        mag_or <= mag_or | mag;
      end
      read_error <= read_error | in.read_error;
    end
  end

  // Square the populated elements
  logic                    sq_in_v;
  logic signed [CAL_W-1:0] sq_in_i;
  logic signed [CAL_W-1:0] sq_in_q;
  logic        [      2:0] sq_v;
  logic signed [ SQ_W-1:0] sq_i;
  logic signed [ SQ_W-1:0] sq_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sq_in_v <= 1'b0;
      sq_v    <= '0;
    end else begin
      sq_in_v <= populated;
      sq_v    <= {sq_v[1:0], sq_in_v};
    end
  end

  always_ff @(posedge clk) begin
    sq_in_i <= in.value.i;
    sq_in_q <= in.value.q;
  end

  mrs_dml_mul #(
    .A_W(CAL_W),
    .B_W(CAL_W)
  ) u_sq_i (
    .clk(clk),
    .a  (sq_in_i),
    .b  (sq_in_i),
    .p  (sq_i)
  );

  mrs_dml_mul #(
    .A_W(CAL_W),
    .B_W(CAL_W)
  ) u_sq_q (
    .clk(clk),
    .a  (sq_in_q),
    .b  (sq_in_q),
    .p  (sq_q)
  );

  // Accumulate the low and high halves apart
  localparam int unsigned PART_W = SQ_SPLIT + 1;

  logic              part_v;
  logic [PART_W-1:0] part_lo;
  logic [PART_W-1:0] part_hi;
  logic [ ACC_W-1:0] acc_lo;
  logic [ ACC_W-1:0] acc_hi;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_v <= 1'b0;
    end else begin
      part_v <= sq_v[2];
    end
  end

  always_ff @(posedge clk) begin
    part_lo <= PART_W'(sq_i[SQ_SPLIT-1:0]) + PART_W'(sq_q[SQ_SPLIT-1:0]);
    part_hi <= PART_W'(sq_i[SQ_W-1:SQ_SPLIT]) + PART_W'(sq_q[SQ_W-1:SQ_SPLIT]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || row_taken) begin
      acc_lo <= '0;
      acc_hi <= '0;
    end else if (part_v) begin
      acc_lo <= acc_lo + ACC_W'(part_lo);
      acc_hi <= acc_hi + ACC_W'(part_hi);
    end
  end

  // Join the halves and find the block exponent
  logic [EL_E_RAW_W-1:0] e_raw;
  logic [     LEN_W-1:0] mag_len;

  always_comb begin
    mag_len = '0;
    for (int b = 0; b < MAG_W; b++) begin
      if (mag_or[b]) begin
        mag_len = LEN_W'(b + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tail[ACC_STAGE]) begin
      e_raw <= (EL_E_RAW_W'(acc_hi) << SQ_SPLIT) + EL_E_RAW_W'(acc_lo);
      bexp  <= BEXP_W'(signed'(6'(NORM_W - 1) - 6'(mag_len)));
    end
  end

  // The stages below run freely on registers that hold still from the tail
  // until the next detection's tail, and row_ready waits for the slowest path.

  // Bring the energy to the normalized scale
  logic [EL_E_NORM_W-1:0] e_norm;
  logic [        LEN_W:0] shift_left;
  logic [        LEN_W:0] shift_right;

  assign shift_left  = bexp[BEXP_W-1] ? '0 : {bexp, 1'b0};
  assign shift_right = bexp[BEXP_W-1] ? (LEN_W + 1)'(-{bexp, 1'b0}) : '0;

  always_ff @(posedge clk) begin
    if (bexp[BEXP_W-1]) begin
      e_norm <= EL_E_NORM_W'(e_raw >> shift_right);
    end else begin
      e_norm <= EL_E_NORM_W'(e_raw) << shift_left;
    end
  end

  // Scale by L times the squared CORDIC gain, in three chunks of the energy
  logic        [   LKSQ_W-1:0] lksq;
  logic signed [CHUNK_P_W-1:0] kp0;
  logic signed [CHUNK_P_W-1:0] kp1;
  logic signed [CHUNK_P_W-1:0] kp2;

  always_ff @(posedge clk) begin
    lksq <= LKSQ_W'(len) * LKSQ_W'(KSQ);
  end

  mrs_dml_mul #(
    .A_W(CHUNK_W + 1),
    .B_W(LKSQ_W + 1)
  ) u_kp0 (
    .clk(clk),
    .a  ({1'b0, e_norm[CHUNK_W-1:0]}),
    .b  ({1'b0, lksq}),
    .p  (kp0)
  );

  mrs_dml_mul #(
    .A_W(CHUNK_W + 1),
    .B_W(LKSQ_W + 1)
  ) u_kp1 (
    .clk(clk),
    .a  ({1'b0, e_norm[2*CHUNK_W-1:CHUNK_W]}),
    .b  ({1'b0, lksq}),
    .p  (kp1)
  );

  mrs_dml_mul #(
    .A_W(CHUNK_W + 1),
    .B_W(LKSQ_W + 1)
  ) u_kp2 (
    .clk(clk),
    .a  ({1'b0, CHUNK_W'(e_norm[EL_E_NORM_W-1:2*CHUNK_W])}),
    .b  ({1'b0, lksq}),
    .p  (kp2)
  );

  logic [KY_W-1:0] ky;
  logic [DML_P_W-1:0] kp2_q;

  always_ff @(posedge clk) begin
    ky    <= (KY_W'(kp1[DML_P_W-1:0]) << CHUNK_W) + KY_W'(kp0[DML_P_W-1:0]);
    kp2_q <= kp2[DML_P_W-1:0];
  end

  always_ff @(posedge clk) begin
    energy <= DML_P_W'(ky >> KSQ_SHIFT) + (kp2_q << TOP_SHIFT);
  end

  // Energy term of the residual test
  logic signed [HALF_P_W-1:0] t1_hi;
  logic signed [HALF_P_W-1:0] t1_lo;

  mrs_dml_mul #(
    .A_W(HALF_W + 1),
    .B_W(TAU_W + 1)
  ) u_t1_hi (
    .clk(clk),
    .a  ({1'b0, energy[DML_P_W-1:HALF_W]}),
    .b  ({1'b0, tau1}),
    .p  (t1_hi)
  );

  mrs_dml_mul #(
    .A_W(HALF_W + 1),
    .B_W(TAU_W + 1)
  ) u_t1_lo (
    .clk(clk),
    .a  ({1'b0, energy[HALF_W-1:0]}),
    .b  ({1'b0, tau1}),
    .p  (t1_lo)
  );

  always_ff @(posedge clk) begin
    limit1 <= t1_hi[DML_P_W-1:0] + DML_P_W'(t1_lo[DML_P_W-1:HALF_W]);
  end

  // Decode the noise entry and fold in both exponents
  logic        [      NCI_EXP_W-1:0] nci_exp;
  logic        [NCI_MANT_FULL_W-1:0] nci_mant;
  logic        [           SH_W-1:0] nci_shift;
  logic signed [           SH_W-1:0] noise_offset;
  logic signed [           SH_W-1:0] noise_shift;

  assign nci_exp = noise[NCI_W-1:NCI_MANT_W];
  assign nci_mant = (nci_exp == '0) ? {1'b0, noise[NCI_MANT_W-1:0]} : {1'b1, noise[NCI_MANT_W-1:0]};
  assign nci_shift = (nci_exp == '0) ? '0 : SH_W'(nci_exp) - SH_W'(1);

  always_ff @(posedge clk) begin
    noise_offset <= signed'(nci_shift) - (SH_W'(ddm_exp) <<< 1) - SH_W'(TAU_N_FRAC);
    noise_shift  <= noise_offset + (SH_W'(bexp) <<< 1);
  end

  logic signed [TM_P_W-1:0] tm_full;
  logic        [  TM_W-1:0] tm;

  mrs_dml_mul #(
    .A_W(TAU_W + 1),
    .B_W(NCI_MANT_FULL_W + 1)
  ) u_tm (
    .clk(clk),
    .a  ({1'b0, tau_noise}),
    .b  ({1'b0, nci_mant}),
    .p  (tm_full)
  );

  assign tm = tm_full[TM_W-1:0];

  // Clamp the noise shift. Past LEFT_MAX every nonzero product saturates, and
  // past RIGHT_MAX every product is zero, so the clamp keeps the result exact.
  logic                noise_down;
  logic [AMOUNT_W-1:0] noise_amount;
  logic [    SH_W-1:0] noise_rise;
  logic [    SH_W-1:0] noise_drop;
  logic [AMOUNT_W-1:0] left_amount;
  logic [AMOUNT_W-1:0] right_amount;

  assign noise_rise = noise_shift;
  assign noise_drop = SH_W'(-noise_shift);
  assign left_amount = (noise_rise > SH_W'(LEFT_MAX)) ? AMOUNT_W'(LEFT_MAX) : AMOUNT_W'(noise_rise);
  assign right_amount = (noise_drop > SH_W'(RIGHT_MAX)) ? AMOUNT_W'(RIGHT_MAX)
                                                      : AMOUNT_W'(noise_drop);

  always_ff @(posedge clk) begin
    noise_down   <= noise_shift[SH_W-1];
    noise_amount <= noise_shift[SH_W-1] ? right_amount : left_amount;
  end

  // Place the noise term, saturated to LIMIT_W bits
  logic [WIDE_W-1:0] tm_wide;

  assign tm_wide = WIDE_W'(tm) << noise_amount;

  always_ff @(posedge clk) begin
    if (noise_down) begin
      limit_noise <= LIMIT_W'(tm >> noise_amount);
    end else if (tm_wide[WIDE_W-1:LIMIT_W] != '0) begin
      limit_noise <= '1;
    end else begin
      limit_noise <= tm_wide[LIMIT_W-1:0];
    end
  end

  // High bits that the bounded values leave clear
  logic unused_high;

  assign unused_high = ^{kp0[CHUNK_P_W-1:DML_P_W], kp1[CHUNK_P_W-1:DML_P_W],
                         kp2[CHUNK_P_W-1:DML_P_W], t1_hi[HALF_P_W-1:DML_P_W],
                         t1_lo[HALF_P_W-1:DML_P_W], t1_lo[HALF_W-1:0],
                         tm_full[TM_P_W-1:TM_W]};

endmodule
