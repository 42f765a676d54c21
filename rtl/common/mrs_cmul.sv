// Pipelined complex multiplier

module mrs_cmul #(
  parameter int unsigned A_W = 16,
  parameter int unsigned B_W = 16,
  parameter int unsigned B_LOW_W = 0,
  parameter int unsigned SUM_LOW_W = 0,
  localparam int unsigned P_W = A_W + B_W + 1
) (
  input  logic                  clk,
  input  logic                  en,
  input  logic signed [A_W-1:0] a_re,
  input  logic signed [A_W-1:0] a_im,
  input  logic signed [B_W-1:0] b_re,
  input  logic signed [B_W-1:0] b_im,
  output logic signed [P_W-1:0] p_re,
  output logic signed [P_W-1:0] p_im
);

  // Three stages: operand registers, partial products, sums. A nonzero B_LOW_W
  // multiplies the low B_LOW_W bits of b apart from the rest and adds a fourth
  // stage that joins the two parts. With B_LOW_W nonzero, a nonzero SUM_LOW_W
  // sums the low SUM_LOW_W bits of each part apart from the rest and adds their
  // carries in a stage of their own before the join, five stages in all. The
  // caller keeps its own valid pipeline of the same depth.
  logic signed [A_W-1:0] a_re_q;
  logic signed [A_W-1:0] a_im_q;
  logic signed [B_W-1:0] b_re_q;
  logic signed [B_W-1:0] b_im_q;

  // Register operands
  always_ff @(posedge clk) begin
    if (en) begin
      a_re_q <= a_re;
      a_im_q <= a_im;
      b_re_q <= b_re;
      b_im_q <= b_im;
    end
  end

  if (B_LOW_W == 0) begin : g_whole
    logic signed [A_W+B_W-1:0] rr_q;
    logic signed [A_W+B_W-1:0] ii_q;
    logic signed [A_W+B_W-1:0] ri_q;
    logic signed [A_W+B_W-1:0] ir_q;

    // Form partial products
    always_ff @(posedge clk) begin
      if (en) begin
        rr_q <= a_re_q * b_re_q;
        ii_q <= a_im_q * b_im_q;
        ri_q <= a_re_q * b_im_q;
        ir_q <= a_im_q * b_re_q;
      end
    end

    // Sum partial products
    always_ff @(posedge clk) begin
      if (en) begin
        p_re <= P_W'(rr_q) - P_W'(ii_q);
        p_im <= P_W'(ri_q) + P_W'(ir_q);
      end
    end
  end else begin : g_split
    localparam int unsigned B_HIGH_W = B_W - B_LOW_W;
    localparam int unsigned HIGH_W = A_W + B_HIGH_W;
    localparam int unsigned LOW_W = A_W + B_LOW_W + 1;
    localparam int unsigned HIGH_SUM_W = HIGH_W + 1;
    localparam int unsigned LOW_SUM_W = LOW_W + 1;

    logic signed [  B_HIGH_W-1:0] b_re_high;
    logic signed [  B_HIGH_W-1:0] b_im_high;
    logic signed [     B_LOW_W:0] b_re_low;
    logic signed [     B_LOW_W:0] b_im_low;
    logic signed [    HIGH_W-1:0] rr_high_q;
    logic signed [    HIGH_W-1:0] ii_high_q;
    logic signed [    HIGH_W-1:0] ri_high_q;
    logic signed [    HIGH_W-1:0] ir_high_q;
    logic signed [     LOW_W-1:0] rr_low_q;
    logic signed [     LOW_W-1:0] ii_low_q;
    logic signed [     LOW_W-1:0] ri_low_q;
    logic signed [     LOW_W-1:0] ir_low_q;
    logic signed [HIGH_SUM_W-1:0] re_high_q;
    logic signed [HIGH_SUM_W-1:0] im_high_q;
    logic signed [ LOW_SUM_W-1:0] re_low_q;
    logic signed [ LOW_SUM_W-1:0] im_low_q;

    // Split b; the low part is taken as unsigned
    assign b_re_high = b_re_q[B_W-1:B_LOW_W];
    assign b_im_high = b_im_q[B_W-1:B_LOW_W];
    assign b_re_low  = {1'b0, b_re_q[B_LOW_W-1:0]};
    assign b_im_low  = {1'b0, b_im_q[B_LOW_W-1:0]};

    // Form partial products of each part
    always_ff @(posedge clk) begin
      if (en) begin
        rr_high_q <= a_re_q * b_re_high;
        ii_high_q <= a_im_q * b_im_high;
        ri_high_q <= a_re_q * b_im_high;
        ir_high_q <= a_im_q * b_re_high;
        rr_low_q  <= a_re_q * b_re_low;
        ii_low_q  <= a_im_q * b_im_low;
        ri_low_q  <= a_re_q * b_im_low;
        ir_low_q  <= a_im_q * b_re_low;
      end
    end

    if (SUM_LOW_W == 0) begin : g_sum_whole
      // Sum partial products of each part
      always_ff @(posedge clk) begin
        if (en) begin
          re_high_q <= HIGH_SUM_W'(rr_high_q) - HIGH_SUM_W'(ii_high_q);
          im_high_q <= HIGH_SUM_W'(ri_high_q) + HIGH_SUM_W'(ir_high_q);
          re_low_q  <= LOW_SUM_W'(rr_low_q) - LOW_SUM_W'(ii_low_q);
          im_low_q  <= LOW_SUM_W'(ri_low_q) + LOW_SUM_W'(ir_low_q);
        end
      end
    end else begin : g_sum_split
      localparam int unsigned BOTTOM_W = SUM_LOW_W + 1;
      localparam int unsigned HIGH_TOP_W = HIGH_SUM_W - SUM_LOW_W;
      localparam int unsigned LOW_TOP_W = LOW_SUM_W - SUM_LOW_W;

      if (SUM_LOW_W >= HIGH_W || SUM_LOW_W >= LOW_W) begin : g_width
        $error("SUM_LOW_W of %0d leaves no high bits to sum", SUM_LOW_W);
      end

      logic        [  BOTTOM_W-1:0] re_high_bottom_q;
      logic        [  BOTTOM_W-1:0] im_high_bottom_q;
      logic        [  BOTTOM_W-1:0] re_low_bottom_q;
      logic        [  BOTTOM_W-1:0] im_low_bottom_q;
      logic signed [HIGH_TOP_W-1:0] re_high_top_q;
      logic signed [HIGH_TOP_W-1:0] im_high_top_q;
      logic signed [ LOW_TOP_W-1:0] re_low_top_q;
      logic signed [ LOW_TOP_W-1:0] im_low_top_q;

      // Sum the low bits of each part with their carry or borrow, and the rest
      // without it
      always_ff @(posedge clk) begin
        if (en) begin
          re_high_bottom_q <= BOTTOM_W'(rr_high_q[SUM_LOW_W-1:0])
                            - BOTTOM_W'(ii_high_q[SUM_LOW_W-1:0]);
          im_high_bottom_q <= BOTTOM_W'(ri_high_q[SUM_LOW_W-1:0])
                            + BOTTOM_W'(ir_high_q[SUM_LOW_W-1:0]);
          re_low_bottom_q  <= BOTTOM_W'(rr_low_q[SUM_LOW_W-1:0])
                            - BOTTOM_W'(ii_low_q[SUM_LOW_W-1:0]);
          im_low_bottom_q  <= BOTTOM_W'(ri_low_q[SUM_LOW_W-1:0])
                            + BOTTOM_W'(ir_low_q[SUM_LOW_W-1:0]);
          re_high_top_q    <= HIGH_TOP_W'($signed(rr_high_q[HIGH_W-1:SUM_LOW_W]))
                            - HIGH_TOP_W'($signed(ii_high_q[HIGH_W-1:SUM_LOW_W]));
          im_high_top_q    <= HIGH_TOP_W'($signed(ri_high_q[HIGH_W-1:SUM_LOW_W]))
                            + HIGH_TOP_W'($signed(ir_high_q[HIGH_W-1:SUM_LOW_W]));
          re_low_top_q     <= LOW_TOP_W'($signed(rr_low_q[LOW_W-1:SUM_LOW_W]))
                            - LOW_TOP_W'($signed(ii_low_q[LOW_W-1:SUM_LOW_W]));
          im_low_top_q     <= LOW_TOP_W'($signed(ri_low_q[LOW_W-1:SUM_LOW_W]))
                            + LOW_TOP_W'($signed(ir_low_q[LOW_W-1:SUM_LOW_W]));
        end
      end

      // Take the borrow off the differences and add the carry to the sums
      always_ff @(posedge clk) begin
        if (en) begin
          re_high_q <= {re_high_top_q - HIGH_TOP_W'(re_high_bottom_q[SUM_LOW_W]),
                        re_high_bottom_q[SUM_LOW_W-1:0]};
          im_high_q <= {im_high_top_q + HIGH_TOP_W'(im_high_bottom_q[SUM_LOW_W]),
                        im_high_bottom_q[SUM_LOW_W-1:0]};
          re_low_q  <= {re_low_top_q - LOW_TOP_W'(re_low_bottom_q[SUM_LOW_W]),
                        re_low_bottom_q[SUM_LOW_W-1:0]};
          im_low_q  <= {im_low_top_q + LOW_TOP_W'(im_low_bottom_q[SUM_LOW_W]),
                        im_low_bottom_q[SUM_LOW_W-1:0]};
        end
      end
    end

    // Join the parts
    always_ff @(posedge clk) begin
      if (en) begin
        p_re <= (P_W'(re_high_q) <<< B_LOW_W) + P_W'(re_low_q);
        p_im <= (P_W'(im_high_q) <<< B_LOW_W) + P_W'(im_low_q);
      end
    end
  end

endmodule
