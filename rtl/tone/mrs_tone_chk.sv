// Tone generator checker

module mrs_tone_chk
  import mrs_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Generated frame and the geometry of its context
  input logic             gen_start,
  input logic       [3:0] n_tx,
  input logic       [7:0] n_loop,
  input logic       [8:0] n_samp,
  input logic             gen_valid,
  input logic             gen_ready,
  input mrs_tuser_t       gen_user,
  input logic             gen_last,

  // Tone requests and sums
  input logic           req_valid,
  input mrs_tone_req_t  req,
  input logic           sum_valid,
  input mrs_tone_pair_t sum,

  // Weight table ports
  input logic weight_read,
  input logic weight_read_set,
  input logic weight_write,
  input logic weight_write_set
);

  // Check the beat handshake
  mrs_hs_chk #(
    .W($bits(mrs_tuser_t) + 1)
  ) u_gen_hs_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(gen_valid),
    .ready(gen_ready),
    .data ({gen_user, gen_last})
  );

  // Count the beats of the frame being emitted
  logic        emitting;
  logic        expect_first;
  logic [31:0] expect_loop;
  logic [31:0] expect_tx;
  logic [31:0] expect_rx;
  logic [31:0] expect_beat;
  logic [31:0] loops;
  logic [31:0] slots;
  logic [31:0] beats;
  logic        line_end;
  logic        frame_end;

  assign line_end = expect_beat + 32'd1 == beats;
  assign frame_end = line_end && (expect_rx + 32'd1 == N_RX) && (expect_tx + 32'd1 == slots)
                  && (expect_loop + 32'd1 == loops);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emitting     <= 1'b0;
      expect_first <= 1'b0;
      expect_loop  <= '0;
      expect_tx    <= '0;
      expect_rx    <= '0;
      expect_beat  <= '0;
      loops        <= '0;
      slots        <= '0;
      beats        <= '0;
    end else if (gen_start) begin
      emitting     <= 1'b1;
      expect_first <= 1'b1;
      expect_loop  <= '0;
      expect_tx    <= '0;
      expect_rx    <= '0;
      expect_beat  <= '0;
      loops        <= 32'(n_loop);
      slots        <= 32'(n_tx);
      beats        <= 32'(n_samp) / 2;
    end else if (gen_valid && gen_ready) begin
      expect_first <= 1'b0;
      expect_beat  <= line_end ? '0 : expect_beat + 32'd1;
      if (line_end) begin
        expect_rx <= (expect_rx + 32'd1) % N_RX;
        if (expect_rx + 32'd1 == N_RX) begin
          expect_tx <= (expect_tx + 32'd1) % slots;
          if (expect_tx + 32'd1 == slots) begin
            expect_loop <= expect_loop + 32'd1;
          end
        end
      end
      if (frame_end) begin
        emitting <= 1'b0;
      end
    end
  end

  // A generated frame starts only when the last one is done
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) gen_start |-> !emitting);

  // Beats only inside a frame, one in every cycle until its last is taken
  a_beat_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) gen_valid |-> emitting);
  a_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) emitting |-> gen_valid);

  // Line order loop, slot, receiver, with TLAST and frame start in place
  a_line_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    gen_valid |-> 32'(gen_user.loop) == expect_loop && 32'(gen_user.tx) == expect_tx
               && 32'(gen_user.rx) == expect_rx);
  a_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    gen_valid |-> gen_user.frame_start == expect_first);
  a_line_last :
  assert property (@(posedge clk) disable iff (!rst_n) gen_valid |-> gen_last == line_end);

  // Sums come exactly TONE_LATENCY cycles after their requests
  logic [TONE_LATENCY-1:0] requested;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requested <= '0;
    end else begin
      requested <= {requested[TONE_LATENCY-2:0], req_valid};
    end
  end

  a_sum_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) sum_valid == requested[TONE_LATENCY-1]);
  a_sum_known :
  assert property (@(posedge clk) disable iff (!rst_n) sum_valid |-> !$isunknown(sum));

  // Requests name a channel of the weight table, and a frame starts on beat 0
  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !$isunknown(req));
  a_request_slot :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> 32'(req.tx) < N_TX_MAX);
  a_first_on_beat_zero :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && req.first |-> req.beat == '0);

  // A weight write never meets a read of its own set, because the RAM has one port
  a_weight_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(weight_read && weight_write && weight_read_set == weight_write_set));

  // Generator and service at their limits
  cover property (@(posedge clk) disable iff (!rst_n) gen_valid && !gen_ready);
  cover property (@(posedge clk) disable iff (!rst_n) gen_valid && gen_ready && frame_end);
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && requested[0] && req.beat == '0);

endmodule
