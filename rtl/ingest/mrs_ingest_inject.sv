// Ingest tone injection

module mrs_ingest_inject
  import mrs_pkg::*;
  import mrs_ingest_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Judged beat or abort marker of a frame with the tone on
  input logic                     in_valid,
  input entry_t                   in_entry,
  input logic                     in_frame_first,
  input logic   [AXIS_DATA_W-1:0] in_data,

  // Tone generator
  output logic           tone_req_valid,
  output mrs_tone_req_t  tone_req,
  input  logic           tone_sum_valid,
  input  mrs_tone_pair_t tone_sum,

  // Entry with the tone added
  output logic                     out_valid,
  output entry_t                   out_entry,
  output logic   [AXIS_DATA_W-1:0] out_data,
  output logic                     busy
);

  localparam int unsigned DELAY = TONE_LATENCY + 1;
  localparam int unsigned WIDE_W = TONE_SUM_W + 1;

  logic                             request_valid;
  entry_t                           request_entry;
  logic                             request_frame_first;
  logic           [AXIS_DATA_W-1:0] request_data;
  logic           [      DELAY-1:0] delay_valid;
  entry_t                           delay_entry         [DELAY];
  logic           [AXIS_DATA_W-1:0] delay_data          [DELAY];
  mrs_tone_pair_t                   sum_q;

  // Request stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
    end else begin
      request_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      request_entry       <= in_entry;
      request_frame_first <= in_frame_first;
      request_data        <= in_data;
    end
  end

  // Ask for the tone of every beat; abort markers carry no samples
  assign tone_req_valid = request_valid && request_entry.is_beat;

  always_comb begin
    tone_req       = '0;
    tone_req.slot  = request_entry.slot;
    tone_req.loop  = request_entry.loop;
    tone_req.tx    = request_entry.tx;
    tone_req.rx    = request_entry.rx;
    tone_req.beat  = request_entry.index;
    tone_req.first = request_frame_first;
  end

  // Hold the entry until its sums come back. The sums are registered on
  // arrival, so the delay is one stage longer than the tone latency
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay_valid <= '0;
    end else begin
      delay_valid <= {delay_valid[DELAY-2:0], request_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (request_valid) begin
      delay_entry[0] <= request_entry;
      delay_data[0]  <= request_data;
    end
    for (int d = 1; d < DELAY; d++) begin
      if (delay_valid[d-1]) begin
        delay_entry[d] <= delay_entry[d-1];
        delay_data[d]  <= delay_data[d-1];
      end
    end
  end

  // Take the sums
  always_ff @(posedge clk) begin
    if (tone_sum_valid) begin
      sum_q <= tone_sum;
    end
  end

  // Add and saturate each component
  for (genvar s = 0; s < 2; s++) begin : g_sample
    mrs_cplx16_t              sample;
    logic signed [WIDE_W-1:0] wide_i;
    logic signed [WIDE_W-1:0] wide_q;
    mrs_cplx16_t              result;

    assign sample = delay_data[DELAY-1][2*SAMPLE_W*s+:2*SAMPLE_W];
    assign wide_i = WIDE_W'(sample.i) + WIDE_W'(sum_q[s].i);
    assign wide_q = WIDE_W'(sample.q) + WIDE_W'(sum_q[s].q);

    mrs_ingest_sat #(
      .IN_W (WIDE_W),
      .OUT_W(SAMPLE_W)
    ) u_sat_i (
      .in_value (wide_i),
      .out_value(result.i)
    );

    mrs_ingest_sat #(
      .IN_W (WIDE_W),
      .OUT_W(SAMPLE_W)
    ) u_sat_q (
      .in_value (wide_q),
      .out_value(result.q)
    );

    assign out_data[2*SAMPLE_W*s+:2*SAMPLE_W] = result;
  end

  assign out_valid = delay_valid[DELAY-1];
  assign out_entry = delay_entry[DELAY-1];
  assign busy = request_valid || (delay_valid != '0);

endmodule
