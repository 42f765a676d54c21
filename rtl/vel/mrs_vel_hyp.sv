// Hypothesis sequencer and kept-map address

module mrs_vel_hyp
  import mrs_pkg::*;
  import mrs_vel_pkg::*;
#(
  localparam int unsigned MUL_LATENCY = 2
) (
  input logic clk,
  input logic rst_n,

  // Settings of the frame
  input logic                    usable,
  input logic [     VEL_K_W-1:0] k_max,
  input logic [   VEL_RHO_W-1:0] rho,
  input logic [    VEL_MU_W-1:0] mu,
  input logic [VEL_MARGIN_W-1:0] cand_margin,
  input logic [VEL_MARGIN_W-1:0] gain,
  input logic [      ROWS_W-1:0] rows,

  // Tone cell of a frame with the tone on
  input logic                    tone_on,
  input logic [     RANGE_W-1:0] tone_range,
  input logic [   DOPPLER_W-1:0] tone_doppler,

  // Requests, refused while hold is high
  input  logic         hold,
  input  logic         req_valid,
  output logic         req_ready,
  input  mrs_vel_req_t req,

  // Kept-map read and the hypothesis beside it
  output logic                           rd_en,
  output logic         [KEPT_ADDR_W-1:0] rd_addr,
  output logic         [     LANE_W-1:0] rd_lane,
  output logic                           hyp_valid,
  output mrs_vel_hyp_t                   hyp
);

  localparam int unsigned SIDE_STAGES = MUL_LATENCY + 3;

  // Sequencer: k runs 0, -1, +1, -2, +2 up to +K
  logic                        busy;
  logic                        at_last;
  logic                        accept;
  logic                        tone;
  logic signed  [VEL_KS_W-1:0] k;
  logic signed  [VEL_KS_W-1:0] k_limit;
  mrs_vel_req_t                det;

  assign k_limit   = VEL_KS_W'(k_max);
  assign at_last   = busy && (!usable || tone || (k == k_limit));
  assign req_ready = rst_n && !hold && (!busy || at_last);
  assign accept    = req_valid && req_ready;

  // The tone cell takes one step and reads nothing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      tone <= 1'b0;
      k    <= '0;
      det  <= '0;
    end else if (accept) begin
      busy <= 1'b1;
      tone <= tone_on && (req.range == tone_range) && (req.doppler == tone_doppler);
      k    <= '0;
      det  <= req;
    end else if (at_last) begin
      busy <= 1'b0;
    end else if (busy) begin
      k <= k[VEL_KS_W-1] ? -k : ~k;
    end
  end

  // Unwrapped bin, margins and the side record of the hypothesis
  typedef struct packed {
    logic               valid;
    logic               read;
    logic [RANGE_W-1:0] range;
    mrs_vel_hyp_t       hyp;
  } side_t;

  side_t                            side_q      [SIDE_STAGES];
  logic signed [DOPPLER_FULL_W-1:0] unwrapped_q;
  logic signed [       RHO_S_W-1:0] rho_signed;
  // The bits below the rounding bit and those above the kept Doppler bits are not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [       RHO_P_W-1:0] rho_product;
  logic signed [        MU_P_W-1:0] mu_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [     DOPPLER_W-1:0] col_q;
  logic signed [    MU_ROUND_W-1:0] migration_q;
  logic        [     DOPPLER_W-1:0] shift_col_q;
  logic signed [   SHIFT_ROW_W-1:0] shift_row_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_q[0].valid <= 1'b0;
    end else begin
      side_q[0].valid <= busy;
    end
  end

  always_ff @(posedge clk) begin
    side_q[0].read          <= usable && !tone;
    side_q[0].range         <= det.range;
    side_q[0].hyp.first     <= (k == '0);
    side_q[0].hyp.last      <= at_last;
    side_q[0].hyp.tone      <= tone;
    side_q[0].hyp.in_range  <= 1'b0;
    side_q[0].hyp.k         <= k;
    side_q[0].hyp.threshold <= THRESH_W'(det.noise) + THRESH_W'(cand_margin);
    side_q[0].hyp.offset    <= DIFF_W'($signed(gain)) - DIFF_W'(det.entry);
    unwrapped_q             <= {k - VEL_KS_W'(det.doppler[DOPPLER_W-1]), det.doppler};
  end

  // Delay the side record beside the arithmetic
  for (genvar s = 1; s < SIDE_STAGES; s++) begin : g_side
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        side_q[s].valid <= 1'b0;
      end else begin
        side_q[s].valid <= side_q[s-1].valid;
      end
    end

    always_ff @(posedge clk) begin
      side_q[s].read  <= side_q[s-1].read;
      side_q[s].range <= side_q[s-1].range;
      side_q[s].hyp   <= side_q[s-1].hyp;
    end
  end

  // Multiply by rho and mu
  assign rho_signed = $signed({1'b0, rho});

  mrs_vel_mul #(
    .A_W(RHO_S_W),
    .B_W(DOPPLER_FULL_W)
  ) u_rho_mul (
    .clk(clk),
    .a  (rho_signed),
    .b  (unwrapped_q),
    .p  (rho_product)
  );

  mrs_vel_mul #(
    .A_W(VEL_MU_W),
    .B_W(DOPPLER_FULL_W)
  ) u_mu_mul (
    .clk(clk),
    .a  ($signed(mu)),
    .b  (unwrapped_q),
    .p  (mu_product)
  );

  // Round both products: adding half an LSB is adding the highest dropped bit.
  // Only the low Doppler bits of rho D are kept, because d' is taken modulo 128.
  always_ff @(posedge clk) begin
    col_q       <= rho_product[VEL_RHO_FRAC+:DOPPLER_W] + DOPPLER_W'(rho_product[VEL_RHO_FRAC-1]);
    migration_q <= mu_product[MU_P_W-1:VEL_MU_FRAC] + MU_ROUND_W'(mu_product[VEL_MU_FRAC-1]);
  end

  // Row of the previous frame
  logic signed [SHIFT_ROW_W-1:0] own_row;

  assign own_row = SHIFT_ROW_W'(signed'({1'b0, side_q[MUL_LATENCY+1].range}));

  always_ff @(posedge clk) begin
    shift_col_q <= col_q;
    shift_row_q <= own_row - SHIFT_ROW_W'(migration_q);
  end

  // Range check against the kept frame's rows, then the read
  localparam int unsigned LAST = SIDE_STAGES - 1;

  logic         in_range;
  mrs_vel_hyp_t checked;

  assign in_range = side_q[LAST].read && (shift_row_q >= 0)
               && (shift_row_q < SHIFT_ROW_W'(signed'({1'b0, rows})));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_en     <= 1'b0;
      hyp_valid <= 1'b0;
    end else begin
      rd_en     <= side_q[LAST].valid && in_range;
      hyp_valid <= side_q[LAST].valid;
    end
  end

  always_comb begin
    checked          = side_q[LAST].hyp;
    checked.in_range = in_range;
  end

  always_ff @(posedge clk) begin
    rd_addr <= {shift_row_q[RANGE_W-1:0], shift_col_q[DOPPLER_W-1:LANE_W]};
    rd_lane <= shift_col_q[LANE_W-1:0];
    hyp     <= checked;
  end

endmodule
