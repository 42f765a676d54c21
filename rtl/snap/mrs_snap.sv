// Snapshot fetch and calibration

module mrs_snap
  import mrs_pkg::*;
#(
  localparam int unsigned SLOTS = 16,
  localparam int unsigned SLOT_W = $clog2(SLOTS),
  localparam int unsigned SLOT_CNT_W = $clog2(SLOTS + 1),
  localparam int unsigned ELEMS = N_AZ + N_EL,
  localparam int unsigned ELEM_W = $clog2(ELEMS),
  localparam int unsigned BEAT_W = $clog2(SNAP_BEATS),
  localparam int unsigned GROUP_W = $clog2(BFP_GROUPS_MAX + 1),
  localparam int unsigned GROUP_SHIFT = $clog2(BFP_GROUP_SLOTS),
  localparam int unsigned GROUP_CH_SHIFT = $clog2(N_RX * BFP_GROUP_SLOTS),
  localparam int unsigned MAP_DEPTH = 2 * ELEMS,
  localparam int unsigned MAP_ADDR_W = $clog2(MAP_DEPTH),
  localparam int unsigned CAL_DEPTH = 2 * N_CH,
  localparam int unsigned CAL_ADDR_W = $clog2(CAL_DEPTH),
  localparam int unsigned COEF_WORD_W = 32,
  localparam int unsigned SAMPLE_BITS = $bits(mrs_cplx16_t),
  localparam int unsigned LANES = AXI_DATA_W / SAMPLE_BITS,
  localparam int unsigned LANE_W = $clog2(LANES),
  localparam int unsigned ELEM_FIFO_DEPTH = 16,
  localparam int unsigned ELEM_CNT_W = $clog2(ELEM_FIFO_DEPTH + 1),
  localparam int unsigned META_FIFO_DEPTH = 4,
  localparam int unsigned META_CNT_W = $clog2(META_FIFO_DEPTH + 1),
  localparam int unsigned CAL_LATENCY = 3,
  localparam int unsigned VEL_DELAY = 9,
  localparam int unsigned PIPE_CNT_W = $clog2(CAL_LATENCY + VEL_DELAY + 3)
) (
  input logic                clk,
  input logic                rst_n,
        mrs_cfg_if.unit      cfg,
        mrs_tbl_if.unit      tbl,
        mrs_stage_if.monitor angle_stage,
        mrs_hs_if.sink       det,
        mrs_rd_if.client     snap_rd,
        mrs_hs_if.source     bf_elem,
        mrs_hs_if.source     dml_elem,
        mrs_hs_if.source     el_elem,
        mrs_hs_if.source     meta,
        mrs_evt_if.snap      evt
);

  // Element side data that travels with the calibration pipeline
  typedef struct packed {
    logic [ELEM_W-1:0]    index;
    logic                 last;
    logic                 read_error;
    logic [NCI_W-1:0]     noise;
    logic [DDM_EXP_W-1:0] ddm_exp;
  } side_t;

  // Element side data and coefficient through the velocity rotation
  typedef struct packed {
    side_t                  side;
    logic [COEF_WORD_W-1:0] coef;
  } vel_tag_t;

  // Beat of a BFP snapshot through the decoder
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [TX_W-1:0]   index;
    logic              last;
    logic              error;
  } block_tag_t;

  // Frame context
  logic                            cube_slot_q;
  logic                            table_set_q;
  logic                            bfp_q;
  logic          [    GROUP_W-1:0] groups_q;
  logic          [         TX_W:0] start_n_tx;
  logic                            ddm_q;
  logic          [       TX_W-1:0] ddm_rows_q;
  logic          [       TX_W-1:0] ddm_n_q;
  logic          [ DDM_WEAK_W-1:0] ddm_weak_q;
  logic                            vel_q;

  // List intake and request
  mrs_det_msg_t                    det_msg;
  logic                            det_take;
  logic                            alloc;
  logic                            req_valid_q;
  mrs_mreq_t                       req_q;

  // Landing slots
  logic          [     SLOT_W-1:0] issue_ptr_q;
  logic          [     SLOT_W-1:0] read_ptr_q;
  logic          [ SLOT_CNT_W-1:0] in_flight_q;
  mrs_det_t                        slot_det_q           [      SLOTS];
  mrs_vel_res_t                    slot_vel_q           [      SLOTS];
  logic          [      SLOTS-1:0] slot_landed_q;
  logic          [      SLOTS-1:0] slot_error_q;
  logic          [      SLOTS-1:0] slot_format_q;
  logic          [     BEAT_W-1:0] beat_q;
  logic                            beat_error_q;
  logic                            beat_format_q;
  logic                            raw_valid;
  logic                            land_valid;
  logic                            land_last;
  logic          [     SLOT_W-1:0] land_slot;
  logic                            land_error;
  logic                            land_format;
  logic                            read_error_event_q;
  logic                            format_event_q;

  // Decoder
  logic                            dec_in_valid;
  logic                            dec_in_ready;
  block_tag_t                      dec_in_tag;
  logic                            dec_out_valid;
  mrs_cplx16_t   [       N_RX-1:0] dec_out_sample;
  logic                            dec_out_format_error;
  block_tag_t                      dec_out_tag;

  // Readout
  logic          [     ELEM_W-1:0] elem_q;
  logic                            elem_last;
  logic                            issue;
  logic                            free;
  logic          [     SLOT_W-1:0] free_slot;
  logic                            head_landed;
  logic                            credit_ok;
  logic                            meta_ok;

  // Calibration pipeline
  logic                            r1_valid_q;
  logic          [     SLOT_W-1:0] r1_slot_q;
  side_t                           r1_side_q;
  logic                            r2_valid_q;
  logic          [     SLOT_W-1:0] r2_slot_q;
  side_t                           r2_side_q;
  logic          [     LANE_W-1:0] r2_lane_q;
  logic                            r2_zero_q;
  logic                            r1_half_q;
  logic                            head_rotate;
  logic                            r1_rotate_q;
  logic signed   [   VEL_KS_W-1:0] r1_wraps_q;
  logic                            r2_half_q;
  logic                            r3_valid_q;
  side_t                           r3_side_q;
  logic          [COEF_WORD_W-1:0] r3_coef_q;
  logic                            cal_in_valid;
  side_t                           cal_in_side;
  mrs_cplx16_t                     cal_sample;
  logic          [COEF_WORD_W-1:0] cal_coef;
  mrs_cplx16_t                     land_sample;
  logic          [CAL_LATENCY-1:0] cal_valid_q;
  side_t                           cal_side_q           [CAL_LATENCY];
  logic          [       CH_W-1:0] channel;
  logic                            channel_ok;
  logic                            channel_read;
  logic                            unread_group;
  logic          [     BEAT_W-1:0] land_rpos;
  logic          [ MAP_ADDR_W-1:0] map_raddr;
  logic          [       CH_W-1:0] map_rdata;
  logic          [ AXI_DATA_W-1:0] land_rdata;
  logic          [ CAL_ADDR_W-1:0] cal_raddr;
  logic          [COEF_WORD_W-1:0] cal_rdata;
  mrs_cplx_cal_t                   cal_value;
  mrs_elem_t                       elem_out;

  // Velocity rotation
  vel_tag_t                        vel_in_tag;
  logic                            vel_valid;
  mrs_cplx16_t                     vel_sample;
  vel_tag_t                        vel_tag;
  logic                            long_path;

  // Demultiplexer
  logic          [     SLOT_W-1:0] ddm_next_slot;
  logic                            ddm_pair_read;
  logic          [     SLOT_W-1:0] ddm_pair_slot;
  logic          [       TX_W-1:0] ddm_pair_index;
  mrs_cplx16_t   [       N_RX-1:0] ddm_pair_data;
  mrs_cplx16_t                     ddm_sample;
  logic                            ddm_head_ready;
  logic                            ddm_head_half;
  mrs_ddm_res_t                    ddm_head_result;
  logic                            ddm_head_taken;
  logic                            ddm_release;
  mrs_ddm_res_t                    ddm_failed;

  // Tables
  logic                            map_we;
  logic          [ MAP_ADDR_W-1:0] map_waddr;
  logic                            cal_we;
  logic          [ CAL_ADDR_W-1:0] cal_waddr;

  // Output buffers
  logic                            bf_in_ready;
  logic                            dml_in_ready;
  logic                            el_in_ready;
  logic          [ ELEM_CNT_W-1:0] bf_count;
  logic          [ ELEM_CNT_W-1:0] dml_count;
  logic          [ ELEM_CNT_W-1:0] el_count;
  logic          [ ELEM_CNT_W-1:0] bf_used;
  logic          [ ELEM_CNT_W-1:0] dml_used;
  logic          [ ELEM_CNT_W-1:0] el_used;
  logic          [ PIPE_CNT_W-1:0] pipe_q;
  logic                            push;
  logic                            meta_push;
  mrs_meta_t                       meta_in;
  logic                            meta_in_ready;
  logic          [ META_CNT_W-1:0] meta_count;
  logic                            unused_fifo_state;

  // End of list
  logic                            end_pending_q;
  logic          [  DET_CNT_W-1:0] end_total_q;
  logic          [  DET_CNT_W-1:0] end_drops_q;
  logic                            end_no_map_q;
  logic                            end_tone_dropped_q;
  logic                            end_push;

  // Latch the cube slot, table set and cube format of the frame
  assign start_n_tx = {1'b0, cfg.ctx[angle_stage.slot].n_tx};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cube_slot_q <= 1'b0;
      table_set_q <= 1'b0;
      bfp_q       <= 1'b0;
      groups_q    <= '0;
      ddm_q       <= 1'b0;
      vel_q       <= 1'b0;
    end else if (angle_stage.start) begin
      cube_slot_q <= angle_stage.slot;
      table_set_q <= cfg.ctx[angle_stage.slot].table_set;
      bfp_q       <= cfg.ctx[angle_stage.slot].cube_bfp;
      groups_q    <= GROUP_W'((start_n_tx + (TX_W + 1)'(BFP_GROUP_SLOTS - 1)) >> GROUP_SHIFT);
      ddm_q       <= cfg.ctx[angle_stage.slot].ddm;
      vel_q       <= cfg.ctx[angle_stage.slot].vel && !cfg.ctx[angle_stage.slot].ddm;
    end
  end

  // Latch the DDM geometry, with M kept within 2 to 12 so that a refused
  // setting can never index past the result buffer
  always_ff @(posedge clk) begin
    if (angle_stage.start) begin
      ddm_rows_q <= (start_n_tx < (TX_W + 1)'(DDM_M_MIN)) ? TX_W'(DDM_M_MIN)
                  : (start_n_tx > (TX_W + 1)'(N_TX_MAX)) ? TX_W'(N_TX_MAX) : TX_W'(start_n_tx);
      ddm_n_q <= cfg.ctx[angle_stage.slot].n_ddm;
      ddm_weak_q <= cfg.ctx[angle_stage.slot].ddm_weak;
    end
  end

  // Take a list entry once a landing slot is reserved for it, never in reset
  // and never in the cycle that latches the frame context
  assign det_msg = det.data;
  assign det.ready = rst_n && !angle_stage.start && !end_pending_q && !req_valid_q
                  && (in_flight_q != SLOT_CNT_W'(SLOTS));
  assign det_take = det.valid && det.ready;
  assign alloc = det_take && !det_msg.is_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (alloc) begin
      req_valid_q <= 1'b1;
    end else if (snap_rd.req_ready) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      req_q         <= '0;
      req_q.slot    <= cube_slot_q;
      req_q.range   <= det_msg.det.range;
      req_q.doppler <= det_msg.det.doppler;
      req_q.tag     <= issue_ptr_q;
    end
  end

  assign snap_rd.req_valid = req_valid_q;
  assign snap_rd.req       = req_q;

  // Keep the list entry and its wrap count in each slot
  always_ff @(posedge clk) begin
    if (alloc) begin
      slot_det_q[issue_ptr_q] <= det_msg.det;
      slot_vel_q[issue_ptr_q] <= det_msg.vel;
    end
  end

  // Count reserved slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_ptr_q <= '0;
      in_flight_q <= '0;
    end else begin
      if (alloc) begin
        issue_ptr_q <= issue_ptr_q + 1'b1;
      end
      in_flight_q <= in_flight_q + SLOT_CNT_W'(alloc) - SLOT_CNT_W'(free);
    end
  end

  // Count the beats of the snapshot that is arriving
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (snap_rd.data_valid) begin
      beat_q <= snap_rd.data_last ? '0 : beat_q + 1'b1;
    end
  end

  // Decode the blocks of a BFP snapshot
  assign raw_valid        = snap_rd.data_valid && !bfp_q;
  assign dec_in_valid     = snap_rd.data_valid && bfp_q;
  assign dec_in_tag.slot  = snap_rd.data_tag;
  assign dec_in_tag.index = TX_W'(beat_q);
  assign dec_in_tag.last  = snap_rd.data_last;
  assign dec_in_tag.error = snap_rd.data_error;

  mrs_bfp_dec #(
    .TAG_W($bits(block_tag_t))
  ) u_dec (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (dec_in_valid),
    .in_ready        (dec_in_ready),
    .in_block        (snap_rd.data),
    .in_tag          (dec_in_tag),
    .out_valid       (dec_out_valid),
    .out_ready       (1'b1),
    .out_sample      (dec_out_sample),
    .out_format_error(dec_out_format_error),
    .out_tag         (dec_out_tag)
  );

  // Land 16-bit beats as they arrive and BFP beats once decoded. The exponent
  // of a beat answered with an error is not checked.
  assign land_valid = raw_valid || dec_out_valid;
  assign land_last = raw_valid ? snap_rd.data_last : dec_out_valid && dec_out_tag.last;
  assign land_slot = raw_valid ? snap_rd.data_tag : dec_out_tag.slot;
  assign land_format = dec_out_valid && dec_out_format_error && !dec_out_tag.error;
  assign land_error  = beat_error_q || land_format
                    || (raw_valid ? snap_rd.data_error : dec_out_valid && dec_out_tag.error);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_error_q  <= 1'b0;
      beat_format_q <= 1'b0;
    end else if (land_valid) begin
      beat_error_q  <= land_last ? 1'b0 : land_error;
      beat_format_q <= land_last ? 1'b0 : beat_format_q || land_format;
    end
  end

  mrs_snap_land #(
    .SLOTS(SLOTS)
  ) u_land (
    .clk        (clk),
    .raw_valid  (raw_valid),
    .raw_slot   (snap_rd.data_tag),
    .raw_pos    (beat_q),
    .raw_data   (snap_rd.data),
    .block_valid(dec_out_valid),
    .block_slot (dec_out_tag.slot),
    .block_index(dec_out_tag.index),
    .block_data (dec_out_sample),
    .read       (channel_read),
    .read_slot  (r1_slot_q),
    .read_pos   (land_rpos),
    .read_data  (land_rdata),
    .pair_read  (ddm_pair_read),
    .pair_slot  (ddm_pair_slot),
    .pair_index (ddm_pair_index),
    .pair_data  (ddm_pair_data)
  );

  // Track landed slots and their read and format errors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_landed_q <= '0;
      slot_error_q  <= '0;
      slot_format_q <= '0;
    end else begin
      if (free) begin
        slot_landed_q[free_slot] <= 1'b0;
      end
      if (land_last) begin
        slot_landed_q[land_slot] <= 1'b1;
        slot_error_q[land_slot]  <= land_error;
        slot_format_q[land_slot] <= beat_format_q || land_format;
      end
    end
  end

  // Raise one event per failed snapshot, and one more for a format error
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_error_event_q <= 1'b0;
      format_event_q     <= 1'b0;
    end else begin
      read_error_event_q <= land_last && land_error;
      format_event_q     <= land_last && (beat_format_q || land_format);
    end
  end

  assign evt.snap_read_error = read_error_event_q;
  assign evt.snap_format_error = format_event_q;

  // Issue one element per cycle from the oldest landed slot
  assign head_landed = slot_landed_q[read_ptr_q];
  assign credit_ok   = (bf_used < ELEM_CNT_W'(ELEM_FIFO_DEPTH))
                    && (dml_used < ELEM_CNT_W'(ELEM_FIFO_DEPTH))
                    && (el_used < ELEM_CNT_W'(ELEM_FIFO_DEPTH));
  assign meta_ok = (elem_q != '0) || meta_in_ready;
  assign issue = (ddm_q ? ddm_head_ready : head_landed) && credit_ok && meta_ok;
  assign elem_last = (elem_q == ELEM_W'(ELEMS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      elem_q     <= '0;
      read_ptr_q <= '0;
    end else if (issue) begin
      elem_q <= elem_last ? '0 : elem_q + 1'b1;
      if (elem_last) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  // Look up the channel of the element
  assign map_raddr = table_set_q ? MAP_ADDR_W'(ELEMS) + MAP_ADDR_W'(elem_q) : MAP_ADDR_W'(elem_q);

  mrs_ram_1r1w #(
    .DEPTH(MAP_DEPTH),
    .WIDTH(CH_W)
  ) u_map (
    .clk  (clk),
    .we   (map_we),
    .waddr(map_waddr),
    .wdata(tbl.data[CH_W-1:0]),
    .re   (issue),
    .raddr(map_raddr),
    .rdata(map_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= issue;
    end
  end

  // Rotate a resolved detection with a nonzero wrap count, unless its snapshot failed
  assign head_rotate = vel_q && slot_vel_q[read_ptr_q].resolved && (slot_vel_q[read_ptr_q].k != '0)
                    && !slot_error_q[read_ptr_q];

  always_ff @(posedge clk) begin
    if (issue) begin
      r1_slot_q            <= read_ptr_q;
      r1_side_q.index      <= elem_q;
      r1_side_q.last       <= elem_last;
      r1_side_q.read_error <= slot_error_q[read_ptr_q];
      r1_side_q.noise      <= slot_det_q[read_ptr_q].noise;
      r1_side_q.ddm_exp    <= (ddm_q && !slot_error_q[read_ptr_q]) ? ddm_head_result.exp : '0;
      r1_half_q            <= ddm_head_half;
      r1_rotate_q          <= head_rotate;
      r1_wraps_q           <= slot_vel_q[read_ptr_q].k;
    end
  end

  // Read the channel's beat and coefficient
  assign channel = map_rdata;
  assign channel_ok = (channel < CH_W'(N_CH));
  assign channel_read = r1_valid_q && !ddm_q;

  // Channels of BFP groups that were not read are zero
  assign unread_group = bfp_q && ((channel >> GROUP_CH_SHIFT) >= CH_W'(groups_q));
  assign land_rpos = channel_ok ? BEAT_W'(channel[CH_W-1:LANE_W]) : '0;
  assign cal_raddr  = (table_set_q ? CAL_ADDR_W'(N_CH) : '0)
                    + (channel_ok ? CAL_ADDR_W'(channel) : '0);

  mrs_ram_1r1w #(
    .DEPTH(CAL_DEPTH),
    .WIDTH(COEF_WORD_W)
  ) u_cal (
    .clk  (clk),
    .we   (cal_we),
    .waddr(cal_waddr),
    .wdata(tbl.data),
    .re   (r1_valid_q),
    .raddr(cal_raddr),
    .rdata(cal_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r2_valid_q <= 1'b0;
    end else begin
      r2_valid_q <= r1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (r1_valid_q) begin
      r2_slot_q <= r1_slot_q;
      r2_side_q <= r1_side_q;
      r2_lane_q <= channel[LANE_W-1:0];
      r2_zero_q <= !channel_ok || r1_side_q.read_error || unread_group;
      r2_half_q <= r1_half_q;
    end
  end

  // Release the slot once its last beat has been read
  assign free      = r2_valid_q && r2_side_q.last;
  assign free_slot = r2_slot_q;

  // Demultiplex the snapshots of a DDM frame. Its channels come one cycle
  // later than the landed ones, so the element's side data and coefficient
  // wait one more cycle.
  mrs_snap_ddm #(
    .SLOTS(SLOTS)
  ) u_ddm (
    .clk          (clk),
    .rst_n        (rst_n),
    .frame_start  (angle_stage.start),
    .first_slot   (issue_ptr_q),
    .enable       (ddm_q),
    .rows         (ddm_rows_q),
    .n_ddm        (ddm_n_q),
    .weak_factor  (ddm_weak_q),
    .slot_landed  (slot_landed_q),
    .next_slot    (ddm_next_slot),
    .next_doppler (slot_det_q[ddm_next_slot].doppler),
    .pair_read    (ddm_pair_read),
    .pair_slot    (ddm_pair_slot),
    .pair_index   (ddm_pair_index),
    .pair_data    (ddm_pair_data),
    .cal_read     (r1_valid_q && ddm_q),
    .cal_half     (r1_half_q),
    .cal_channel  (channel),
    .cal_zero     (!channel_ok || r1_side_q.read_error),
    .cal_sample   (ddm_sample),
    .head_ready   (ddm_head_ready),
    .head_half    (ddm_head_half),
    .head_result  (ddm_head_result),
    .head_taken   (ddm_head_taken),
    .release_valid(ddm_release),
    .release_half (r2_half_q)
  );

  assign ddm_head_taken = ddm_q && issue && elem_last;
  assign ddm_release    = ddm_q && free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r3_valid_q <= 1'b0;
    end else begin
      r3_valid_q <= r2_valid_q && ddm_q;
    end
  end

  always_ff @(posedge clk) begin
    r3_side_q <= r2_side_q;
    r3_coef_q <= cal_rdata;
  end

  // Rotate the landed channels of a frame with velocity disambiguation
  assign land_sample     = r2_zero_q ? '0 : land_rdata[SAMPLE_BITS*r2_lane_q+:SAMPLE_BITS];
  assign vel_in_tag.side = r2_side_q;
  assign vel_in_tag.coef = cal_rdata;

  mrs_snap_vel #(
    .TAG_W($bits(vel_tag_t))
  ) u_vel (
    .clk          (clk),
    .rst_n        (rst_n),
    .tbl          (tbl),
    .table_set    (table_set_q),
    .channel_valid(r1_valid_q && vel_q),
    .channel      (channel),
    .rotate       (r1_rotate_q),
    .wraps        (r1_wraps_q),
    .sample       (land_sample),
    .tag          (vel_in_tag),
    .out_valid    (vel_valid),
    .out_sample   (vel_sample),
    .out_tag      (vel_tag)
  );

  // Calibrate the landed channel, or the rotated or demultiplexed one. The
  // landed channel keeps a single mux in front of the multiplier.
  assign long_path    = ddm_q || vel_q;
  assign cal_sample   = long_path ? (ddm_q ? ddm_sample : vel_sample) : land_sample;
  assign cal_coef     = long_path ? (ddm_q ? r3_coef_q : vel_tag.coef) : cal_rdata;
  assign cal_in_valid = long_path ? (ddm_q ? r3_valid_q : vel_valid) : r2_valid_q;
  assign cal_in_side  = long_path ? (ddm_q ? r3_side_q : vel_tag.side) : r2_side_q;

  mrs_snap_cal u_cal_mul (
    .clk   (clk),
    .sample(cal_sample),
    .coef  (cal_coef),
    .value (cal_value)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cal_valid_q <= '0;
    end else begin
      cal_valid_q <= {cal_valid_q[CAL_LATENCY-2:0], cal_in_valid};
    end
  end

  always_ff @(posedge clk) begin
    cal_side_q[0] <= cal_in_side;
    for (int i = 1; i < CAL_LATENCY; i++) begin
      cal_side_q[i] <= cal_side_q[i-1];
    end
  end

  assign push                = cal_valid_q[CAL_LATENCY-1];
  assign elem_out.value      = cal_value;
  assign elem_out.index      = cal_side_q[CAL_LATENCY-1].index;
  assign elem_out.last       = cal_side_q[CAL_LATENCY-1].last;
  assign elem_out.read_error = cal_side_q[CAL_LATENCY-1].read_error;
  assign elem_out.noise      = cal_side_q[CAL_LATENCY-1].noise;
  assign elem_out.ddm_exp    = cal_side_q[CAL_LATENCY-1].ddm_exp;

  // Buffer the elements for each consumer
  mrs_snap_out #(
    .DEPTH(ELEM_FIFO_DEPTH)
  ) u_out (
    .clk         (clk),
    .rst_n       (rst_n),
    .push        (push),
    .elem        (elem_out),
    .bf_elem     (bf_elem),
    .dml_elem    (dml_elem),
    .el_elem     (el_elem),
    .bf_in_ready (bf_in_ready),
    .dml_in_ready(dml_in_ready),
    .el_in_ready (el_in_ready),
    .bf_count    (bf_count),
    .dml_count   (dml_count),
    .el_count    (el_count)
  );

  // Count buffer entries reserved by elements in the pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_q <= '0;
    end else begin
      pipe_q <= pipe_q + PIPE_CNT_W'(issue) - PIPE_CNT_W'(push);
    end
  end

  assign bf_used  = bf_count + ELEM_CNT_W'(pipe_q);
  assign dml_used = dml_count + ELEM_CNT_W'(pipe_q);
  assign el_used  = el_count + ELEM_CNT_W'(pipe_q);

  // Hold the end marker until every element has been taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_pending_q <= 1'b0;
    end else if (det_take && det_msg.is_end) begin
      end_pending_q <= 1'b1;
    end else if (end_push) begin
      end_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (det_take && det_msg.is_end) begin
      end_total_q        <= det_msg.total;
      end_drops_q        <= det_msg.drops;
      end_no_map_q       <= det_msg.vel_no_map;
      end_tone_dropped_q <= det_msg.tone_dropped;
    end
  end

  assign end_push = end_pending_q && !req_valid_q && (in_flight_q == '0)
                 && (bf_used == '0) && (dml_used == '0) && (el_used == '0) && meta_in_ready;

  // Send one meta entry per detection as its readout starts
  always_comb begin
    meta_in = '0;
    if (end_push) begin
      meta_in.is_end       = 1'b1;
      meta_in.vel_no_map   = end_no_map_q;
      meta_in.tone_dropped = end_tone_dropped_q;
      meta_in.total        = end_total_q;
      meta_in.drops        = end_drops_q;
    end else begin
      meta_in.det          = slot_det_q[read_ptr_q];
      meta_in.vel          = slot_vel_q[read_ptr_q];
      meta_in.read_error   = slot_error_q[read_ptr_q];
      meta_in.format_error = slot_format_q[read_ptr_q];
      if (ddm_q) begin
        meta_in.ddm = slot_error_q[read_ptr_q] ? ddm_failed : ddm_head_result;
      end
    end
  end

  // A failed DDM snapshot keeps only the signed folded bin
  always_comb begin
    ddm_failed              = '0;
    ddm_failed.doppler_full = DOPPLER_FULL_W'($signed(slot_det_q[read_ptr_q].doppler));
  end

  assign meta_push = end_push || (issue && (elem_q == '0));

  mrs_fifo #(
    .WIDTH($bits(mrs_meta_t)),
    .DEPTH(META_FIFO_DEPTH)
  ) u_meta_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (meta_push),
    .in_ready (meta_in_ready),
    .in_data  (meta_in),
    .out_valid(meta.valid),
    .out_ready(meta.ready),
    .out_data (meta.data),
    .count    (meta_count)
  );

  // The element buffers cannot overflow because of the credit, the meta buffer
  // is checked through its ready, and the decoder is never stalled
  assign unused_fifo_state = ^{bf_in_ready, dml_in_ready, el_in_ready, meta_count, dec_in_ready};

  // Write the channel map and calibration tables
  assign map_we = tbl.wr && (tbl.id == TBL_CHANNEL_MAP) && (tbl.index < TBL_INDEX_W'(ELEMS));
  assign map_waddr = (tbl.set ? MAP_ADDR_W'(ELEMS) : '0) + MAP_ADDR_W'(tbl.index);
  assign cal_we = tbl.wr && (tbl.id == TBL_CALIBRATION) && (tbl.index < TBL_INDEX_W'(N_CH));
  assign cal_waddr = (tbl.set ? CAL_ADDR_W'(N_CH) : '0) + CAL_ADDR_W'(tbl.index);

endmodule
