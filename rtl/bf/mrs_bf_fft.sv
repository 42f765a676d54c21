// Block-scaled streaming FFT

module mrs_bf_fft
  import mrs_pkg::*;
#(
  parameter  int unsigned POINTS  = N_AZ,
  localparam int unsigned POS_W   = $clog2(POINTS),
  localparam int unsigned STAGES  = POS_W,
  localparam int unsigned DATA_W  = 17,
  localparam int unsigned NORM_W  = 15,
  localparam int unsigned SHIFT_W = 5
) (
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        in_valid,
  input  logic          [  POS_W-1:0] in_pos,
  input  mrs_cplx_cal_t               in_value,
  input  logic          [SHIFT_W-1:0] in_shift,
  output logic                        out_valid,
  output logic          [  POS_W-1:0] out_pos,
  output logic signed   [ DATA_W-1:0] out_i,
  output logic signed   [ DATA_W-1:0] out_q
);

  logic                     valid        [STAGES+1];
  logic        [ POS_W-1:0] pos          [STAGES+1];
  logic signed [DATA_W-1:0] data_i       [STAGES+1];
  logic signed [DATA_W-1:0] data_q       [STAGES+1];
  logic                     norm_valid_q;
  logic        [ POS_W-1:0] norm_pos_q;
  logic signed [DATA_W-1:0] norm_i_q;
  logic signed [DATA_W-1:0] norm_q_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      norm_valid_q <= 1'b0;
      norm_pos_q   <= '0;
    end else begin
      norm_valid_q <= in_valid;
      norm_pos_q   <= in_pos;
    end
  end

  // Scale to 16 bits: v * 2^15 >> B is v << -e or v >> e with e = B - 15
  always_ff @(posedge clk) begin
    norm_i_q <= DATA_W'($signed({in_value.i, NORM_W'(0)}) >>> in_shift);
    norm_q_q <= DATA_W'($signed({in_value.q, NORM_W'(0)}) >>> in_shift);
  end

  assign valid[0]  = norm_valid_q;
  assign pos[0]    = norm_pos_q;
  assign data_i[0] = norm_i_q;
  assign data_q[0] = norm_q_q;

  // Stages
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    mrs_bf_sdf_stage #(
      .POINTS(POINTS),
      .STAGE (s),
      .DATA_W(DATA_W)
    ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid[s]),
      .in_pos   (pos[s]),
      .in_i     (data_i[s]),
      .in_q     (data_q[s]),
      .out_valid(valid[s+1]),
      .out_pos  (pos[s+1]),
      .out_i    (data_i[s+1]),
      .out_q    (data_q[s+1])
    );
  end

  assign out_valid = valid[STAGES];
  assign out_pos   = pos[STAGES];
  assign out_i     = data_i[STAGES];
  assign out_q     = data_q[STAGES];

endmodule
