// Twiddle table of the 64-point transform

module mrs_bf_twiddle #(
  localparam int unsigned INDEX_W = 5,
  localparam int unsigned TW_W = 16
) (
  input  logic        [INDEX_W-1:0] index,
  output logic signed [   TW_W-1:0] w_i,
  output logic signed [   TW_W-1:0] w_q
);

  // round(16384 * cos(2 pi k / 64)), round(-16384 * sin(2 pi k / 64))
  always_comb begin
    case (index)
      5'd0: begin
        w_i = 16'sd16384;
        w_q = 16'sd0;
      end
      5'd1: begin
        w_i = 16'sd16305;
        w_q = -16'sd1606;
      end
      5'd2: begin
        w_i = 16'sd16069;
        w_q = -16'sd3196;
      end
      5'd3: begin
        w_i = 16'sd15679;
        w_q = -16'sd4756;
      end
      5'd4: begin
        w_i = 16'sd15137;
        w_q = -16'sd6270;
      end
      5'd5: begin
        w_i = 16'sd14449;
        w_q = -16'sd7723;
      end
      5'd6: begin
        w_i = 16'sd13623;
        w_q = -16'sd9102;
      end
      5'd7: begin
        w_i = 16'sd12665;
        w_q = -16'sd10394;
      end
      5'd8: begin
        w_i = 16'sd11585;
        w_q = -16'sd11585;
      end
      5'd9: begin
        w_i = 16'sd10394;
        w_q = -16'sd12665;
      end
      5'd10: begin
        w_i = 16'sd9102;
        w_q = -16'sd13623;
      end
      5'd11: begin
        w_i = 16'sd7723;
        w_q = -16'sd14449;
      end
      5'd12: begin
        w_i = 16'sd6270;
        w_q = -16'sd15137;
      end
      5'd13: begin
        w_i = 16'sd4756;
        w_q = -16'sd15679;
      end
      5'd14: begin
        w_i = 16'sd3196;
        w_q = -16'sd16069;
      end
      5'd15: begin
        w_i = 16'sd1606;
        w_q = -16'sd16305;
      end
      5'd16: begin
        w_i = 16'sd0;
        w_q = -16'sd16384;
      end
      5'd17: begin
        w_i = -16'sd1606;
        w_q = -16'sd16305;
      end
      5'd18: begin
        w_i = -16'sd3196;
        w_q = -16'sd16069;
      end
      5'd19: begin
        w_i = -16'sd4756;
        w_q = -16'sd15679;
      end
      5'd20: begin
        w_i = -16'sd6270;
        w_q = -16'sd15137;
      end
      5'd21: begin
        w_i = -16'sd7723;
        w_q = -16'sd14449;
      end
      5'd22: begin
        w_i = -16'sd9102;
        w_q = -16'sd13623;
      end
      5'd23: begin
        w_i = -16'sd10394;
        w_q = -16'sd12665;
      end
      5'd24: begin
        w_i = -16'sd11585;
        w_q = -16'sd11585;
      end
      5'd25: begin
        w_i = -16'sd12665;
        w_q = -16'sd10394;
      end
      5'd26: begin
        w_i = -16'sd13623;
        w_q = -16'sd9102;
      end
      5'd27: begin
        w_i = -16'sd14449;
        w_q = -16'sd7723;
      end
      5'd28: begin
        w_i = -16'sd15137;
        w_q = -16'sd6270;
      end
      5'd29: begin
        w_i = -16'sd15679;
        w_q = -16'sd4756;
      end
      5'd30: begin
        w_i = -16'sd16069;
        w_q = -16'sd3196;
      end
      5'd31: begin
        w_i = -16'sd16305;
        w_q = -16'sd1606;
      end
    endcase
  end

endmodule
