// Frame sequencer

module mrs_ctrl_seq
  import mrs_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Configuration state
  input logic     configured,
  input logic     armed,
  input logic     angle_hold,
  input logic     gen_pending,
  input mrs_cfg_t pending,

  // Stages
  mrs_acq_if.seq   acq,
  mrs_stage_if.seq doppler_stage,
  mrs_stage_if.seq detect_stage,
  mrs_stage_if.seq angle_stage,
  mrs_sig_if.ctrl  sig,

  // Frame state
  output logic                     admit,
  output logic                     admit_generated,
  output logic                     admit_slot,
  output mrs_cfg_t                 ctx         [2],
  output mrs_owner_e               rc_owner    [2],
  output mrs_owner_e               dc_owner    [2],
  output logic       [FRAME_W-1:0] frame_next,
  output logic                     acq_busy,
  output logic                     doppler_busy,
  output logic                     detect_busy,
  output logic                     angle_busy,
  output logic       [        1:0] set_in_use
);

  // Frame slots
  logic       [FRAME_W-1:0] frame_next_q;
  logic       [FRAME_W-1:0] stream_count_q;
  logic                     grant_q;
  logic       [        1:0] in_flight_q;
  logic       [        1:0] acq_done_q;
  logic       [        1:0] doppler_done_q;
  logic       [        1:0] detect_done_q;
  logic       [        1:0] aborted_q;
  logic       [FRAME_W-1:0] slot_frame_q      [2];
  mrs_cfg_t                 ctx_q             [2];
  mrs_owner_e               rc_owner_q        [2];
  mrs_owner_e               dc_owner_q        [2];

  // Stage busy flags, next slots and start outputs
  logic                     doppler_busy_q;
  logic                     detect_busy_q;
  logic                     angle_busy_q;
  logic                     doppler_next_q;
  logic                     detect_next_q;
  logic                     angle_next_q;
  logic                     doppler_start_q;
  logic                     detect_start_q;
  logic                     angle_start_q;
  logic       [FRAME_W-1:0] doppler_frame_q;
  logic       [FRAME_W-1:0] detect_frame_q;
  logic       [FRAME_W-1:0] angle_frame_q;
  logic                     doppler_slot_q;
  logic                     detect_slot_q;
  logic                     angle_slot_q;
  logic                     doppler_aborted_q;
  logic                     detect_aborted_q;
  logic                     angle_aborted_q;

  logic                     slot;
  mrs_cfg_t                 admitted_set;
  logic                     doppler_go;
  logic                     detect_go;
  logic                     angle_go;
  logic                     doppler_done;
  logic                     detect_done;
  logic                     angle_done;

  assign slot = frame_next_q[0];

  // Admit a waiting frame start when its slot is released by every stage. A
  // request still high in the cycle after a grant is not admitted again, because
  // ingest drops it only once it has seen the grant.
  assign admit = acq.req && configured && !in_flight_q[slot] && !grant_q;

  // Doppler of n after acquisition of n, Doppler of n - 1 and detection of n - 1
  assign doppler_go = !doppler_busy_q && in_flight_q[doppler_next_q] &&
                      acq_done_q[doppler_next_q] && (detect_next_q == doppler_next_q) &&
                      !detect_busy_q;

  // Detection of n after Doppler of n, detection of n - 1 and angle of n - 1
  assign detect_go = !detect_busy_q && in_flight_q[detect_next_q] &&
                     doppler_done_q[detect_next_q] && (angle_next_q == detect_next_q) &&
                     !angle_busy_q;

  // Angle of n after detection of n and angle of n - 1, unless held
  assign angle_go = !angle_busy_q && in_flight_q[angle_next_q] && detect_done_q[angle_next_q] &&
                    !angle_hold;

  assign admit_generated = admit && acq.req_generated;

  assign doppler_done = doppler_busy_q && doppler_stage.done;
  assign detect_done = detect_busy_q && detect_stage.done;
  assign angle_done = angle_busy_q && angle_stage.done;

  // Admission. Generated frames take a frame number but no stream count.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_next_q   <= '0;
      stream_count_q <= '0;
      grant_q        <= 1'b0;
    end else begin
      grant_q <= admit;
      if (admit) begin
        frame_next_q <= frame_next_q + 1'b1;
      end
      if (admit && !acq.req_generated) begin
        stream_count_q <= stream_count_q + 1'b1;
      end
    end
  end

  // Take the armed set, or keep the set of the frame before
  always_comb begin
    admitted_set              = armed ? pending : ctx_q[!slot];
    admitted_set.generated    = acq.req_generated;
    admitted_set.stream_count = stream_count_q;
  end

  // Per-slot progress
  for (genvar s = 0; s < 2; s++) begin : g_slot
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_flight_q[s]    <= 1'b0;
        acq_done_q[s]     <= 1'b0;
        doppler_done_q[s] <= 1'b0;
        detect_done_q[s]  <= 1'b0;
        aborted_q[s]      <= 1'b0;
        slot_frame_q[s]   <= '0;
      end else begin
        if (admit && (slot == 1'(s))) begin
          in_flight_q[s]    <= 1'b1;
          acq_done_q[s]     <= 1'b0;
          doppler_done_q[s] <= 1'b0;
          detect_done_q[s]  <= 1'b0;
          aborted_q[s]      <= 1'b0;
          slot_frame_q[s]   <= frame_next_q;
        end
        if (acq.done && (acq.done_slot == 1'(s))) begin
          acq_done_q[s] <= 1'b1;
          aborted_q[s]  <= acq.done_aborted;
        end
        if (doppler_done && (doppler_slot_q == 1'(s))) begin
          doppler_done_q[s] <= 1'b1;
        end
        if (detect_done && (detect_slot_q == 1'(s))) begin
          detect_done_q[s] <= 1'b1;
        end
        if (angle_done && (angle_slot_q == 1'(s))) begin
          in_flight_q[s] <= 1'b0;
        end
      end
    end

    // Slot context. The reset value is never used by a frame, and only keeps
    // the contexts known.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ctx_q[s] <= '0;
      end else if (admit && (slot == 1'(s))) begin
        ctx_q[s] <= admitted_set;
      end
    end

    // Buffer owners
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rc_owner_q[s] <= OWNER_FREE;
        dc_owner_q[s] <= OWNER_FREE;
      end else begin
        if (admit && (slot == 1'(s))) begin
          rc_owner_q[s] <= OWNER_INGEST;
        end else if (doppler_go && (doppler_next_q == 1'(s))) begin
          rc_owner_q[s] <= OWNER_DOPPLER;
        end else if (doppler_done && (doppler_slot_q == 1'(s))) begin
          rc_owner_q[s] <= OWNER_FREE;
        end

        if (doppler_go && (doppler_next_q == 1'(s))) begin
          dc_owner_q[s] <= OWNER_DOPPLER;
        end else if (angle_go && (angle_next_q == 1'(s))) begin
          dc_owner_q[s] <= OWNER_ANGLE;
        end else if (angle_done && (angle_slot_q == 1'(s))) begin
          dc_owner_q[s] <= OWNER_FREE;
        end
      end
    end
  end

  // Doppler stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      doppler_busy_q    <= 1'b0;
      doppler_next_q    <= 1'b0;
      doppler_start_q   <= 1'b0;
      doppler_frame_q   <= '0;
      doppler_slot_q    <= 1'b0;
      doppler_aborted_q <= 1'b0;
    end else begin
      doppler_start_q <= doppler_go;
      if (doppler_go) begin
        doppler_busy_q    <= 1'b1;
        doppler_next_q    <= !doppler_next_q;
        doppler_frame_q   <= slot_frame_q[doppler_next_q];
        doppler_slot_q    <= doppler_next_q;
        doppler_aborted_q <= aborted_q[doppler_next_q];
      end else if (doppler_done) begin
        doppler_busy_q <= 1'b0;
      end
    end
  end

  // Detection stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      detect_busy_q    <= 1'b0;
      detect_next_q    <= 1'b0;
      detect_start_q   <= 1'b0;
      detect_frame_q   <= '0;
      detect_slot_q    <= 1'b0;
      detect_aborted_q <= 1'b0;
    end else begin
      detect_start_q <= detect_go;
      if (detect_go) begin
        detect_busy_q    <= 1'b1;
        detect_next_q    <= !detect_next_q;
        detect_frame_q   <= slot_frame_q[detect_next_q];
        detect_slot_q    <= detect_next_q;
        detect_aborted_q <= aborted_q[detect_next_q];
      end else if (detect_done) begin
        detect_busy_q <= 1'b0;
      end
    end
  end

  // Angle stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      angle_busy_q    <= 1'b0;
      angle_next_q    <= 1'b0;
      angle_start_q   <= 1'b0;
      angle_frame_q   <= '0;
      angle_slot_q    <= 1'b0;
      angle_aborted_q <= 1'b0;
    end else begin
      angle_start_q <= angle_go;
      if (angle_go) begin
        angle_busy_q    <= 1'b1;
        angle_next_q    <= !angle_next_q;
        angle_frame_q   <= slot_frame_q[angle_next_q];
        angle_slot_q    <= angle_next_q;
        angle_aborted_q <= aborted_q[angle_next_q];
      end else if (angle_done) begin
        angle_busy_q <= 1'b0;
      end
    end
  end

  // Stage ports
  assign acq.grant             = admit;
  assign acq.frame             = frame_next_q;
  assign acq.slot              = slot;
  assign acq.gen_pending       = gen_pending;

  assign doppler_stage.start   = doppler_start_q;
  assign doppler_stage.frame   = doppler_frame_q;
  assign doppler_stage.slot    = doppler_slot_q;
  assign doppler_stage.aborted = doppler_aborted_q;

  assign detect_stage.start    = detect_start_q;
  assign detect_stage.frame    = detect_frame_q;
  assign detect_stage.slot     = detect_slot_q;
  assign detect_stage.aborted  = detect_aborted_q;

  assign angle_stage.start     = angle_start_q;
  assign angle_stage.frame     = angle_frame_q;
  assign angle_stage.slot      = angle_slot_q;
  assign angle_stage.aborted   = angle_aborted_q;

  // Signature clears at the admission and at the Doppler start
  assign sig.rc_clear          = admit;
  assign sig.rc_clear_slot     = slot;
  assign sig.dc_clear          = doppler_start_q;
  assign sig.dc_clear_slot     = doppler_slot_q;

  // State for the registers
  assign admit_slot            = slot;
  assign ctx                   = ctx_q;
  assign rc_owner              = rc_owner_q;
  assign dc_owner              = dc_owner_q;
  assign frame_next            = frame_next_q;
  assign acq_busy              = |(in_flight_q & ~acq_done_q);
  assign doppler_busy          = doppler_busy_q;
  assign detect_busy           = detect_busy_q;
  assign angle_busy            = angle_busy_q;

  for (genvar set = 0; set < 2; set++) begin : g_set
    assign set_in_use[set] = (in_flight_q[0] && (ctx_q[0].table_set == 1'(set))) ||
                             (in_flight_q[1] && (ctx_q[1].table_set == 1'(set)));
  end

endmodule
