// CFAR velocity pass checker

module mrs_cfar_vel_chk
  import mrs_pkg::*;
#(
  localparam int unsigned LEN_W  = DET_IDX_W + 1,
  localparam int unsigned ROWS_W = RANGE_W + 1
) (
  input logic clk,
  input logic rst_n,

  // Detection stage and the list as written
  input logic                      stage_start,
  input logic                      stage_done,
  input logic                      stage_vel,
  input logic                      stage_aborted,
  input logic                      stage_generated,
  input logic     [    ROWS_W-1:0] stage_rows,
  input logic                      angle_start,
  input logic                      nci_wr,
  input logic     [NCI_ADDR_W-1:0] nci_addr,
  input logic     [     NCI_W-1:0] nci_data,
  input logic                      vel_pass,
  input logic                      list_wr,
  input logic     [ DET_IDX_W-1:0] list_addr,
  input mrs_det_t                  list_det,
  input logic     [     NCI_W-1:0] list_entry,
  input logic     [     LEN_W-1:0] length,

  // Link to the velocity unit, and a list word that found its queue full
  input logic          req_dropped,
  input logic          req_valid,
  input logic          req_ready,
  input mrs_vel_req_t  req,
  input logic          res_valid,
  input mrs_vel_res_t  res,
  input logic          cell_valid,
  input mrs_vel_cell_t cell_data,
  input logic          dilate_done,
  input logic          no_map,

  // Detection stream
  input logic         det_valid,
  input logic         det_ready,
  input mrs_det_msg_t det_data
);

  mrs_vel_req_t                 shadow        [                DET_MAX];
  logic         [    NCI_W-1:0] map           [N_RANGE_MAX * N_DOPPLER];
  mrs_vel_res_t                 res_shadow    [                DET_MAX];
  logic                         start_q;
  logic                         frame_vel;
  logic                         frame_on;
  logic                         frame_dilate;
  logic                         frame_aborted;
  logic         [   ROWS_W-1:0] frame_rows;
  logic                         frame_no_map;
  logic         [         31:0] requests;
  logic         [         31:0] results;
  logic         [         31:0] cells;
  logic         [         31:0] cells_all;
  logic         [  RANGE_W-1:0] cell_row;
  logic         [DOPPLER_W-1:0] cell_col;
  logic                         cell_final;
  logic                         dilated;
  logic                         listed_vel;
  logic                         listed_no_map;
  logic         [         31:0] sent;
  logic                         req_take;
  logic                         det_take;
  logic                         unused_det;

  // The SNR, the streamed entry, the counts and the tone drop belong to the list checker
  assign unused_det = ^{list_det.snr, det_data.det, det_data.total, det_data.drops,
                       det_data.tone_dropped};

  assign req_take   = req_valid && req_ready;
  assign det_take   = det_valid && det_ready;
  assign cells_all  = 32'(frame_rows) * N_DOPPLER;
  assign cell_final = (cells + 1) == cells_all;

  // Shadow copies of the map, the list and the results
  always_ff @(posedge clk) begin
    if (nci_wr) begin
      map[nci_addr] <= nci_data;
    end
    if (list_wr) begin
      shadow[list_addr] <= '{
        range: list_det.range,
        doppler: list_det.doppler,
        noise: list_det.noise,
        entry: list_entry
      };
    end
    if (res_valid && (results < DET_MAX)) begin
      res_shadow[DET_IDX_W'(results)] <= res;
    end
  end

  // Frame of the stage and what the link did for it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q       <= 1'b0;
      frame_vel     <= 1'b0;
      frame_on      <= 1'b0;
      frame_dilate  <= 1'b0;
      frame_aborted <= 1'b0;
      frame_rows    <= '0;
      frame_no_map  <= 1'b0;
      requests      <= '0;
      results       <= '0;
      cells         <= '0;
      cell_row      <= '0;
      cell_col      <= '0;
      dilated       <= 1'b0;
    end else begin
      start_q <= stage_start;
      if (stage_start) begin
        frame_vel     <= stage_vel;
        frame_on      <= stage_vel && !stage_aborted;
        frame_dilate  <= stage_vel && !stage_aborted && !stage_generated;
        frame_aborted <= stage_aborted;
        frame_rows    <= stage_rows;
        requests      <= '0;
        results       <= '0;
        cells         <= '0;
        cell_row      <= '0;
        cell_col      <= '0;
        dilated       <= 1'b0;
      end else begin
        requests <= requests + 32'(req_take);
        results  <= results + 32'(res_valid);
        if (cell_valid) begin
          cells    <= cells + 1;
          cell_col <= cell_col + 1'b1;
          if (cell_col == '1) begin
            cell_row <= cell_row + 1'b1;
          end
        end
        if (dilate_done && (cells == cells_all)) begin
          dilated <= 1'b1;
        end
      end
      if (start_q) begin
        frame_no_map <= frame_vel && (frame_aborted || no_map);
      end
    end
  end

  // List of the angle stage and its stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      listed_vel    <= 1'b0;
      listed_no_map <= 1'b0;
      sent          <= '0;
    end else if (angle_start) begin
      listed_vel    <= frame_on;
      listed_no_map <= frame_no_map;
      sent          <= '0;
    end else if (det_take && !det_data.is_end) begin
      sent <= sent + 1;
    end
  end

  // Requests only in the pass of a frame with the feature on, in list order
  a_req_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> vel_pass && frame_on);
  a_req_count :
  assert property (@(posedge clk) disable iff (!rst_n) req_take |-> requests < 32'(length));
  a_req_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_take |-> req == shadow[DET_IDX_W'(requests)]);
  a_req_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !req_dropped);
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
    req
  ));

  // One result per request, taken as it comes
  a_res_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> results < requests);

  // Dilation cells after the last result, in scan order with the last one marked
  a_cell_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) cell_valid |-> vel_pass && frame_dilate);
  a_cell_after_results :
  assert property (@(posedge clk) disable iff (!rst_n)
    cell_valid |-> (requests == 32'(length)) && (results == 32'(length)));
  a_cell_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    cell_valid |-> (cells < cells_all) && (cell_data.range == cell_row) && (cell_data.doppler == cell_col)
                   && (cell_data.last == cell_final)
                   && (cell_data.value == map[{cell_row, cell_col}]));

  // The unit reports the kept map written only after the last cell, since the
  // pass would wait for it without end otherwise
  a_dilate_done_after_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
    dilate_done |-> frame_dilate && (cells == cells_all));

  // Stage done only after both passes and the kept map, or after the
  // disambiguation pass alone in a generated frame
  a_done_after_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_done && frame_on |-> (dilated || !frame_dilate) && (requests == 32'(length))
                               && (results == requests));
  a_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_done |-> !vel_pass && !req_valid && !cell_valid && (results == requests));
  a_off_no_cells :
  assert property (@(posedge clk) disable iff (!rst_n) stage_done && !frame_dilate |-> cells == '0);

  // Stream: results in list order for the feature on, zero fields otherwise
  a_entry_vel :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_valid && !det_data.is_end |-> det_data.vel == (listed_vel ? res_shadow[DET_IDX_W'(sent)] : '0));
  a_end_no_map :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_valid && det_data.is_end |-> det_data.vel_no_map == listed_no_map);

  // Link conditions worth reaching
  c_req_stall :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready);
  c_empty_list_dilated :
  cover property (@(posedge clk) disable iff (!rst_n) stage_done && frame_on && (length == '0));
  c_full_list_dilated :
  cover property (@(posedge clk) disable iff (!rst_n)
    stage_done && frame_on && (32'(length) == DET_MAX));

endmodule
