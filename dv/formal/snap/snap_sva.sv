// Snapshot fetch harness properties for simulation

module snap_sva
  import mrs_pkg::*;
#(
  parameter int unsigned SLOTS = 16,
  parameter int unsigned SLOT_W = 4,
  parameter int unsigned QUEUE_CNT_W = 5,
  parameter int unsigned ELEMS = 72,
  parameter int unsigned ELEM_W = 7,
  parameter int unsigned ORDER_W = 8
) (
  input logic                   clk,
  input logic                   rst_n,

  // Slot ownership
  input logic                   req_take,
  input logic [     SLOT_W-1:0] req_tag,
  input logic [      SLOTS-1:0] owned,
  input logic [      SLOTS-1:0] landed,
  input logic [QUEUE_CNT_W-1:0] outstanding,
  input logic                   data_valid,
  input logic [     SLOT_W-1:0] data_tag,
  input logic                   free,
  input logic [     SLOT_W-1:0] free_slot,

  // List order
  input logic [    ORDER_W-1:0] in_seq,
  input logic [    ORDER_W-1:0] meta_seq,
  input logic [    ORDER_W-1:0] push_seq,
  input logic [     ELEM_W-1:0] push_index,
  input logic                   meta_entry,
  input logic                   meta_end,
  input mrs_meta_t              meta_in,
  input logic                   push,
  input mrs_elem_t              elem,
  input logic                   tracked_meta,
  input logic                   tracked_push,
  input logic                   tracked_landed,
  input mrs_det_t               tracked_det,
  input logic                   tracked_error,
  input logic [ ELEM_W:0]       bf_used,
  input logic [ ELEM_W:0]       dml_used,
  input logic [  DET_CNT_W-1:0] end_total,
  input logic [  DET_CNT_W-1:0] end_drops
);

  // Each slot belongs to exactly one read from its request until its release
  a_request_slot_free : assert property (@(posedge clk) disable iff (!rst_n)
    req_take |-> !owned[req_tag]);
  a_outstanding : assert property (@(posedge clk) disable iff (!rst_n)
    32'(outstanding) <= SLOTS);
  a_land_owned : assert property (@(posedge clk) disable iff (!rst_n)
    data_valid |-> owned[data_tag] && !landed[data_tag]);
  a_release_landed : assert property (@(posedge clk) disable iff (!rst_n)
    free |-> owned[free_slot] && landed[free_slot]);

  // Meta and elements enter their buffers in list order
  a_meta_after_entry : assert property (@(posedge clk) disable iff (!rst_n)
    meta_entry |-> meta_seq != in_seq);
  a_elem_after_entry : assert property (@(posedge clk) disable iff (!rst_n)
    push |-> push_seq != in_seq);
  a_meta_tracked : assert property (@(posedge clk) disable iff (!rst_n)
    tracked_meta |-> tracked_landed && meta_in.det == tracked_det
                     && meta_in.read_error == tracked_error);
  a_elem_index : assert property (@(posedge clk) disable iff (!rst_n)
    push |-> elem.index == 7'(push_index) && elem.last == (32'(push_index) == ELEMS - 1));
  a_elem_tracked : assert property (@(posedge clk) disable iff (!rst_n)
    tracked_push |-> elem.noise == tracked_det.noise && elem.read_error == tracked_error);

  // The end marker follows every entry and element, with the list counts
  a_end_complete : assert property (@(posedge clk) disable iff (!rst_n)
    meta_end |-> meta_seq == in_seq && push_seq == in_seq && push_index == '0
                 && bf_used == '0 && dml_used == '0);
  a_end_counts : assert property (@(posedge clk) disable iff (!rst_n)
    meta_end |-> meta_in.total == end_total && meta_in.drops == end_drops);

endmodule

bind snap_formal snap_sva #(
  .SLOTS      (SLOTS),
  .SLOT_W     (SLOT_W),
  .QUEUE_CNT_W(QUEUE_CNT_W),
  .ELEMS      (ELEMS),
  .ELEM_W     (ELEM_W),
  .ORDER_W    (ORDER_W)
) u_sva (
  .clk           (clk),
  .rst_n         (rst_n),
  .req_take      (req_take),
  .req_tag       (snap_rd.req.tag),
  .owned         (owned_q),
  .landed        (landed_q),
  .outstanding   (queue_count_q),
  .data_valid    (snap_rd.data_valid),
  .data_tag      (snap_rd.data_tag),
  .free          (u_snap.free),
  .free_slot     (u_snap.free_slot),
  .in_seq        (in_seq_q),
  .meta_seq      (meta_seq_q),
  .push_seq      (push_seq_q),
  .push_index    (push_index_q),
  .meta_entry    (meta_entry),
  .meta_end      (u_snap.end_push),
  .meta_in       (u_snap.meta_in),
  .push          (u_snap.push),
  .elem          (u_snap.elem_out),
  .tracked_meta  (tracked_meta),
  .tracked_push  (tracked_push),
  .tracked_landed(tracked_landed_q),
  .tracked_det   (tracked_det_q),
  .tracked_error (tracked_error_q),
  .bf_used       (u_snap.bf_used),
  .dml_used      (u_snap.dml_used),
  .end_total     (end_total_q),
  .end_drops     (end_drops_q)
);
