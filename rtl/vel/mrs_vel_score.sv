// Candidate test, best and rival scores, and the result

module mrs_vel_score
  import mrs_pkg::*;
  import mrs_vel_pkg::*;
(
  input logic                    clk,
  input logic                    rst_n,
  input logic [VEL_MARGIN_W-1:0] weak_margin,
  input logic signed [VEL_KS_W-1:0] tone_k,

  // Hypothesis at its read, entry KEPT_LATENCY cycles later
  input logic                     hyp_valid,
  input mrs_vel_hyp_t             hyp,
  input logic         [NCI_W-1:0] rd_data,

  // One result per detection
  output logic         res_valid,
  output mrs_vel_res_t res
);

  // Align the hypothesis with its entry
  logic         wait_valid_q[KEPT_LATENCY];
  mrs_vel_hyp_t wait_q      [KEPT_LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < KEPT_LATENCY; s++) begin
        wait_valid_q[s] <= 1'b0;
      end
    end else begin
      wait_valid_q[0] <= hyp_valid;
      for (int s = 1; s < KEPT_LATENCY; s++) begin
        wait_valid_q[s] <= wait_valid_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    wait_q[0] <= hyp;
    for (int s = 1; s < KEPT_LATENCY; s++) begin
      wait_q[s] <= wait_q[s-1];
    end
  end

  // Test the candidate and take the distance to the detection's entry
  localparam int unsigned HERE = KEPT_LATENCY - 1;

  typedef struct packed {
    logic                       first;
    logic                       last;
    logic                       tone;
    logic                       cand;
    logic signed [VEL_KS_W-1:0] k;
  } mark_t;

  logic        [  NCI_W-1:0] entry;
  logic                      diff_valid_q;
  mark_t                     diff_mark_q;
  logic signed [ DIFF_W-1:0] diff_q;
  logic                      score_valid_q;
  mark_t                     score_mark_q;
  logic        [SCORE_W-1:0] score_q;

  assign entry = wait_q[HERE].in_range ? rd_data : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diff_valid_q  <= 1'b0;
      score_valid_q <= 1'b0;
    end else begin
      diff_valid_q  <= wait_valid_q[HERE];
      score_valid_q <= diff_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    diff_mark_q.first <= wait_q[HERE].first;
    diff_mark_q.last  <= wait_q[HERE].last;
    diff_mark_q.tone  <= wait_q[HERE].tone;
    diff_mark_q.cand  <= THRESH_W'(entry) > wait_q[HERE].threshold;
    diff_mark_q.k     <= wait_q[HERE].k;
    diff_q            <= DIFF_W'(entry) + wait_q[HERE].offset;
  end

  always_ff @(posedge clk) begin
    score_mark_q <= diff_mark_q;
    score_q      <= SCORE_W'(diff_q[DIFF_W-1] ? -diff_q : diff_q);
  end

  // Keep the best and the rival of the detection. Hypotheses come in order of
  // rising |k|, negative first, so an equal score never replaces the best.
  logic                       have_best_q;
  logic                       have_rival_q;
  logic        [ SCORE_W-1:0] best_q;
  logic        [ SCORE_W-1:0] rival_q;
  logic signed [VEL_KS_W-1:0] best_k_q;
  logic                       closed_q;
  logic                       closed_tone_q;
  logic                       have_best;
  logic                       have_rival;
  logic                       better;
  logic                       second;

  assign have_best  = have_best_q && !score_mark_q.first;
  assign have_rival = have_rival_q && !score_mark_q.first;
  assign better     = !have_best || (score_q < best_q);
  assign second     = !have_rival || (score_q < rival_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      have_best_q  <= 1'b0;
      have_rival_q <= 1'b0;
      closed_q     <= 1'b0;
    end else begin
      closed_q <= score_valid_q && score_mark_q.last;
      if (score_valid_q) begin
        if (score_mark_q.cand && better) begin
          have_best_q  <= 1'b1;
          have_rival_q <= have_best;
        end else begin
          have_best_q  <= have_best;
          have_rival_q <= have_rival || score_mark_q.cand;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    closed_tone_q <= score_mark_q.tone;
  end

  always_ff @(posedge clk) begin
    if (score_valid_q && score_mark_q.cand) begin
      if (better) begin
        best_q   <= score_q;
        best_k_q <= score_mark_q.k;
        rival_q  <= best_q;
      end else if (second) begin
        rival_q <= score_q;
      end
    end
  end

  // Gap to the rival, then the decision
  logic                       gap_valid_q;
  logic                       gap_best_q;
  logic                       gap_rival_q;
  logic                       gap_tone_q;
  logic signed [VEL_KS_W-1:0] gap_k_q;
  logic        [ SCORE_W-1:0] gap_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_valid_q <= 1'b0;
    end else begin
      gap_valid_q <= closed_q;
    end
  end

  always_ff @(posedge clk) begin
    gap_best_q  <= have_best_q;
    gap_rival_q <= have_rival_q;
    gap_tone_q  <= closed_tone_q;
    gap_k_q     <= best_k_q;
    gap_q       <= rival_q - best_q;
  end

  logic is_weak;
  logic is_resolved;

  assign is_weak     = gap_best_q && gap_rival_q && (gap_q <= SCORE_W'(weak_margin));
  assign is_resolved = gap_best_q && !is_weak;

  // The tone cell takes its wrap count as given
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
      res       <= '0;
    end else begin
      res_valid      <= gap_valid_q;
      res.resolved   <= gap_valid_q && (gap_tone_q || is_resolved);
      res.weak_rival <= gap_valid_q && !gap_tone_q && is_weak;
      if (!gap_valid_q) begin
        res.k <= '0;
      end else if (gap_tone_q) begin
        res.k <= tone_k;
      end else begin
        res.k <= is_resolved ? gap_k_q : '0;
      end
    end
  end

endmodule
