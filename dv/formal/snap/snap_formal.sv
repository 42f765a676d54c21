// Snapshot fetch proof harness

module snap_formal
  import mrs_pkg::*;
#(
  localparam int unsigned SLOTS = 16,
  localparam int unsigned SLOT_W = $clog2(SLOTS),
  localparam int unsigned QUEUE_CNT_W = $clog2(SLOTS + 2),
  localparam int unsigned ELEMS = N_AZ + N_EL,
  localparam int unsigned BEAT_W = (SNAP_BEATS > 1) ? $clog2(SNAP_BEATS) : 1,
  localparam int unsigned ELEM_W = $clog2(ELEMS),
  localparam int unsigned ORDER_W = 8
) (
  input logic                  clk,
  input logic                  reset,

  // Angle stage and the detection list
  input logic                  start_choice,
  input logic                  start_slot,
  input logic                  start_aborted,
  input logic [           1:0] table_sets,
  input logic                  list_choice,
  input logic                  list_end,
  input mrs_det_t              list_det,
  input logic [ DET_CNT_W-1:0] list_total,
  input logic [ DET_CNT_W-1:0] list_drops,

  // Memory engine
  input logic                  req_ready_choice,
  input logic                  beat_choice,
  input logic                  beat_error,
  input logic [AXI_DATA_W-1:0] beat_data,

  // Consumers and tables
  input logic                  bf_ready,
  input logic                  dml_ready,
  input logic                  meta_ready,
  input logic                  tbl_wr,
  input logic [  TBL_ID_W-1:0] tbl_id,
  input logic                  tbl_set,
  input logic [TBL_INDEX_W-1:0] tbl_index,
  input logic [          31:0] tbl_data,

  // RAM words and calibration products of the stand-ins
  input logic            [CH_W-1:0] map_word_choice,
  input logic            [    31:0] cal_word_choice,
  input logic [2:0][AXI_DATA_W-1:0] bank_word_choice,
  input mrs_cplx_cal_t              product_choice,

  // Detection to follow
  input logic                  pick
);

  logic init_q = 1'b1;
  logic rst_n;

  // Reset in the first cycle, and later whenever the solver asks
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q && !reset;

  mrs_cfg_if cfg ();
  mrs_tbl_if tbl ();
  mrs_stage_if angle_stage ();
  mrs_rd_if snap_rd ();
  mrs_evt_if evt ();
  mrs_hs_if #(.W($bits(mrs_det_msg_t))) det (.clk(clk), .rst_n(rst_n));
  mrs_hs_if #(.W($bits(mrs_elem_t))) bf_elem (.clk(clk), .rst_n(rst_n));
  mrs_hs_if #(.W($bits(mrs_elem_t))) dml_elem (.clk(clk), .rst_n(rst_n));
  mrs_hs_if #(.W($bits(mrs_elem_t))) el_elem (.clk(clk), .rst_n(rst_n));
  mrs_hs_if #(.W($bits(mrs_meta_t))) meta (.clk(clk), .rst_n(rst_n));

  mrs_snap u_snap (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg        (cfg),
    .tbl        (tbl),
    .angle_stage(angle_stage),
    .det        (det),
    .snap_rd    (snap_rd),
    .bf_elem    (bf_elem),
    .dml_elem   (dml_elem),
    .el_elem    (el_elem),
    .meta       (meta),
    .evt        (evt)
  );

  // Settings, of which only the table set matters here
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      cfg.ctx[s]           = '0;
      cfg.ctx[s].table_set = table_sets[s];
    end
  end

  assign tbl.wr    = tbl_wr;
  assign tbl.id    = tbl_id;
  assign tbl.set   = tbl_set;
  assign tbl.index = tbl_index;
  assign tbl.data  = tbl_data;

  assign bf_elem.ready  = bf_ready;
  assign dml_elem.ready = dml_ready;
  assign el_elem.ready  = 1'b1;
  assign meta.ready     = meta_ready;

  //--------------------------------------------------------------------------
  // Angle stage and list source

  logic         frame_q;
  logic         aborted_q;
  logic         list_done_q;
  mrs_det_msg_t det_in;
  mrs_meta_t    meta_out;
  logic         det_take;
  logic         list_load;
  logic         meta_pop;
  logic         meta_end_pop;
  mrs_det_msg_t source_q;
  logic         source_valid_q;

  assign angle_stage.start   = rst_n && !frame_q && start_choice;
  assign angle_stage.slot    = start_slot;
  assign angle_stage.aborted = start_aborted;
  assign angle_stage.frame   = '0;

  assign det_in       = det.data;
  assign meta_out     = meta.data;
  assign det_take     = det.valid && det.ready;
  assign meta_pop     = meta.valid && meta.ready;
  assign meta_end_pop = meta_pop && meta_out.is_end;

  // A frame runs from its start until the writer takes its end marker
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_q   <= 1'b0;
      aborted_q <= 1'b0;
    end else if (angle_stage.start) begin
      frame_q   <= 1'b1;
      aborted_q <= start_aborted;
    end else if (meta_end_pop) begin
      frame_q <= 1'b0;
    end
  end

  // Offer entries and then one end marker, or the marker alone for an aborted frame
  assign list_load = frame_q && !list_done_q && (!source_valid_q || det_take) && list_choice;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      source_valid_q <= 1'b0;
      list_done_q    <= 1'b0;
    end else begin
      if (list_load) begin
        source_valid_q <= 1'b1;
      end else if (det_take) begin
        source_valid_q <= 1'b0;
      end
      if (angle_stage.start) begin
        list_done_q <= 1'b0;
      end else if (list_load && (list_end || aborted_q)) begin
        list_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (list_load) begin
      source_q <= '0;
      if (list_end || aborted_q) begin
        source_q.is_end <= 1'b1;
        source_q.total  <= list_total;
        source_q.drops  <= list_drops;
      end else begin
        source_q.det <= list_det;
      end
    end
  end

  assign det.valid = source_valid_q;
  assign det.data  = source_q;

  //--------------------------------------------------------------------------
  // Memory engine that returns snapshots in request order and never stalls a beat

  logic [     SLOT_W-1:0] queue_tag_q[SLOTS + 1];
  logic [QUEUE_CNT_W-1:0] queue_count_q;
  logic [QUEUE_CNT_W-1:0] queue_head_q;
  logic [QUEUE_CNT_W-1:0] queue_tail_q;
  logic [     BEAT_W-1:0] beat_q;
  logic                   req_take;
  logic                   land_last;

  assign snap_rd.req_ready  = req_ready_choice;
  assign req_take           = snap_rd.req_valid && snap_rd.req_ready;
  assign snap_rd.data_valid = beat_choice && (queue_count_q != '0);
  assign snap_rd.data_last  = (beat_q == BEAT_W'(SNAP_BEATS - 1));
  assign snap_rd.data_tag   = queue_tag_q[queue_head_q];
  assign snap_rd.data_error = beat_error;
  assign snap_rd.data       = beat_data;
  assign land_last          = snap_rd.data_valid && snap_rd.data_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      beat_q        <= '0;
    end else begin
      if (req_take && (queue_count_q != QUEUE_CNT_W'(SLOTS + 1))) begin
        queue_tail_q <= (queue_tail_q == QUEUE_CNT_W'(SLOTS)) ? '0 : queue_tail_q + 1'b1;
      end
      if (land_last) begin
        queue_head_q <= (queue_head_q == QUEUE_CNT_W'(SLOTS)) ? '0 : queue_head_q + 1'b1;
      end
      if (snap_rd.data_valid) begin
        beat_q <= snap_rd.data_last ? '0 : beat_q + 1'b1;
      end
      queue_count_q <= queue_count_q
                     + QUEUE_CNT_W'(req_take && (queue_count_q != QUEUE_CNT_W'(SLOTS + 1)))
                     - QUEUE_CNT_W'(land_last);
    end
  end

  always_ff @(posedge clk) begin
    if (req_take) begin
      queue_tag_q[queue_tail_q] <= snap_rd.req.tag;
    end
  end

  //--------------------------------------------------------------------------
  // Slot ownership seen from outside, taken by a request, landed and released

  logic [SLOTS-1:0] owned_q;
  logic [SLOTS-1:0] landed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_q  <= '0;
      landed_q <= '0;
    end else begin
      if (u_snap.free) begin
        owned_q[u_snap.free_slot]  <= 1'b0;
        landed_q[u_snap.free_slot] <= 1'b0;
      end
      if (req_take) begin
        owned_q[snap_rd.req.tag] <= 1'b1;
      end
      if (land_last) begin
        landed_q[snap_rd.data_tag] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_request_slot_free : assert (!req_take || !owned_q[snap_rd.req.tag]);
      a_outstanding : assert (queue_count_q <= QUEUE_CNT_W'(SLOTS));
      a_land_owned : assert (!snap_rd.data_valid
                             || (owned_q[snap_rd.data_tag] && !landed_q[snap_rd.data_tag]));
      a_release_landed : assert (!u_snap.free
                                 || (owned_q[u_snap.free_slot] && landed_q[u_snap.free_slot]));
    end
  end

  // Invariants for the induction step. Reserved slots form one window from
  // the oldest slot, landed ones first, then those in memory, then the request
  logic [  SLOT_W:0] reserved;
  logic [  SLOT_W:0] landed_count;
  logic [  SLOT_W:0] requested;
  logic [SLOT_W-1:0] first_slot;
  logic [SLOT_W-1:0] finishing;

  assign reserved     = u_snap.in_flight_q;
  assign landed_count = ($countones(landed_q));
  assign requested    = reserved - (SLOT_W + 1)'(u_snap.req_valid_q);
  assign first_slot   = u_snap.issue_ptr_q - SLOT_W'(reserved);
  assign finishing    = SLOT_W'(u_snap.r1_valid_q && u_snap.r1_side_q.last)
                      + SLOT_W'(u_snap.r2_valid_q && u_snap.r2_side_q.last);

  always @(posedge clk) begin
    if (rst_n) begin
      a_beat_match : assert (u_snap.beat_q == beat_q);
      a_landed_match : assert (u_snap.slot_landed_q == landed_q);
      a_reserved_max : assert (reserved <= (SLOT_W + 1)'(SLOTS));
      a_reserved_sum : assert (32'(reserved) == 32'(u_snap.req_valid_q) + 32'(queue_count_q)
                                                 + 32'(landed_count));
      a_request_tag : assert (!u_snap.req_valid_q
                              || (u_snap.req_q.tag == u_snap.issue_ptr_q - 1'b1));
      a_queue_range : assert ((32'(queue_head_q) <= SLOTS) && (32'(queue_tail_q) <= SLOTS));
      a_queue_ends : assert (32'(queue_tail_q)
                             == (32'(queue_head_q) + 32'(queue_count_q)) % (SLOTS + 1));
      a_beat_range : assert (32'(beat_q) < SNAP_BEATS);
      a_beat_idle : assert ((beat_q == '0) || (queue_count_q != '0));
      a_beat_error_idle : assert ((beat_q != '0) || !u_snap.beat_error_q);
      a_read_ptr : assert (u_snap.read_ptr_q == first_slot + finishing);
      a_reading_landed : assert ((u_snap.elem_q == '0) || landed_q[u_snap.read_ptr_q]);
      a_elem_range : assert (32'(u_snap.elem_q) < ELEMS);
      a_format_16 : assert (!u_snap.bfp_q);
      a_tdm : assert (!u_snap.ddm_q && !u_snap.r3_valid_q && !u_snap.vel_q);
      a_decoder_idle : assert (!u_snap.u_dec.mul_valid && !u_snap.u_dec.out_valid);
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic [SLOT_W-1:0] distance;

    assign distance = SLOT_W'(slot) - first_slot;

    always @(posedge clk) begin
      if (rst_n) begin
        a_owned_window : assert (owned_q[slot] == ({1'b0, distance} < requested));
        a_landed_window : assert (landed_q[slot] == ({1'b0, distance} < landed_count));
      end
    end
  end

  for (genvar entry = 0; entry <= SLOTS; entry++) begin : g_queue
    always @(posedge clk) begin
      if (rst_n) begin
        a_queue_order : assert ((QUEUE_CNT_W'(entry) >= queue_count_q)
                                || (queue_tag_q[(32'(queue_head_q) + entry) % (SLOTS + 1)]
                                    == first_slot + SLOT_W'(landed_count) + SLOT_W'(entry)));
      end
    end
  end

  //--------------------------------------------------------------------------
  // List order, checked where meta and elements enter their buffers. The
  // buffers themselves keep order by the FIFO proof.

  logic [ORDER_W-1:0]   in_seq_q;
  logic [ORDER_W-1:0]   land_seq_q;
  logic [ORDER_W-1:0]   issue_seq_q;
  logic [ORDER_W-1:0]   push_seq_q;
  logic [ORDER_W-1:0]   meta_seq_q;
  logic [ ELEM_W-1:0]   push_index_q;
  logic                 push_last;
  logic                 issue_last;
  logic                 meta_entry;
  logic [DET_CNT_W-1:0] end_total_q;
  logic [DET_CNT_W-1:0] end_drops_q;

  assign issue_last = u_snap.issue && u_snap.elem_last;
  assign push_last  = (push_index_q == ELEM_W'(ELEMS - 1));
  assign meta_entry = u_snap.meta_push && !u_snap.meta_in.is_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_seq_q     <= '0;
      land_seq_q   <= '0;
      issue_seq_q  <= '0;
      push_seq_q   <= '0;
      meta_seq_q   <= '0;
      push_index_q <= '0;
    end else begin
      in_seq_q    <= in_seq_q + ORDER_W'(det_take && !det_in.is_end);
      land_seq_q  <= land_seq_q + ORDER_W'(land_last);
      issue_seq_q <= issue_seq_q + ORDER_W'(issue_last);
      meta_seq_q  <= meta_seq_q + ORDER_W'(meta_entry);
      if (u_snap.push) begin
        push_index_q <= push_last ? '0 : push_index_q + 1'b1;
        push_seq_q   <= push_seq_q + ORDER_W'(push_last);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (det_take && det_in.is_end) begin
      end_total_q <= det_in.total;
      end_drops_q <= det_in.drops;
    end
  end

  // Follow one detection, picked by the solver, until its last element is buffered
  logic               tracked_q;
  logic [ORDER_W-1:0] tracked_seq_q;
  mrs_det_t           tracked_det_q;
  logic               tracked_error_q;
  logic               tracked_landed_q;
  logic               tracked_beat;
  logic               tracked_meta;
  logic               tracked_push;

  assign tracked_beat = tracked_q && snap_rd.data_valid && (land_seq_q == tracked_seq_q);
  assign tracked_meta = tracked_q && meta_entry && (meta_seq_q == tracked_seq_q);
  assign tracked_push = tracked_q && u_snap.push && (push_seq_q == tracked_seq_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
    end else if (!tracked_q && det_take && !det_in.is_end && pick) begin
      tracked_q        <= 1'b1;
      tracked_seq_q    <= in_seq_q;
      tracked_det_q    <= det_in.det;
      tracked_error_q  <= 1'b0;
      tracked_landed_q <= 1'b0;
    end else if (tracked_q) begin
      if (tracked_beat) begin
        tracked_error_q  <= tracked_error_q || snap_rd.data_error;
        tracked_landed_q <= snap_rd.data_last;
      end
      if (tracked_push && push_last) begin
        tracked_q <= 1'b0;
      end
    end
  end

  // Meta and elements enter in list order, each with its own detection and read error
  always @(posedge clk) begin
    if (rst_n) begin
      a_meta_after_entry : assert (!meta_entry || (meta_seq_q != in_seq_q));
      a_elem_after_entry : assert (!u_snap.push || (push_seq_q != in_seq_q));
      a_meta_tracked : assert (!tracked_meta
                               || (tracked_landed_q && (u_snap.meta_in.det == tracked_det_q)
                                   && (u_snap.meta_in.read_error == tracked_error_q)));
      a_elem_index : assert (!u_snap.push || ((u_snap.elem_out.index == 7'(push_index_q))
                                              && (u_snap.elem_out.last == push_last)));
      a_elem_tracked : assert (!tracked_push
                               || ((u_snap.elem_out.noise == tracked_det_q.noise)
                                   && (u_snap.elem_out.read_error == tracked_error_q)));
      a_end_complete : assert (!u_snap.end_push
                               || ((meta_seq_q == in_seq_q) && (push_seq_q == in_seq_q)
                                   && (push_index_q == '0) && (u_snap.bf_used == '0)
                                   && (u_snap.dml_used == '0)));
      a_end_counts : assert (!u_snap.end_push
                             || ((u_snap.meta_in.total == end_total_q)
                                 && (u_snap.meta_in.drops == end_drops_q)));
    end
  end

  // Invariants for the induction step. Every live detection number lies
  // between the last one buffered and the next one taken
  logic [ORDER_W-1:0] in_ahead;
  logic [ORDER_W-1:0] land_ahead;
  logic [ORDER_W-1:0] issue_ahead;
  logic [ORDER_W-1:0] meta_ahead;
  logic [ORDER_W-1:0] tracked_ahead;
  logic [SLOT_W-1:0]  tracked_slot;
  logic [31:0]        pipe_elems;

  assign in_ahead      = in_seq_q - push_seq_q;
  assign land_ahead    = land_seq_q - push_seq_q;
  assign issue_ahead   = issue_seq_q - push_seq_q;
  assign meta_ahead    = meta_seq_q - push_seq_q;
  assign tracked_ahead = tracked_seq_q - push_seq_q;
  assign tracked_slot  = SLOT_W'(tracked_seq_q);
  assign pipe_elems    = 32'(issue_ahead) * ELEMS + 32'(u_snap.elem_q) - 32'(push_index_q);

  always @(posedge clk) begin
    if (rst_n) begin
      a_in_slot : assert (SLOT_W'(in_seq_q) == u_snap.issue_ptr_q);
      a_issue_slot : assert (SLOT_W'(issue_seq_q) == u_snap.read_ptr_q);
      a_land_slot : assert (!snap_rd.data_valid || (snap_rd.data_tag == SLOT_W'(land_seq_q)));
      a_in_window : assert (32'(in_ahead) <= SLOTS + 1);
      a_seq_order : assert ((issue_ahead <= land_ahead) && (land_ahead <= in_ahead));
      a_in_reserved : assert (32'(ORDER_W'(in_seq_q - issue_seq_q)) + 32'(finishing) == 32'(reserved));
      a_land_pending : assert (32'(ORDER_W'(in_seq_q - land_seq_q))
                               == 32'(u_snap.req_valid_q) + 32'(queue_count_q));
      a_pipe_count : assert (32'(u_snap.pipe_q) == 32'(u_snap.r1_valid_q) + 32'(u_snap.r2_valid_q)
                                                   + 32'($countones(u_snap.cal_valid_q)));
      a_pipe_elems : assert (pipe_elems == 32'(u_snap.pipe_q));
      a_bf_credit : assert (32'(u_snap.bf_count) + 32'(u_snap.pipe_q) <= 16);
      a_dml_credit : assert (32'(u_snap.dml_count) + 32'(u_snap.pipe_q) <= 16);
      a_meta_count : assert (32'(u_snap.meta_count) <= 4);
      a_push_index : assert (32'(push_index_q) < ELEMS);
      a_meta_seq : assert (meta_ahead == issue_ahead + ORDER_W'(u_snap.elem_q != '0));
      a_end_values : assert (!u_snap.end_pending_q || ((u_snap.end_total_q == end_total_q)
                                                       && (u_snap.end_drops_q == end_drops_q)));
      a_tracked_window : assert (!tracked_q || (tracked_ahead < in_ahead));
      a_tracked_landed : assert (!tracked_q || (tracked_landed_q == (tracked_ahead < land_ahead)));
      a_tracked_stored : assert (!tracked_q || (tracked_ahead < issue_ahead)
                                 || (u_snap.slot_det_q[tracked_slot] == tracked_det_q));
      a_tracked_error : assert (!tracked_q || !tracked_landed_q || (tracked_ahead < issue_ahead)
                                || (u_snap.slot_error_q[tracked_slot] == tracked_error_q));
      a_tracked_landing : assert (!tracked_q || tracked_landed_q
                                  || (tracked_error_q == ((land_seq_q == tracked_seq_q)
                                                          && (beat_q != '0)
                                                          && u_snap.beat_error_q)));
    end
  end

  // Elements in the calibration pipeline, oldest first, follow the next push
  localparam int unsigned STAGES = 5;

  logic                stage_valid[STAGES];
  logic [ELEM_W-1:0]   stage_index[STAGES];
  logic                stage_last[STAGES];
  logic                stage_error[STAGES];
  logic [NCI_W-1:0]    stage_noise[STAGES];
  logic [31:0]         stage_order[STAGES];

  always_comb begin
    stage_valid[0] = u_snap.cal_valid_q[2];
    stage_index[0] = u_snap.cal_side_q[2].index;
    stage_last[0]  = u_snap.cal_side_q[2].last;
    stage_error[0] = u_snap.cal_side_q[2].read_error;
    stage_noise[0] = u_snap.cal_side_q[2].noise;
    stage_valid[1] = u_snap.cal_valid_q[1];
    stage_index[1] = u_snap.cal_side_q[1].index;
    stage_last[1]  = u_snap.cal_side_q[1].last;
    stage_error[1] = u_snap.cal_side_q[1].read_error;
    stage_noise[1] = u_snap.cal_side_q[1].noise;
    stage_valid[2] = u_snap.cal_valid_q[0];
    stage_index[2] = u_snap.cal_side_q[0].index;
    stage_last[2]  = u_snap.cal_side_q[0].last;
    stage_error[2] = u_snap.cal_side_q[0].read_error;
    stage_noise[2] = u_snap.cal_side_q[0].noise;
    stage_valid[3] = u_snap.r2_valid_q;
    stage_index[3] = u_snap.r2_side_q.index;
    stage_last[3]  = u_snap.r2_side_q.last;
    stage_error[3] = u_snap.r2_side_q.read_error;
    stage_noise[3] = u_snap.r2_side_q.noise;
    stage_valid[4] = u_snap.r1_valid_q;
    stage_index[4] = u_snap.r1_side_q.index;
    stage_last[4]  = u_snap.r1_side_q.last;
    stage_error[4] = u_snap.r1_side_q.read_error;
    stage_noise[4] = u_snap.r1_side_q.noise;
    stage_order[0] = 32'(push_index_q);
    for (int i = 1; i < STAGES; i++) begin
      stage_order[i] = stage_order[i-1] + 32'(stage_valid[i-1]);
    end
  end

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    logic               wraps;
    logic [ORDER_W-1:0] seq;

    assign wraps = (stage_order[stage] >= ELEMS);
    assign seq   = push_seq_q + ORDER_W'(wraps);

    always @(posedge clk) begin
      if (rst_n && stage_valid[stage]) begin
        a_stage_index : assert (32'(stage_index[stage])
                                == (wraps ? stage_order[stage] - ELEMS : stage_order[stage]));
        a_stage_last : assert (stage_last[stage] == (32'(stage_index[stage]) == ELEMS - 1));
        a_stage_tracked : assert (!tracked_q || (seq != tracked_seq_q)
                                  || (tracked_landed_q && (stage_noise[stage] == tracked_det_q.noise)
                                      && (stage_error[stage] == tracked_error_q)));
      end
    end
  end

  // Slots of the two read stages
  always @(posedge clk) begin
    if (rst_n) begin
      a_r1_slot : assert (!u_snap.r1_valid_q
                          || ((u_snap.r1_slot_q == u_snap.read_ptr_q - SLOT_W'(u_snap.r1_side_q.last))
                              && landed_q[u_snap.r1_slot_q]));
      a_r2_slot : assert (!u_snap.r2_valid_q
                          || ((u_snap.r2_slot_q == u_snap.read_ptr_q - finishing)
                              && landed_q[u_snap.r2_slot_q]));
    end
  end

endmodule
