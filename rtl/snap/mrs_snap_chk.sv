// Snapshot fetch checker

module mrs_snap_chk
  import mrs_pkg::*;
#(
  parameter int unsigned SLOTS = 16,
  parameter int unsigned SLOT_W = 4,
  parameter int unsigned SLOT_CNT_W = 5,
  parameter int unsigned BEAT_W = 5,
  parameter int unsigned GROUP_W = 2,
  parameter int unsigned ELEM_FIFO_DEPTH = 16,
  parameter int unsigned ELEM_CNT_W = 5
) (
  input logic                          clk,
  input logic                          rst_n,
  input logic                          angle_start,
  input logic                          angle_aborted,
  input logic                          det_valid,
  input logic                          det_ready,
  input logic                          det_end,
  input logic                          req_valid,
  input logic                          req_ready,
  input mrs_mreq_t                     req,
  input logic                          data_valid,
  input logic                          data_last,
  input logic         [    SLOT_W-1:0] data_tag,
  input logic         [    BEAT_W-1:0] beat,
  input logic         [SLOT_CNT_W-1:0] in_flight,
  input logic         [     SLOTS-1:0] slot_landed,
  input logic                          free,
  input logic         [    SLOT_W-1:0] free_slot,
  input logic                          push,
  input logic                          bf_in_ready,
  input logic                          dml_in_ready,
  input logic                          el_in_ready,
  input logic         [ELEM_CNT_W-1:0] bf_used,
  input logic         [ELEM_CNT_W-1:0] dml_used,
  input logic         [ELEM_CNT_W-1:0] el_used,
  input logic                          meta_push,
  input logic                          meta_in_ready,
  input logic                          end_push,
  input logic                          end_pending,
  input logic                          bfp,
  input logic         [   GROUP_W-1:0] groups,
  input logic                          raw_valid,
  input logic                          dec_in_valid,
  input logic                          dec_in_ready,
  input logic         [      TX_W-1:0] dec_in_index,
  input logic                          dec_out_valid,
  input logic         [      TX_W-1:0] dec_out_index,
  input logic                          read_error_event,
  input logic                          format_event,
  input logic                          ddm,
  input logic                          channel_read,
  input logic                          pair_read,
  input logic         [ DDM_EXP_W-1:0] elem_exp,
  input logic                          meta_ddm_zero,
  input logic                          start_vel,
  input logic                          start_ddm,
  input mrs_vel_res_t                  det_vel,
  input logic                          det_no_map,
  input logic                          meta_end,
  input logic                          meta_read_error,
  input mrs_vel_res_t                  meta_vel,
  input logic                          meta_no_map,
  input logic                          det_tone_drop,
  input logic                          meta_tone_drop,
  input logic                          r1_valid,
  input logic                          r1_rotate,
  input logic         [  VEL_KS_W-1:0] r1_wraps,
  input logic                          vel_valid,
  input logic                          ddm_valid
);

  localparam int unsigned VEL_DEPTH = SLOTS + 1;
  localparam int unsigned VEL_PTR_W = $clog2(VEL_DEPTH);

  logic         [    SLOT_W-1:0] req_tag_q;
  logic         [    SLOT_W-1:0] land_tag_q;
  logic         [SLOT_CNT_W-1:0] awaiting_q;
  logic                          aborted_q;
  logic         [    BEAT_W-1:0] frame_beats;
  logic                          frame_vel_q;
  mrs_vel_res_t                  list_vel_q      [VEL_DEPTH];
  logic         [ VEL_PTR_W-1:0] list_head_q;
  logic         [ VEL_PTR_W-1:0] list_tail_q;
  logic                          list_no_map_q;
  logic                          list_tone_dropped_q;
  logic                          rotate_expect_q;
  logic         [  VEL_KS_W-1:0] wraps_expect_q;
  mrs_vel_res_t                  list_head;

  // Beats of a snapshot in the frame's format
  assign frame_beats = bfp ? BEAT_W'({groups, 2'b00}) : BEAT_W'(SNAP_BEATS);

  // Expected tags of requests and landings, both in list order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_tag_q  <= '0;
      land_tag_q <= '0;
      awaiting_q <= '0;
    end else begin
      if (req_valid && req_ready) begin
        req_tag_q <= req_tag_q + 1'b1;
      end
      if (data_valid && data_last) begin
        land_tag_q <= land_tag_q + 1'b1;
      end
      awaiting_q <= awaiting_q + SLOT_CNT_W'(req_valid && req_ready)
                  - SLOT_CNT_W'(data_valid && data_last);
    end
  end

  // An aborted frame's list is only its end marker
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aborted_q <= 1'b0;
    end else if (angle_start) begin
      aborted_q <= angle_aborted;
    end else if (det_valid && det_ready) begin
      aborted_q <= 1'b0;
    end
  end

  a_aborted_list :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_valid && det_ready && aborted_q |-> det_end);

  // No list entry is taken in reset
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !det_ready);

  // Reserved slots stay within the landing buffer
  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= SLOT_CNT_W'(SLOTS));

  // Requests hold until taken and name the next slot in order
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
    req
  ));
  a_req_tag :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req.tag == req_tag_q);

  // Data arrive only for requested snapshots, in order, 24 beats each
  a_data_requested :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid |-> awaiting_q != '0);
  a_data_tag :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid |-> data_tag == land_tag_q);
  a_data_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_valid |-> data_last == (beat == frame_beats - 1'b1));

  // A BFP frame reads one to three whole groups of four blocks
  a_groups :
  assert property (@(posedge clk) disable iff (!rst_n) bfp |-> groups != '0);

  // BFP beats go through the decoder, which never stalls them, and 16-bit beats
  // land directly
  a_dec_format :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_in_valid |-> bfp && data_valid && !raw_valid);
  a_dec_ready :
  assert property (@(posedge clk) disable iff (!rst_n) dec_in_valid |-> dec_in_ready);
  a_raw_format :
  assert property (@(posedge clk) disable iff (!rst_n) raw_valid |-> !bfp && data_valid);
  a_land_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(raw_valid && dec_out_valid));

  // No block past the frame's read groups is decoded or landed
  a_dec_in_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_in_valid |-> 32'(dec_in_index) < 32'(BFP_GROUP_SLOTS) * 32'(groups));
  a_dec_out_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_out_valid |-> bfp && 32'(dec_out_index) < 32'(BFP_GROUP_SLOTS) * 32'(groups));

  // The landing buffer serves calibration or the demultiplexer, never both
  a_land_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(channel_read && pair_read));

  // TDM elements and meta entries carry no DDM result
  a_tdm_exp :
  assert property (@(posedge clk) disable iff (!rst_n) push && !ddm |-> elem_exp == '0);
  a_tdm_meta :
  assert property (@(posedge clk) disable iff (!rst_n) meta_push && !ddm |-> meta_ddm_zero);

  // A format error is also a read error of its snapshot
  a_format_read_error :
  assert property (@(posedge clk) disable iff (!rst_n) format_event |-> read_error_event);

  // A slot is released only after it has landed
  a_free_landed :
  assert property (@(posedge clk) disable iff (!rst_n) free |-> slot_landed[free_slot]);

  // Element and meta buffers never overflow
  a_elem_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    push |-> bf_in_ready && dml_in_ready && el_in_ready);
  a_elem_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    bf_used <= ELEM_CNT_W'(ELEM_FIFO_DEPTH) && dml_used <= ELEM_CNT_W'(ELEM_FIFO_DEPTH)
    && el_used <= ELEM_CNT_W'(ELEM_FIFO_DEPTH));
  a_meta_room :
  assert property (@(posedge clk) disable iff (!rst_n) meta_push |-> meta_in_ready);

  // The end marker follows every element of the list
  a_end_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_push |-> in_flight == '0 && bf_used == '0 && dml_used == '0 && el_used == '0);

  // Wrap results of the list entries in order, and the frame's rotation mode
  assign list_head = list_vel_q[list_head_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_head_q <= '0;
      list_tail_q <= '0;
      frame_vel_q <= 1'b0;
    end else begin
      if (angle_start) begin
        frame_vel_q <= start_vel && !start_ddm;
      end
      if (det_valid && det_ready && !det_end) begin
        list_tail_q <= (list_tail_q == VEL_PTR_W'(VEL_DEPTH - 1)) ? '0 : list_tail_q + 1'b1;
      end
      if (meta_push && !meta_end) begin
        list_head_q <= (list_head_q == VEL_PTR_W'(VEL_DEPTH - 1)) ? '0 : list_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (det_valid && det_ready && !det_end) begin
      list_vel_q[list_tail_q] <= det_vel;
    end
    if (det_valid && det_ready && det_end) begin
      list_no_map_q       <= det_no_map;
      list_tone_dropped_q <= det_tone_drop;
    end
  end

  // Meta entries carry the wrap result of their list entry, and the end
  // marker the list's no-map flag
  a_meta_vel :
  assert property (@(posedge clk) disable iff (!rst_n)
    meta_push && !meta_end |-> meta_vel == list_head && !meta_no_map);
  a_meta_end_vel :
  assert property (@(posedge clk) disable iff (!rst_n)
    meta_push && meta_end |-> meta_vel == '0 && meta_no_map == list_no_map_q);

  // The tone drop travels on the end marker only
  a_meta_tone_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    meta_push |-> meta_tone_drop == (meta_end && list_tone_dropped_q));

  // Elements of a detection are rotated exactly when its frame is a TDM frame
  // with the feature on, it is resolved with a nonzero count and its snapshot
  // had no read or format error
  always_ff @(posedge clk) begin
    if (meta_push && !meta_end) begin
      rotate_expect_q <= frame_vel_q && list_head.resolved && (list_head.k != '0)
                       && !meta_read_error;
      wraps_expect_q <= list_head.k;
    end
  end

  a_rotate :
  assert property (@(posedge clk) disable iff (!rst_n) r1_valid |-> r1_rotate == rotate_expect_q);
  a_wraps :
  assert property (@(posedge clk) disable iff (!rst_n)
    r1_valid && r1_rotate |-> r1_wraps == wraps_expect_q);

  // Only frames with the feature on take the rotation path, and never a DDM frame
  a_vel_path :
  assert property (@(posedge clk) disable iff (!rst_n) vel_valid |-> frame_vel_q && !ddm);
  a_one_path :
  assert property (@(posedge clk) disable iff (!rst_n) !(vel_valid && ddm_valid));

  // A new angle stage finds the unit empty
  a_idle_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    angle_start |-> in_flight == '0 && !end_pending && !req_valid && bf_used == '0
                    && dml_used == '0 && el_used == '0);

endmodule
