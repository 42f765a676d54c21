// DDM row exponent harness under random rows

module tb_row_formal;

  import mrs_pkg::*;

  localparam int unsigned DETECTIONS = 20000;
  localparam int unsigned MAG_W = DDM_SUM_W - 1;

  logic                           clk = 1'b0;
  logic                           reset;
  logic                           row_choice;
  logic [     3:0]                rows_choice;
  logic                           half_choice;
  logic [N_RX-1:0][DDM_SUM_W-1:0] sum_i_choice;
  logic [N_RX-1:0][DDM_SUM_W-1:0] sum_q_choice;
  int                             detections = 0;
  int                             rows_sent = 0;
  int                             shifted = 0;
  int                             resets = 0;
  int                             shown = 0;
  int                             length_seen    [MAG_W + 1];

  always #5 clk = !clk;

  row_formal u_harness (
    .clk         (clk),
    .reset       (reset),
    .row_choice  (row_choice),
    .rows_choice (rows_choice),
    .half_choice (half_choice),
    .sum_i_choice(sum_i_choice),
    .sum_q_choice(sum_q_choice)
  );

  // Count detections, rows and the bit lengths reached
  always_ff @(posedge clk) begin
    if (u_harness.rst_n && u_harness.row_valid) begin
      rows_sent <= rows_sent + 1;
      length_seen[u_harness.row_length] <= length_seen[u_harness.row_length] + 1;
    end
    if (u_harness.rst_n && u_harness.done) begin
      detections <= detections + 1;
      shifted    <= shifted + int'(u_harness.done_shift != '0);
    end
  end

  // Draw a part below 2^length in magnitude, with one part of a row at the
  // edge now and then, so that every bit length from 0 to 36 comes up
  function automatic logic [DDM_SUM_W-1:0] draw_part(int length, bit at_edge);
    logic signed [63:0] value;
    value = {$urandom, $urandom};
    if (at_edge) begin
      value = ($urandom_range(1) != 0) ? (64'sd1 <<< length) - 1 : -(64'sd1 <<< length);
    end else begin
      value = value >>> (64 - length - 1);
    end
    return DDM_SUM_W'(value);
  endfunction

  // Drive random rows, settings and rare resets
  task automatic drive();
    int length;
    int edge_at;
    reset       = ($urandom_range(1999) == 0);
    row_choice  = ($urandom_range(2) != 0);
    rows_choice = 4'($urandom);
    half_choice = 1'($urandom);
    length      = ($urandom_range(9) == 0) ? 0 : $urandom_range(MAG_W);
    edge_at     = $urandom_range(4 * N_RX - 1);
    for (int r = 0; r < N_RX; r++) begin
      sum_i_choice[r] = draw_part(length, edge_at == 2 * r);
      sum_q_choice[r] = draw_part(length, edge_at == 2 * r + 1);
    end
  endtask

  initial begin
    drive();
    while (detections < DETECTIONS) begin
      @(negedge clk);
      drive();
      resets += int'(reset);
      if (detections >= shown + 5000) begin
        shown = detections;
        $display("tb_row_formal: %0d detections", detections);
      end
    end
    for (int b = 0; b <= MAG_W; b++) begin
      if (length_seen[b] == 0) begin
        $fatal(1, "tb_row_formal: no row of bit length %0d", b);
      end
    end
    $display("tb_row_formal: %0d detections, %0d rows, %0d shifted, %0d resets", detections,
             rows_sent, shifted, resets);
    $display("tb_row_formal: no assertion failed");
    $finish;
  end

endmodule
