// Velocity disambiguation checker

module mrs_vel_chk
  import mrs_pkg::*;
  import mrs_vel_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Stage and settings
  input logic               stage_start,
  input logic               stage_aborted,
  input logic               stage_enable,
  input logic               stage_generated,
  input logic [ ROWS_W-1:0] rows,
  input logic [VEL_K_W-1:0] k_max,
  input logic [FRAME_W-1:0] stream,

  // Tone cell of the frame
  input logic                        tone_on,
  input logic        [  RANGE_W-1:0] tone_range,
  input logic        [DOPPLER_W-1:0] tone_doppler,
  input logic signed [ VEL_KS_W-1:0] tone_k,

  // Link to CFAR
  input logic                         req_valid,
  input logic                         req_ready,
  input mrs_vel_req_t                 req,
  input logic                         res_valid,
  input mrs_vel_res_t                 res,
  input logic                         cell_valid,
  input logic         [  RANGE_W-1:0] cell_range,
  input logic         [DOPPLER_W-1:0] cell_doppler,
  input logic                         cell_last,
  input logic                         dilate_done,
  input logic                         no_map,

  // Inside the unit
  input logic               at_last,
  input logic               hold,
  input logic               rd_en,
  input logic               wr_en,
  input logic               dilate_start,
  input logic               dilate_busy,
  input logic               dilate_finish,
  input logic               pend_write,
  input logic               word_write,
  input logic               tag_valid,
  input logic [FRAME_W-1:0] tag_frame,
  input logic [ ROWS_W-1:0] tag_rows
);

  // Cycles from the last hypothesis of a detection in the sequencer to its result
  localparam int unsigned RESULT_LATENCY = 14;

  // Results that can be on their way at once: one per cycle without a map
  localparam int unsigned IN_FLIGHT = 32;
  localparam int unsigned SLOT_W = $clog2(IN_FLIGHT);

  // Check the request handshake
  mrs_hs_chk #(
    .W($bits(mrs_vel_req_t))
  ) u_req_hs_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(req_valid),
    .ready(req_ready),
    .data (req)
  );

  // Note the cycle in which every accepted request's result is due, and
  // whether it is the tone cell, which takes one step
  logic        accept;
  logic        accept_tone;
  logic        head_tone;
  logic        tone_of     [IN_FLIGHT];
  logic [31:0] now;
  logic [31:0] span;
  logic [31:0] accepted;
  logic [31:0] returned;
  logic [31:0] due         [IN_FLIGHT];
  logic [31:0] head_due;
  logic [31:0] outstanding;

  assign accept      = req_valid && req_ready;
  assign accept_tone = tone_on && (req.range == tone_range) && (req.doppler == tone_doppler);
  assign span        = (no_map || accept_tone) ? 32'd1 : 32'(2 * k_max + 1);
  assign outstanding = accepted - returned;
  assign head_due    = due[returned[SLOT_W-1:0]];
  assign head_tone   = tone_of[returned[SLOT_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now      <= '0;
      accepted <= '0;
      returned <= '0;
    end else begin
      now <= now + 32'd1;
      if (accept) begin
        accepted <= accepted + 32'd1;
      end
      if (res_valid) begin
        returned <= returned + 32'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      due[accepted[SLOT_W-1:0]]     <= now + span + 32'(RESULT_LATENCY);
      tone_of[accepted[SLOT_W-1:0]] <= accept_tone;
    end
  end

  // Exactly one result per accepted request, in order and on time
  a_result_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> outstanding != '0);
  a_result_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> head_due == now);
  a_result_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
    outstanding != '0 |-> 33'(head_due) >= 33'(now));
  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding < IN_FLIGHT);

  // Requests follow each other without a bubble
  a_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) at_last && req_valid && !hold |-> req_ready);
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !req_ready);

  // Result fields
  a_zero_without_map :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && no_map && !head_tone |-> res == '0);
  a_tone_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && head_tone |-> res.resolved && !res.weak_rival && res.k == tone_k);
  a_result_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid |-> !(res.resolved && res.weak_rival) && (res.resolved || res.k == '0));
  a_result_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && !head_tone |-> res.k <= $signed({1'b0, k_max})
                                && res.k >= -$signed({1'b0, k_max}));
  a_result_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !res_valid |-> res == '0);

  // Pass order around the kept map
  a_read_outside_dilation :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> !dilate_busy && !wr_en);
  a_write_in_dilation :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> dilate_busy);
  a_dilation_after_results :
  assert property (@(posedge clk) disable iff (!rst_n) dilate_start |-> outstanding == '0);
  a_no_request_in_dilation :
  assert property (@(posedge clk) disable iff (!rst_n)
    dilate_busy || cell_valid |-> !req_valid && !req_ready);
  a_no_request_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) stage_start |-> !req_valid);
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_start |-> !dilate_busy && outstanding == '0);
  a_no_map_held :
  assert property (@(posedge clk) disable iff (!rst_n) !stage_start |=> $stable(no_map));

  // The dilation pass takes the map in scan order, one cell per cycle
  logic                 last_seen;
  logic [  RANGE_W-1:0] next_row;
  logic [DOPPLER_W-1:0] next_col;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_seen <= 1'b0;
      next_row  <= '0;
      next_col  <= '0;
    end else begin
      if (cell_valid && cell_last) begin
        last_seen <= 1'b1;
      end else if (dilate_done) begin
        last_seen <= 1'b0;
      end
      if (cell_valid) begin
        next_col <= cell_doppler + DOPPLER_W'(1);
        next_row <= cell_range + RANGE_W'(cell_doppler == '1);
      end
      if (cell_valid && cell_last) begin
        next_row <= '0;
        next_col <= '0;
      end
    end
  end

  a_cell_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    cell_valid |-> cell_range == next_row && cell_doppler == next_col);
  a_cell_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    cell_valid |-> cell_last == (9'(cell_range) == rows - 9'd1 && cell_doppler == '1));
  a_cells_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) cell_valid && !cell_last |=> cell_valid);
  a_no_cell_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) last_seen |-> !cell_valid);
  a_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) dilate_done |-> last_seen);
  a_done_after_finish :
  assert property (@(posedge clk) disable iff (!rst_n) dilate_finish |=> dilate_done);
  logic frame_on;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_on <= 1'b0;
    end else if (stage_start) begin
      frame_on <= stage_enable && !stage_aborted && !stage_generated;
    end
  end

  a_dilation_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) dilate_start |-> frame_on);

  // Word 0 of a row never meets another write
  a_pend_alone :
  assert property (@(posedge clk) disable iff (!rst_n) pend_write |-> !word_write);

  // Tag of the kept map
  a_tag_cleared_in_dilation :
  assert property (@(posedge clk) disable iff (!rst_n) dilate_busy |-> !tag_valid);
  a_tag_set_at_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    dilate_done |-> tag_valid && tag_frame == stream && tag_rows == rows);
  a_tag_cleared_off :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_start && !stage_generated && (stage_aborted || !stage_enable) |=> !tag_valid);

  // A generated frame leaves the kept map and its tag alone
  logic generated_on;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      generated_on <= 1'b0;
    end else if (stage_start) begin
      generated_on <= stage_generated;
    end
  end

  a_generated_no_map :
  assert property (@(posedge clk) disable iff (!rst_n) stage_start && stage_generated |=> no_map);
  a_generated_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    generated_on |-> !wr_en && !rd_en && !cell_valid && !dilate_busy && !dilate_done);
  a_generated_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    generated_on && !stage_start |=> $stable({tag_valid, tag_frame, tag_rows}));
  a_generated_start_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_start && stage_generated |=> $stable({tag_valid, tag_frame, tag_rows}));
  a_no_map_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) stage_start && !tag_valid |=> no_map);

endmodule
