// Velocity wrap rotation of snapshot channels

module mrs_snap_vel
  import mrs_pkg::*;
#(
  parameter int unsigned TAG_W = 1
) (
  input logic           clk,
  input logic           rst_n,
        mrs_tbl_if.unit tbl,
  input logic           table_set,

  // Channel and wrap count of an element, one cycle ahead of its sample
  input logic                       channel_valid,
  input logic        [    CH_W-1:0] channel,
  input logic                       rotate,
  input logic signed [VEL_KS_W-1:0] wraps,

  // Sample and the data that travel with it
  input mrs_cplx16_t             sample,
  input logic        [TAG_W-1:0] tag,

  output logic                    out_valid,
  output mrs_cplx16_t             out_sample,
  output logic        [TAG_W-1:0] out_tag
);

  // Only the low 17 bits of a phase step reach theta = 128 k phi mod 2^24,
  // so the copy of table 2 keeps those.
  localparam int unsigned TURN_W = 17;
  localparam int unsigned STEP_DEPTH = 2 * N_TX_MAX;
  localparam int unsigned STEP_ADDR_W = $clog2(STEP_DEPTH);
  localparam int unsigned SLOT_SHIFT = $clog2(N_RX);
  localparam int unsigned TURN_PROD_W = VEL_KS_W + TURN_W + 1;
  localparam int unsigned ROT_W = 18;
  localparam int unsigned ROT_FRAC = 16;
  localparam int unsigned SAMPLE_LOW_W = 8;
  localparam int unsigned PROD_W = SAMPLE_W + ROT_W + 1;
  localparam int unsigned ROUND_W = PROD_W - ROT_FRAC;
  localparam int unsigned SINE_DELAY = 4;
  localparam int unsigned ROT_DELAY = SINE_DELAY + 1;
  localparam int unsigned MUL_DELAY = 4;
  localparam int unsigned LATENCY = ROT_DELAY + MUL_DELAY;
  localparam logic signed [ROT_W-1:0] ONE = ROT_W'(1 << ROT_FRAC);
  localparam logic signed [ROUND_W-1:0] SAT_MAX = ROUND_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [ROUND_W-1:0] SAT_MIN = -ROUND_W'(1 << (SAMPLE_W - 1));

  logic                               step_we;
  logic        [     STEP_ADDR_W-1:0] step_waddr;
  logic                               step_read;
  logic        [     STEP_ADDR_W-1:0] step_raddr;
  logic        [          TURN_W-1:0] step;
  logic        [            TX_W-1:0] slot;
  logic        [           LATENCY:0] valid_q;
  logic        [           TAG_W-1:0] tag_q       [      LATENCY];
  logic                               rotate_q    [ROT_DELAY + 1];
  logic signed [        VEL_KS_W-1:0] wraps_q;
  logic signed [     TURN_PROD_W-1:0] turn_prod;
  logic        [          TURN_W-1:0] turn_q;
  mrs_cplx16_t                        sample_q    [    ROT_DELAY];
  logic signed [           ROT_W-1:0] rot_re;
  logic signed [           ROT_W-1:0] rot_im;
  logic signed [           ROT_W-1:0] coef_re;
  logic signed [           ROT_W-1:0] coef_im;
  logic signed [          PROD_W-1:0] prod_re;
  logic signed [          PROD_W-1:0] prod_im;
  logic signed [         ROUND_W-1:0] round_re;
  logic signed [         ROUND_W-1:0] round_im;
  logic        [TURN_PROD_W-1:TURN_W] unused_turn;

  // Keep the phase steps of both table sets
  assign step_we    = tbl.wr && (tbl.id == TBL_PHASE_STEP) && (tbl.index < TBL_INDEX_W'(N_TX_MAX));
  assign step_waddr = (tbl.set ? STEP_ADDR_W'(N_TX_MAX) : '0) + STEP_ADDR_W'(tbl.index);

  // Read the step of the channel's slot. A channel past the last slot has a
  // zero sample, which any step leaves at zero, so it reads nothing.
  assign slot       = TX_W'(channel >> SLOT_SHIFT);
  assign step_read  = channel_valid && (slot < TX_W'(N_TX_MAX));
  assign step_raddr = (table_set ? STEP_ADDR_W'(N_TX_MAX) : '0) + STEP_ADDR_W'(slot);

  mrs_ram_1r1w #(
    .DEPTH(STEP_DEPTH),
    .WIDTH(TURN_W)
  ) u_step (
    .clk  (clk),
    .we   (step_we),
    .waddr(step_waddr),
    .wdata(tbl.data[TURN_W-1:0]),
    .re   (step_read),
    .raddr(step_raddr),
    .rdata(step)
  );

  // Phase of the element in turns, modulo one turn
  always_ff @(posedge clk) begin
    wraps_q <= wraps;
  end

  assign turn_prod   = wraps_q * $signed({1'b0, step});
  assign unused_turn = turn_prod[TURN_PROD_W-1:TURN_W];

  always_ff @(posedge clk) begin
    turn_q <= turn_prod[TURN_W-1:0];
  end

  mrs_snap_vel_sine u_sine (
    .clk   (clk),
    .turn  (turn_q),
    .rot_re(rot_re),
    .rot_im(rot_im)
  );

  // Carry the sample and the rotation flag to the multiplier, the valid and
  // tag to the output. Stage 0 of valid_q and rotate_q is the sample's cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-1:0], channel_valid};
    end
  end

  always_ff @(posedge clk) begin
    rotate_q[0] <= rotate;
    tag_q[0]    <= tag;
    sample_q[0] <= sample;
    for (int stage = 1; stage < LATENCY; stage++) begin
      tag_q[stage] <= tag_q[stage-1];
    end
    for (int stage = 1; stage < ROT_DELAY; stage++) begin
      sample_q[stage] <= sample_q[stage-1];
    end
    for (int stage = 1; stage <= ROT_DELAY; stage++) begin
      rotate_q[stage] <= rotate_q[stage-1];
    end
  end

  // An element outside the rotation is multiplied by exactly one
  assign coef_re = rotate_q[ROT_DELAY] ? rot_re : ONE;
  assign coef_im = rotate_q[ROT_DELAY] ? rot_im : '0;

  // The sample is the split operand, so that each partial product has at most
  // nine rows
  mrs_cmul #(
    .A_W    (ROT_W),
    .B_W    (SAMPLE_W),
    .B_LOW_W(SAMPLE_LOW_W)
  ) u_cmul (
    .clk (clk),
    .en  (1'b1),
    .a_re(coef_re),
    .a_im(coef_im),
    .b_re(sample_q[ROT_DELAY-1].i),
    .b_im(sample_q[ROT_DELAY-1].q),
    .p_re(prod_re),
    .p_im(prod_im)
  );

  // Round off the 16 fraction bits of the rotation and clamp. The result is
  // not registered here, because calibration registers it behind its input mux.
  assign round_re = ROUND_W'(prod_re >>> ROT_FRAC) + ROUND_W'($signed({1'b0, prod_re[ROT_FRAC-1]}));
  assign round_im = ROUND_W'(prod_im >>> ROT_FRAC) + ROUND_W'($signed({1'b0, prod_im[ROT_FRAC-1]}));

  always_comb begin
    if (round_re > SAT_MAX) begin
      out_sample.i = SAMPLE_W'(SAT_MAX);
    end else if (round_re < SAT_MIN) begin
      out_sample.i = SAMPLE_W'(SAT_MIN);
    end else begin
      out_sample.i = SAMPLE_W'(round_re);
    end
    if (round_im > SAT_MAX) begin
      out_sample.q = SAMPLE_W'(SAT_MAX);
    end else if (round_im < SAT_MIN) begin
      out_sample.q = SAMPLE_W'(SAT_MIN);
    end else begin
      out_sample.q = SAMPLE_W'(round_im);
    end
  end

  assign out_valid = valid_q[LATENCY];
  assign out_tag   = tag_q[LATENCY-1];

endmodule
