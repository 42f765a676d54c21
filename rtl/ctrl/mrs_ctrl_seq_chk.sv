// Sequencer checker

module mrs_ctrl_seq_chk
  import mrs_pkg::*;
(
  input logic                                  clk,
  input logic                                  rst_n,
  input logic                                  configured,
  input logic                                  armed,
  input logic                                  angle_hold,
  input logic                                  grant,
  input logic       [FRAME_W-1:0]              grant_frame,
  input logic                                  grant_slot,
  input logic                                  grant_generated,
  input logic       [FRAME_W-1:0]              stream_count,
  input logic                                  acq_done,
  input logic                                  acq_done_slot,
  input logic       [        1:0]              in_flight,
  input logic       [        1:0]              acq_finished,
  input logic       [        2:0]              start,
  input logic       [        2:0]              busy,
  input logic       [        2:0]              done,
  input logic       [        2:0][FRAME_W-1:0] frame,
  input logic       [        2:0]              slot,
  input logic       [        2:0]              aborted,
  input mrs_owner_e                            rc_owner     [2],
  input mrs_owner_e                            dc_owner     [2],
  input mrs_cfg_t                              pending,
  input mrs_cfg_t                              ctx          [2]
);

  localparam int unsigned ANGLE = 2;

  // Admission
  a_grant_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) grant |=> !grant);
  a_grant_configured :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> configured);
  a_grant_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> !in_flight[grant_slot]);
  a_grant_slot_parity :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> grant_slot == grant_frame[0]);
  a_armed_configured :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> configured);

  // An admission takes the armed set, or else the set of the frame before,
  // with its own generated flag and stream count
  logic     admitted_q;
  logic     admitted_slot_q;
  mrs_cfg_t admitted_set_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admitted_q <= 1'b0;
    end else begin
      admitted_q <= grant;
    end
  end

  always_ff @(posedge clk) begin
    admitted_slot_q <= grant_slot;
    admitted_set_q              <= armed ? pending : (grant_slot ? ctx[0] : ctx[1]);
    admitted_set_q.generated    <= grant_generated;
    admitted_set_q.stream_count <= stream_count;
  end

  a_admit_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    admitted_q |-> (admitted_slot_q ? ctx[1] : ctx[0]) == admitted_set_q);

  // A DDM frame in flight has the geometry that its commit was checked for
  for (genvar s = 0; s < 2; s++) begin : g_ddm
    a_ddm_geometry :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_flight[s] && ctx[s].ddm |-> (ctx[s].n_tx >= 4'(DDM_M_MIN)) &&
                                     (ctx[s].n_tx <= 4'(N_TX_MAX)) && (ctx[s].n_ddm != '0) &&
                                     (ctx[s].n_ddm < ctx[s].n_tx));
  end

  // A frame in flight with elevation DML on has 3 to 8 elements
  for (genvar s = 0; s < 2; s++) begin : g_dmle
    a_dmle_len :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_flight[s] && ctx[s].dmle |-> (ctx[s].dmle_len >= EL_LEN_W'(EL_LEN_MIN)) &&
                                      (ctx[s].dmle_len <= EL_LEN_W'(N_EL)));
  end

  // A frame in flight with velocity disambiguation on is a TDM frame that passed the limits
  for (genvar s = 0; s < 2; s++) begin : g_vel
    a_vel_limits :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_flight[s] && ctx[s].vel |-> !ctx[s].ddm && (ctx[s].vel_k != '0) &&
                                     (ctx[s].vel_rho_even >= VEL_RHO_MIN) &&
                                     (ctx[s].vel_rho_even <= VEL_RHO_MAX) &&
                                     (ctx[s].vel_rho_odd >= VEL_RHO_MIN) &&
                                     (ctx[s].vel_rho_odd <= VEL_RHO_MAX));
  end

  // A frame in flight has a tone cell inside its range bins, a wrap count
  // above -16 and a noise width of 16 bits or less
  for (genvar s = 0; s < 2; s++) begin : g_tone
    a_tone_limits :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_flight[s] |-> (!ctx[s].check_cell || ({1'b0, ctx[s].check_range} < ctx[s].n_range)) &&
                       (ctx[s].check_k != -5'sd16) &&
                       (ctx[s].tone_noise <= TONE_NOISE_W'(TONE_NOISE_MAX)));
  end

  // Acquisition ends once per admitted frame
  a_acq_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    acq_done |-> in_flight[acq_done_slot] && !acq_finished[acq_done_slot]);

  // Two frames in flight have consecutive numbers
  logic [FRAME_W-1:0] slot_frame_q[2];

  always_ff @(posedge clk) begin
    if (grant) begin
      slot_frame_q[grant_slot] <= grant_frame;
    end
  end

  a_in_flight_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    &in_flight |-> (slot_frame_q[0] + 1'b1 == slot_frame_q[1]) ||
                   (slot_frame_q[1] + 1'b1 == slot_frame_q[0]));

  // Stage starts and dones
  for (genvar stage = 0; stage < 3; stage++) begin : g_stage
    logic               started_q;
    logic [FRAME_W-1:0] last_frame_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        started_q <= 1'b0;
      end else if (start[stage]) begin
        started_q    <= 1'b1;
        last_frame_q <= frame[stage];
      end
    end

    a_start_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) start[stage] |=> !start[stage]);
    a_start_busy :
    assert property (@(posedge clk) disable iff (!rst_n) start[stage] |-> busy[stage]);
    a_start_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
      start[stage] |-> in_flight[slot[stage]] && (slot[stage] == frame[stage][0]));
    a_frames_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      start[stage] && started_q |-> frame[stage] == last_frame_q + 1'b1);
    a_held_while_busy :
    assert property (@(posedge clk) disable iff (!rst_n) busy[stage] && !done[stage] |=> $stable(
      frame[stage]
    ) && $stable(
      slot[stage]
    ) && $stable(
      aborted[stage]
    ));
    a_done_while_busy :
    assert property (@(posedge clk) disable iff (!rst_n) done[stage] |-> busy[stage]);
  end

  a_angle_hold :
  assert property (@(posedge clk) disable iff (!rst_n) start[ANGLE] |-> !$past(angle_hold));

  // Buffers are owned only by frames in flight, DC[s] by the angle stage only while it runs
  for (genvar s = 0; s < 2; s++) begin : g_buffer
    a_rc_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      rc_owner[s] != OWNER_FREE |-> in_flight[s]);
    a_dc_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      dc_owner[s] != OWNER_FREE |-> in_flight[s]);
    a_dc_angle :
    assert property (@(posedge clk) disable iff (!rst_n)
      dc_owner[s] == OWNER_ANGLE |-> busy[ANGLE] && (slot[ANGLE] == 1'(s)));
  end

endmodule
