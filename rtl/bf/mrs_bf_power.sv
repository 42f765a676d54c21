// Beam power

module mrs_bf_power #(
  parameter int unsigned POS_W = 6,
  parameter int unsigned DATA_W = 17,
  localparam int unsigned SQ_W = 2 * DATA_W,
  localparam int unsigned POWER_W = 32
) (
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      in_valid,
  input  logic        [  POS_W-1:0] in_pos,
  input  logic signed [ DATA_W-1:0] in_i,
  input  logic signed [ DATA_W-1:0] in_q,
  output logic                      out_valid,
  output logic        [  POS_W-1:0] out_pos,
  output logic        [POWER_W-1:0] power
);

  logic                      sq_valid_q;
  logic        [  POS_W-1:0] sq_pos_q;
  logic signed [   SQ_W-1:0] sq_i_q;
  logic signed [   SQ_W-1:0] sq_q_q;
  logic                      sum_valid_q;
  logic        [  POS_W-1:0] sum_pos_q;
  logic        [POWER_W-1:0] sum_q;
  logic                      unused_sq_top;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sq_valid_q  <= 1'b0;
      sq_pos_q    <= '0;
      sum_valid_q <= 1'b0;
      sum_pos_q   <= '0;
    end else begin
      sq_valid_q  <= in_valid;
      sq_pos_q    <= in_pos;
      sum_valid_q <= sq_valid_q;
      sum_pos_q   <= sq_pos_q;
    end
  end

  // Square the parts
  always_ff @(posedge clk) begin
    sq_i_q <= in_i * in_i;
    sq_q_q <= in_q * in_q;
  end

  // Add them; the magnitude bound of the transform keeps the sum below 2^32
  always_ff @(posedge clk) begin
    sum_q <= sq_i_q[POWER_W-1:0] + sq_q_q[POWER_W-1:0];
  end

  assign unused_sq_top = ^{sq_i_q[SQ_W-1:POWER_W], sq_q_q[SQ_W-1:POWER_W]};

  assign out_valid     = sum_valid_q;
  assign out_pos       = sum_pos_q;
  assign power         = sum_q;

endmodule
