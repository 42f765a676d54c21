// Running maximum of the power with its two neighbours

module mrs_dml_peak
  import mrs_pkg::*;
#(
  parameter int unsigned INDEX_W = STEER_W
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic               in_valid,
  input  logic [INDEX_W-1:0] in_index,
  input  logic [DML_P_W-1:0] in_power,
  output logic               out_valid,
  output logic [INDEX_W-1:0] index,
  output logic [DML_P_W-1:0] pa,
  output logic [DML_P_W-1:0] pb,
  output logic [DML_P_W-1:0] pc
);

  logic               first;
  logic               greater;
  logic               want_next;
  logic [DML_P_W-1:0] prev;

  assign first   = (in_index == '0);
  assign greater = (in_power > pb);

  // Keep the lowest index among equal maxima
  always_ff @(posedge clk) begin
    if (in_valid) begin
      prev <= in_power;
      if (first || greater) begin
        index <= in_index;
        pb    <= in_power;
        pa    <= first ? '0 : prev;
        pc    <= '0;
      end else if (want_next) begin
        pc <= in_power;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      want_next <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      if (in_valid) begin
        want_next <= first || greater;
      end
      out_valid <= in_valid && (in_index == '1);
    end
  end

endmodule
