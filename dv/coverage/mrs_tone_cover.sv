// Injected-tone self-test cover points

module mrs_tone_cover
  import mrs_pkg::*;
(
  input logic            clk,
  input logic            rst_n,

  // Request and admissions
  input logic            gen_pending,
  input logic            req,
  input logic            req_generated,
  input logic            grant,
  input logic            selftest_write,
  input logic [1:0]      slot_busy,
  input logic            acq_done,

  // Contexts at the detection stage start
  input logic            detect_start,
  input logic            detect_slot,
  input logic [1:0]      ctx_add,
  input logic [1:0]      ctx_generated,
  input logic [1:0]      ctx_bfp,
  input logic [1:0]      ctx_ddm,
  input logic [1:0]      ctx_vel,
  input logic [1:0]      ctx_noise_on,
  input logic [1:0]      ctx_k_on,

  // Self-test results with the summaries' responses
  input logic            stt_valid,
  input mrs_stt_status_t stt_status
);

  logic stream_waits_q;
  logic in_acquisition_q;
  logic tone_on;
  logic two_in_flight;

  // Note a stream frame start waiting for admission, and a stream frame in acquisition
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_waits_q   <= 1'b0;
      in_acquisition_q <= 1'b0;
    end else begin
      stream_waits_q <= req && !req_generated && !grant;
      if (grant) begin
        in_acquisition_q <= 1'b1;
      end else if (acq_done) begin
        in_acquisition_q <= 1'b0;
      end
    end
  end

  assign tone_on       = ctx_add[detect_slot] || ctx_generated[detect_slot];
  assign two_in_flight = slot_busy == 2'b11;

  // Request at each meeting point
  tone_request_idle: cover property (@(posedge clk) disable iff (!rst_n)
    selftest_write && !gen_pending && !req && !in_acquisition_q);

  tone_request_in_frame: cover property (@(posedge clk) disable iff (!rst_n)
    selftest_write && !gen_pending && in_acquisition_q);

  tone_request_pending: cover property (@(posedge clk) disable iff (!rst_n)
    selftest_write && gen_pending);

  tone_overtake: cover property (@(posedge clk) disable iff (!rst_n)
    stream_waits_q && req && req_generated);

  tone_wait_two_frames: cover property (@(posedge clk) disable iff (!rst_n)
    req && req_generated && !grant && two_in_flight);

  // Generated frames and add mode in each cube format and MIMO mode
  tone_generated_16bit: cover property (@(posedge clk) disable iff (!rst_n)
    detect_start && ctx_generated[detect_slot] && !ctx_bfp[detect_slot]);

  tone_generated_bfp: cover property (@(posedge clk) disable iff (!rst_n)
    detect_start && ctx_generated[detect_slot] && ctx_bfp[detect_slot]);

  tone_generated_ddm: cover property (@(posedge clk) disable iff (!rst_n)
    detect_start && ctx_generated[detect_slot] && ctx_ddm[detect_slot]);

  tone_add_16bit: cover property (@(posedge clk) disable iff (!rst_n)
    detect_start && ctx_add[detect_slot] && !ctx_generated[detect_slot] && !ctx_bfp[detect_slot]);

  tone_add_bfp: cover property (@(posedge clk) disable iff (!rst_n)
    detect_start && ctx_add[detect_slot] && !ctx_generated[detect_slot] && ctx_bfp[detect_slot]);

  tone_add_ddm: cover property (@(posedge clk) disable iff (!rst_n)
    detect_start && ctx_add[detect_slot] && !ctx_generated[detect_slot] && ctx_ddm[detect_slot]);

  // Wrap count of the tone and noise
  tone_k_nonzero: cover property (@(posedge clk) disable iff (!rst_n)
    detect_start && tone_on && ctx_vel[detect_slot] && ctx_k_on[detect_slot]);

  tone_noise_on: cover property (@(posedge clk) disable iff (!rst_n)
    detect_start && tone_on && ctx_noise_on[detect_slot]);

  // Each outcome of the cell check
  tone_cell_passed: cover property (@(posedge clk) disable iff (!rst_n)
    stt_valid && (stt_status.cell_check == CELL_PASSED));

  tone_cell_failed: cover property (@(posedge clk) disable iff (!rst_n)
    stt_valid && (stt_status.cell_check == CELL_FAILED));

  tone_cell_aborted: cover property (@(posedge clk) disable iff (!rst_n)
    stt_valid && (stt_status.cell_check == CELL_ABORTED));

  tone_cell_dropped: cover property (@(posedge clk) disable iff (!rst_n)
    stt_valid && (stt_status.cell_check == CELL_DROPPED));

  // Each signature compare passing and failing
  for (genvar i = 0; i < SIG_NUM; i++) begin : g_sig
    passed: cover property (@(posedge clk) disable iff (!rst_n)
      stt_valid && (stt_status.sig_check[i] == SIG_PASSED));

    failed: cover property (@(posedge clk) disable iff (!rst_n)
      stt_valid && (stt_status.sig_check[i] == SIG_FAILED));
  end

endmodule
