// Generated frame beat source

module mrs_tone_gen
  import mrs_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Start and geometry of the frame
  input logic       start,
  input logic [3:0] n_tx,
  input logic [7:0] n_loop,
  input logic [7:0] line_beats,

  // Beats to ingest
  output logic       valid,
  input  logic       ready,
  output mrs_tuser_t user,
  output logic       last
);

  logic                   active_q;
  logic                   first_q;
  logic                   line_last_q;
  logic [     LOOP_W-1:0] loop_q;
  logic [       TX_W-1:0] tx_q;
  logic [       RX_W-1:0] rx_q;
  logic [TONE_BEAT_W-1:0] beat_q;
  logic [     LOOP_W-1:0] last_loop_q;
  logic [       TX_W-1:0] last_tx_q;
  logic [TONE_BEAT_W-1:0] last_beat_q;

  logic                   advance;
  logic                   rx_last;
  logic                   tx_last;
  logic                   loop_last;
  logic                   frame_last;
  logic [TONE_BEAT_W-1:0] start_last_beat;
  logic [TONE_BEAT_W-1:0] next_beat;

  assign advance    = active_q && ready;
  assign rx_last    = rx_q == RX_W'(N_RX - 1);
  assign tx_last    = tx_q == last_tx_q;
  assign loop_last  = loop_q == last_loop_q;
  assign frame_last = line_last_q && rx_last && tx_last && loop_last;
  assign next_beat  = line_last_q ? '0 : beat_q + TONE_BEAT_W'(1);

  assign start_last_beat = TONE_BEAT_W'(line_beats - 8'd1);

  // Frame state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      first_q     <= 1'b0;
      line_last_q <= 1'b0;
      loop_q      <= '0;
      tx_q        <= '0;
      rx_q        <= '0;
      beat_q      <= '0;
      last_loop_q <= '0;
      last_tx_q   <= '0;
      last_beat_q <= '0;
    end else if (start) begin
      active_q    <= 1'b1;
      first_q     <= 1'b1;
      line_last_q <= start_last_beat == '0;
      loop_q      <= '0;
      tx_q        <= '0;
      rx_q        <= '0;
      beat_q      <= '0;
      last_loop_q <= LOOP_W'(n_loop - 8'd1);
      last_tx_q   <= n_tx - 4'd1;
      last_beat_q <= start_last_beat;
    end else if (advance) begin
      first_q     <= 1'b0;
      beat_q      <= next_beat;
      line_last_q <= next_beat == last_beat_q;

      // Step receiver, then slot, then loop at the end of a line
      if (line_last_q) begin
        rx_q <= rx_q + RX_W'(1);
        if (rx_last) begin
          tx_q <= tx_last ? '0 : tx_q + TX_W'(1);
          if (tx_last) begin
            loop_q <= loop_q + LOOP_W'(1);
          end
        end
      end

      if (frame_last) begin
        active_q <= 1'b0;
      end
    end
  end

  assign valid = active_q;
  assign last  = line_last_q;
  assign user  = '{frame_start: first_q, loop: loop_q, tx: tx_q, rx: rx_q};

endmodule
