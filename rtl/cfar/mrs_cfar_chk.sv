// CFAR checker

module mrs_cfar_chk
  import mrs_pkg::*;
#(
  localparam int unsigned LEN_W = DET_IDX_W + 1
) (
  input logic                         clk,
  input logic                         rst_n,
  input logic                         stage_start,
  input logic                         stage_done,
  input logic                         angle_start,
  input logic                         angle_done,
  input logic                         nci_wr,
  input logic                         idle,
  input logic                         walking,
  input logic                         final_pass,
  input logic                         rd_valid,
  input logic                         pass_start,
  input logic                         cell_last,
  input logic                         cell_hit,
  input logic                         list_wr,
  input logic         [    LEN_W-1:0] written,
  input logic         [    LEN_W-1:0] length,
  input logic         [DET_CNT_W-1:0] total,
  input logic         [DET_CNT_W-1:0] drops,
  input logic                         walk_done,
  input logic                         tone_on,
  input logic                         det_valid,
  input logic                         det_ready,
  input mrs_det_msg_t                 det_data
);

  logic detect_busy;
  logic angle_busy;

  // Stage windows seen at the ports
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      detect_busy <= 1'b0;
      angle_busy  <= 1'b0;
    end else begin
      if (stage_start) begin
        detect_busy <= 1'b1;
      end else if (stage_done) begin
        detect_busy <= 1'b0;
      end
      if (angle_start) begin
        angle_busy <= 1'b1;
      end else if (angle_done) begin
        angle_busy <= 1'b0;
      end
    end
  end

  // Sequencing: one frame at a time, list free before detection
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_start |-> idle && !detect_busy && !angle_busy);
  a_angle_after_detect :
  assert property (@(posedge clk) disable iff (!rst_n) angle_start |-> !detect_busy && !angle_busy);
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) stage_done |-> detect_busy);

  // Map is never written while a pass reads it
  a_map_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) nci_wr |-> !rd_valid && idle);

  // List writes stay inside the list and never meet the stream
  a_list_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    list_wr |-> (written < LEN_W'(DET_MAX)) && !angle_busy);
  a_hit_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) cell_hit |-> !idle);

  // Overflow selection keeps exactly the list size
  a_final_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    final_pass && cell_last |=> (written == LEN_W'(DET_MAX)));
  a_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_done |-> (drops == ((total > DET_CNT_W'(DET_MAX)) ? total - DET_CNT_W'(DET_MAX) : '0))
                   && (length <= LEN_W'(DET_MAX)));

  // Digit walk ends within sixteen steps
  a_walk_bound :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(walking) |-> ##[1:17] walk_done);

  // Stream: entries then one end marker, only inside the angle stage
  a_stream_in_angle :
  assert property (@(posedge clk) disable iff (!rst_n) det_valid |-> angle_busy);
  a_entry_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_valid && !det_data.is_end |-> (det_data.total == '0) && (det_data.drops == '0)
                                      && !det_data.vel_no_map && !det_data.tone_dropped);
  a_end_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_valid && det_data.is_end |-> (det_data.det == '0) && (det_data.vel == '0));

  // A dropped tone cell needs the tone and an overflow
  a_tone_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_valid && det_data.tone_dropped |-> tone_on && (det_data.drops != '0));

  // Scan restarts only between passes
  a_pass_start :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> !rd_valid);

  // Both ready values are exercised
  c_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) det_valid && !det_ready);
  c_overflow_walk :
  cover property (@(posedge clk) disable iff (!rst_n) walk_done);

endmodule
