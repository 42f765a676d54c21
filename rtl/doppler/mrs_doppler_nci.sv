// Doppler NCI power, accumulation over slot pairs and map encoding

module mrs_doppler_nci
  import mrs_pkg::*;
  import mrs_doppler_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Cube beats, four per cell
  input logic                        beat_valid,
  input mrs_cplx16_t                 beat_data      [OUT_BANKS],
  input logic        [  RANGE_W-1:0] beat_range,
  input logic        [DOPPLER_W-1:0] beat_doppler,
  input logic                        beat_cell_last,
  input logic                        beat_first_pair,
  input logic                        beat_last_pair,

         mrs_nci_if.doppler nci,
  output logic              busy
);

  localparam int unsigned SQUARE_W = 2 * SAMPLE_W;
  localparam int unsigned CH_POWER_W = SQUARE_W + 1;
  localparam int unsigned BEAT_POWER_W = CH_POWER_W + 3;
  localparam int unsigned CELL_POWER_W = BEAT_POWER_W + 2;
  localparam int unsigned ACC_DEPTH = LANES * FFT_POINTS;
  localparam int unsigned LEAD_W = $clog2(POWER_W);
  localparam int unsigned TREE_LAT = 3;
  localparam int unsigned BEAT_LAT = 3 + TREE_LAT;
  localparam int unsigned LATENCY = BEAT_LAT + 4;

  typedef struct packed {
    logic                 valid;
    logic [RANGE_W-1:0]   range;
    logic [DOPPLER_W-1:0] doppler;
    logic                 cell_last;
    logic                 first_pair;
    logic                 last_pair;
  } meta_t;

  meta_t                          meta_q      [  LATENCY];
  mrs_cplx16_t                    operand_q   [OUT_BANKS];
  logic        [    SQUARE_W-1:0] square_i_q  [OUT_BANKS];
  logic        [    SQUARE_W-1:0] square_q_q  [OUT_BANKS];
  logic        [  CH_POWER_W-1:0] channel_q   [OUT_BANKS];
  logic        [    CH_POWER_W:0] tree4_q     [        4];
  logic        [  CH_POWER_W+1:0] tree2_q     [        2];
  logic        [BEAT_POWER_W-1:0] beat_q;
  logic        [CELL_POWER_W-1:0] cell_acc;
  logic        [CELL_POWER_W-1:0] cell_sum_q;
  logic        [      CELL_W-1:0] acc_raddr;
  logic                           acc_re;
  logic        [     POWER_W-1:0] acc_rdata;
  logic        [     POWER_W-1:0] total_q;
  logic        [      LEAD_W-1:0] lead_q;
  logic        [     POWER_W-1:0] total_enc_q;
  logic        [     LATENCY-1:0] valid_bits;

  // Timing of the metadata
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < LATENCY; stage++) begin
        meta_q[stage].valid <= 1'b0;
      end
    end else begin
      meta_q[0].valid <= beat_valid;
      for (int stage = 1; stage < LATENCY; stage++) begin
        meta_q[stage].valid <= meta_q[stage-1].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    meta_q[0].range      <= beat_range;
    meta_q[0].doppler    <= beat_doppler;
    meta_q[0].cell_last  <= beat_cell_last;
    meta_q[0].first_pair <= beat_first_pair;
    meta_q[0].last_pair  <= beat_last_pair;
    for (int stage = 1; stage < LATENCY; stage++) begin
      meta_q[stage].range      <= meta_q[stage-1].range;
      meta_q[stage].doppler    <= meta_q[stage-1].doppler;
      meta_q[stage].cell_last  <= meta_q[stage-1].cell_last;
      meta_q[stage].first_pair <= meta_q[stage-1].first_pair;
      meta_q[stage].last_pair  <= meta_q[stage-1].last_pair;
    end
  end

  // Square and sum the eight channels of a beat
  always_ff @(posedge clk) begin
    operand_q <= beat_data;
    for (int channel = 0; channel < OUT_BANKS; channel++) begin
      logic signed [SQUARE_W-1:0] product_i;
      logic signed [SQUARE_W-1:0] product_q;
      product_i = operand_q[channel].i * operand_q[channel].i;
      product_q = operand_q[channel].q * operand_q[channel].q;
      square_i_q[channel] <= product_i;
      square_q_q[channel] <= product_q;
      channel_q[channel]  <= CH_POWER_W'(square_i_q[channel]) + CH_POWER_W'(square_q_q[channel]);
    end
    for (int node = 0; node < 4; node++) begin
      tree4_q[node] <= (CH_POWER_W + 1)'(channel_q[2*node]) + (CH_POWER_W + 1)'(channel_q[2*node+1]);
    end
    for (int node = 0; node < 2; node++) begin
      tree2_q[node] <= (CH_POWER_W + 2)'(tree4_q[2*node]) + (CH_POWER_W + 2)'(tree4_q[2*node+1]);
    end
    beat_q <= BEAT_POWER_W'(tree2_q[0]) + BEAT_POWER_W'(tree2_q[1]);
  end

  // Sum the four beats of a cell
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_acc <= '0;
    end else if (meta_q[BEAT_LAT-1].valid) begin
      cell_acc <= meta_q[BEAT_LAT-1].cell_last ? '0 : cell_acc + CELL_POWER_W'(beat_q);
    end
  end

  always_ff @(posedge clk) begin
    cell_sum_q <= cell_acc + CELL_POWER_W'(beat_q);
  end

  // Add the sum of the earlier pairs of the block
  assign acc_re    = meta_q[BEAT_LAT-1].valid && meta_q[BEAT_LAT-1].cell_last
                   && !meta_q[BEAT_LAT-1].first_pair;
  assign acc_raddr = {meta_q[BEAT_LAT-1].range[0], meta_q[BEAT_LAT-1].doppler};

  mrs_ram_1r1w #(
    .DEPTH(ACC_DEPTH),
    .WIDTH(POWER_W)
  ) u_acc (
    .clk(clk),
    .we(meta_q[BEAT_LAT+1].valid && meta_q[BEAT_LAT+1].cell_last && !meta_q[BEAT_LAT+1].last_pair),
    .waddr({meta_q[BEAT_LAT+1].range[0], meta_q[BEAT_LAT+1].doppler}),
    .wdata(total_q),
    .re(acc_re),
    .raddr(acc_raddr),
    .rdata(acc_rdata)
  );

  always_ff @(posedge clk) begin
    if (meta_q[BEAT_LAT].first_pair) begin
      total_q <= POWER_W'(cell_sum_q);
    end else begin
      total_q <= acc_rdata + POWER_W'(cell_sum_q);
    end
  end

  // Encode: exponent from the leading one, eleven mantissa bits below it
  always_ff @(posedge clk) begin
    lead_q <= '0;
    for (int position = 0; position < POWER_W; position++) begin
      if (total_q[position]) begin
        lead_q <= LEAD_W'(position);
      end
    end
    total_enc_q <= total_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nci.wr <= 1'b0;
    end else begin
      nci.wr <= meta_q[BEAT_LAT+2].valid && meta_q[BEAT_LAT+2].cell_last
              && meta_q[BEAT_LAT+2].last_pair;
    end
  end

  always_ff @(posedge clk) begin
    nci.addr <= {meta_q[BEAT_LAT+2].range, meta_q[BEAT_LAT+2].doppler};
    if (lead_q < LEAD_W'(NCI_MANT_W)) begin
      nci.data <= {NCI_EXP_W'(0), total_enc_q[NCI_MANT_W-1:0]};
    end else begin
      nci.data <= {
        NCI_EXP_W'(lead_q - LEAD_W'(NCI_MANT_W - 1)),
        NCI_MANT_W'(total_enc_q >> (lead_q - LEAD_W'(NCI_MANT_W)))
      };
    end
  end

  // Work in flight
  always_comb begin
    for (int stage = 0; stage < LATENCY; stage++) begin
      valid_bits[stage] = meta_q[stage].valid;
    end
  end

  assign busy = (|valid_bits) || nci.wr;

endmodule
