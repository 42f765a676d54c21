// Pipelined unsigned shift-subtract divider

module mrs_div #(
  parameter int unsigned N_W = 32,
  parameter int unsigned D_W = 16,
  parameter int unsigned Q_W = 16,
  parameter int unsigned TAG_W = 1
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             in_valid,
  input  logic [N_W-1:0]   numerator,
  input  logic [D_W-1:0]   denominator,
  input  logic [TAG_W-1:0] in_tag,
  output logic             out_valid,
  output logic [Q_W-1:0]   quotient,
  output logic [TAG_W-1:0] out_tag
);

  // One quotient bit per stage, most significant first. The result is
  // floor(numerator / denominator) when that is below 2^Q_W; the caller scales
  // the operands so that numerator >> Q_W is below the denominator. A zero
  // denominator gives all ones.
  localparam int unsigned R_W = D_W + 1;
  localparam int unsigned HIGH_W = (N_W > Q_W) ? N_W - Q_W : 1;

  logic [Q_W:0]     valid_q;
  logic [R_W-1:0]   rem_q[Q_W+1];
  logic [Q_W-1:0]   low_q[Q_W+1];
  logic [D_W-1:0]   den_q[Q_W+1];
  logic [Q_W-1:0]   quo_q[Q_W+1];
  logic [TAG_W-1:0] tag_q[Q_W+1];
  logic [HIGH_W-1:0] high_bits;

  if (N_W > Q_W) begin : g_high
    assign high_bits = numerator[N_W-1:Q_W];
  end else begin : g_no_high
    assign high_bits = '0;
  end

  // Take the operands
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q[0] <= 1'b0;
    end else begin
      valid_q[0] <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    rem_q[0] <= R_W'(high_bits);
    low_q[0] <= Q_W'(numerator);
    den_q[0] <= denominator;
    quo_q[0] <= '0;
    tag_q[0] <= in_tag;
  end

  // Bring down one numerator bit and try one subtraction per stage
  for (genvar stage = 0; stage < Q_W; stage++) begin : g_stage
    localparam int unsigned BIT = Q_W - 1 - stage;
    logic [R_W:0] trial;
    logic [R_W-1:0] diff;

    assign trial = {rem_q[stage], low_q[stage][BIT]};
    assign diff  = R_W'(trial - (R_W + 1)'(den_q[stage]));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q[stage+1] <= 1'b0;
      end else begin
        valid_q[stage+1] <= valid_q[stage];
      end
    end

    always_ff @(posedge clk) begin
      low_q[stage+1] <= low_q[stage];
      den_q[stage+1] <= den_q[stage];
      tag_q[stage+1] <= tag_q[stage];
      if (trial >= (R_W + 1)'(den_q[stage])) begin
        rem_q[stage+1] <= diff;
        quo_q[stage+1] <= quo_q[stage] | (Q_W'(1) << BIT);
      end else begin
        rem_q[stage+1] <= R_W'(trial);
        quo_q[stage+1] <= quo_q[stage];
      end
    end
  end

  assign out_valid = valid_q[Q_W];
  assign quotient  = quo_q[Q_W];
  assign out_tag   = tag_q[Q_W];

endmodule
