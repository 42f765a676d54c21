// DML1 row intake, block exponent and row energy

module mrs_dml1_load
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   rst_n,
         mrs_hs_if.sink                          elem,
  input  logic          [  TAU_W-1:0]            tau1,
  input  logic          [  TAU_W-1:0]            tau_noise,
  input  logic                                   take,
  output logic                                   row_ready,
  output logic          [ROW_LEN-1:0][CAL_W-1:0] raw_i,
  output logic          [ROW_LEN-1:0][CAL_W-1:0] raw_q,
  output logic signed   [ BEXP_W-1:0]            bexp,
  output logic          [DML_P_W-1:0]            energy,
  output logic          [DML_P_W-1:0]            limit1,
  output logic          [LIMIT_W-1:0]            limit_noise,
  output logic                                   read_error
);

  localparam int unsigned ACC_STAGE = 6;
  localparam int unsigned FINISH = ACC_STAGE + 7;
  localparam int unsigned TM_W = TAU_W + NCI_MANT_FULL_W;
  localparam int unsigned SH_W = 8;
  localparam int unsigned AMOUNT_W = 6;
  localparam int unsigned LEFT_MAX = LIMIT_W;
  localparam int unsigned RIGHT_MAX = TM_W;
  localparam int unsigned WIDE_W = TM_W + LEFT_MAX;
  localparam int unsigned KP_W = KSQ_CHUNK + KSQ_W;
  localparam int unsigned Y_W = KP_W + KSQ_CHUNK + 1;
  localparam int unsigned HALF_W = DML_P_W / 2;

  mrs_elem_t in;
  logic      accept;
  logic      full;

  assign in         = elem.data;
  assign accept     = elem.valid && elem.ready;
  assign elem.ready = !full;

  // Row complete at its last element until the sweep takes it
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
      end else if (take) begin
        full <= 1'b0;
      end
      if (tail[FINISH]) begin
        row_ready <= 1'b1;
      end else if (take) begin
        row_ready <= 1'b0;
      end
    end
  end

  // Store azimuth elements; elevation elements are accepted and dropped
  logic                        az;
  logic        [    MAG_W-1:0] mag;
  logic        [    MAG_W-1:0] mag_or;
  logic        [    NCI_W-1:0] noise;
  logic signed [DDM_EXP_W-1:0] ddm_exp;

  assign az = accept && (in.index < 7'(ROW_LEN));
  assign mag = (in.value.i[MAG_W-1:0] ^ {MAG_W{in.value.i[CAL_W-1]}})
             | (in.value.q[MAG_W-1:0] ^ {MAG_W{in.value.q[CAL_W-1]}});

  always_ff @(posedge clk) begin
    if (az) begin
      raw_i[in.index[ROW_IDX_W-1:0]] <= in.value.i;
      raw_q[in.index[ROW_IDX_W-1:0]] <= in.value.q;
    end
    if (accept && in.last) begin
      noise   <= in.noise;
      ddm_exp <= in.ddm_exp;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || take) begin
      mag_or     <= '0;
      read_error <= 1'b0;
    end else if (accept) begin
      if (az) begin
        mag_or <= mag_or | mag;
      end
      read_error <= read_error | in.read_error;
    end
  end

  // Square the elements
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
      sq_in_v <= az;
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

  // Accumulate low and high halves apart to keep every carry chain short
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
    if (!rst_n || take) begin
      acc_lo <= '0;
      acc_hi <= '0;
    end else if (part_v) begin
      acc_lo <= acc_lo + ACC_W'(part_lo);
      acc_hi <= acc_hi + ACC_W'(part_hi);
    end
  end

  // Join the halves and find the block exponent
  logic [E_RAW_W-1:0] e_raw;
  logic [  LEN_W-1:0] mag_len;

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
      e_raw <= (E_RAW_W'(acc_hi) << SQ_SPLIT) + E_RAW_W'(acc_lo);
      bexp  <= BEXP_W'(signed'(6'(NORM_W - 1) - 6'(mag_len)));
    end
  end

  // Decode the noise entry and fold in the DDM exponent
  logic        [      NCI_EXP_W-1:0] nci_exp;
  logic        [NCI_MANT_FULL_W-1:0] nci_mant;
  logic        [           SH_W-1:0] nci_shift;
  logic signed [           SH_W-1:0] noise_offset;

  assign nci_exp = noise[NCI_W-1:NCI_MANT_W];
  assign nci_mant = (nci_exp == '0) ? {1'b0, noise[NCI_MANT_W-1:0]} : {1'b1, noise[NCI_MANT_W-1:0]};
  assign nci_shift = (nci_exp == '0) ? '0 : SH_W'(nci_exp) - SH_W'(1);

  always_ff @(posedge clk) begin
    if (tail[1]) begin
      noise_offset <= signed'(nci_shift) - (SH_W'(ddm_exp) <<< 1) - SH_W'(TAU_N_FRAC);
    end
  end

  // Bring the energy to the normalized scale, and form the noise term product
  logic        [E_NORM_W-1:0] e_norm;
  logic        [    TM_W-1:0] tm;
  logic signed [    SH_W-1:0] noise_shift;
  logic        [     LEN_W:0] shift_left;
  logic        [     LEN_W:0] shift_right;

  assign shift_left  = bexp[BEXP_W-1] ? '0 : {bexp, 1'b0};
  assign shift_right = bexp[BEXP_W-1] ? (LEN_W + 1)'(-{bexp, 1'b0}) : '0;

  always_ff @(posedge clk) begin
    if (tail[ACC_STAGE+1]) begin
      if (bexp[BEXP_W-1]) begin
        e_norm <= E_NORM_W'(e_raw >> shift_right);
      end else begin
        e_norm <= E_NORM_W'(e_raw) << shift_left;
      end
      tm          <= TM_W'(tau_noise) * TM_W'(nci_mant);
      noise_shift <= noise_offset + (SH_W'(bexp) <<< 1);
    end
  end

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
    if (tail[ACC_STAGE+2]) begin
      noise_down   <= noise_shift[SH_W-1];
      noise_amount <= noise_shift[SH_W-1] ? right_amount : left_amount;
    end
  end

  // Scale by the squared CORDIC gain
  logic [KP_W-1:0] kp0;
  logic [KP_W-1:0] kp1;
  logic [KP_W-1:0] kp2;

  always_ff @(posedge clk) begin
    if (tail[ACC_STAGE+2]) begin
      kp0 <= KP_W'(e_norm[KSQ_CHUNK-1:0]) * KP_W'(KSQ);
      kp1 <= KP_W'(e_norm[2*KSQ_CHUNK-1:KSQ_CHUNK]) * KP_W'(KSQ);
      kp2 <= KP_W'(e_norm[E_NORM_W-1:2*KSQ_CHUNK]) * KP_W'(KSQ);
    end
  end

  // Place the noise term, saturated to LIMIT_W bits
  logic [WIDE_W-1:0] tm_wide;

  assign tm_wide = WIDE_W'(tm) << noise_amount;

  always_ff @(posedge clk) begin
    if (tail[ACC_STAGE+3]) begin
      if (noise_down) begin
        limit_noise <= LIMIT_W'(tm >> noise_amount);
      end else if (tm_wide[WIDE_W-1:LIMIT_W] != '0) begin
        limit_noise <= '1;
      end else begin
        limit_noise <= tm_wide[LIMIT_W-1:0];
      end
    end
  end

  logic [ Y_W-1:0] ky;
  logic [KP_W-1:0] kp2_q;

  always_ff @(posedge clk) begin
    if (tail[ACC_STAGE+3]) begin
      ky    <= Y_W'(kp0) + (Y_W'(kp1) << KSQ_CHUNK);
      kp2_q <= kp2;
    end
  end

  always_ff @(posedge clk) begin
    if (tail[ACC_STAGE+4]) begin
      energy <= DML_P_W'(ky >> KSQ_SHIFT) + (DML_P_W'(kp2_q) << (2 * KSQ_CHUNK - KSQ_SHIFT));
    end
  end

  // Energy term of the residual test
  logic [DML_P_W-1:0] t1_hi;
  logic [DML_P_W-1:0] t1_lo;

  always_ff @(posedge clk) begin
    if (tail[ACC_STAGE+5]) begin
      t1_hi <= DML_P_W'(energy[DML_P_W-1:HALF_W]) * DML_P_W'(tau1);
      t1_lo <= DML_P_W'(energy[HALF_W-1:0]) * DML_P_W'(tau1);
    end
  end

  always_ff @(posedge clk) begin
    if (tail[ACC_STAGE+6]) begin
      limit1 <= t1_hi + (t1_lo >> HALF_W);
    end
  end

endmodule
