// Velocity disambiguation and dilation passes

module mrs_cfar_vel
  import mrs_pkg::*;
#(
  localparam int unsigned LEN_W = DET_IDX_W + 1,
  localparam int unsigned MAP_LATENCY = 2,
  localparam int unsigned FIFO_DEPTH = 4,
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1)
) (
  input logic clk,
  input logic rst_n,

  // Frame settings at the stage start
  input  logic stage_start,
  input  logic stage_vel,
  input  logic stage_aborted,
  input  logic stage_generated,
  output logic enabled,
  output logic no_map,

  // Both passes over a final list
  input  logic             start,
  input  logic [LEN_W-1:0] length,
  output logic             finished,

  // List reads and result writes
  output logic                         list_rd,
  output logic         [DET_IDX_W-1:0] list_rd_addr,
  input  mrs_vel_req_t                 list_req,
  output logic                         res_wr,
  output logic         [DET_IDX_W-1:0] res_wr_addr,
  output mrs_vel_res_t                 res_wr_data,

  // Map scan of the dilation pass
  output logic                 scan_start,
  input  logic                 scan_rd,
  input  logic                 scan_last,
  input  logic [  RANGE_W-1:0] scan_row,
  input  logic [DOPPLER_W-1:0] scan_col,
  input  logic [    NCI_W-1:0] map_entry,

  mrs_vel_if.cfar vel
);

  typedef enum logic [1:0] {
    VEL_IDLE,
    VEL_QUERY,
    VEL_DILATE,
    VEL_WAIT
  } state_e;

  state_e                         state;
  logic                           generated;
  logic         [      LEN_W-1:0] issued;
  logic         [      LEN_W-1:0] received;
  logic                           rd_pending;
  logic         [ FIFO_CNT_W-1:0] queue_count;
  logic         [   FIFO_CNT_W:0] queue_claimed;
  logic                           queue_ready;
  logic                           room;
  logic                           answered;
  logic                           res_valid_q;
  mrs_vel_res_t                   res_q;
  logic         [MAP_LATENCY-1:0] tag_rd_q;
  logic         [MAP_LATENCY-1:0] tag_last_q;
  logic         [    RANGE_W-1:0] tag_row_q     [MAP_LATENCY];
  logic         [  DOPPLER_W-1:0] tag_col_q     [MAP_LATENCY];

  // Latch the feature, and whether the frame has a usable kept map
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enabled   <= 1'b0;
      no_map    <= 1'b0;
      generated <= 1'b0;
    end else if (stage_start) begin
      enabled   <= stage_vel && !stage_aborted;
      no_map    <= stage_vel && stage_aborted;
      generated <= stage_generated;
    end else if (start) begin
      no_map <= vel.no_map;
    end
  end

  // Room for one more request, counting a read in flight
  assign queue_claimed = {1'b0, queue_count} + (FIFO_CNT_W + 1)'(rd_pending);
  assign room          = queue_claimed < (FIFO_CNT_W + 1)'(FIFO_DEPTH);
  assign list_rd       = (state == VEL_QUERY) && (issued != length) && room;
  assign list_rd_addr  = issued[DET_IDX_W-1:0];
  assign answered      = (state == VEL_QUERY) && (received == length);
  assign scan_start    = answered && !generated;

  // Pass sequence: requests and results, map scan, then the kept map tagged
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= VEL_IDLE;
      issued     <= '0;
      received   <= '0;
      rd_pending <= 1'b0;
      finished   <= 1'b0;
    end else begin
      rd_pending <= list_rd;
      finished   <= ((state == VEL_WAIT) && vel.dilate_done) || (answered && generated);
      case (state)
        VEL_IDLE: begin
          if (start) begin
            issued   <= '0;
            received <= '0;
            state    <= VEL_QUERY;
          end
        end
        VEL_QUERY: begin
          if (list_rd) begin
            issued <= issued + 1'b1;
          end
          if (res_wr) begin
            received <= received + 1'b1;
          end
          // A generated frame leaves the kept map alone and runs no dilation pass
          if (answered) begin
            state <= generated ? VEL_IDLE : VEL_DILATE;
          end
        end
        VEL_DILATE: begin
          if (vel.cell_valid && vel.cell_data.last) begin
            state <= VEL_WAIT;
          end
        end
        VEL_WAIT: begin
          if (vel.dilate_done) begin
            state <= VEL_IDLE;
          end
        end
        default: begin
          state <= VEL_IDLE;
        end
      endcase
    end
  end

  // Requests in list order
  mrs_fifo #(
    .WIDTH($bits(mrs_vel_req_t)),
    .DEPTH(FIFO_DEPTH)
  ) u_requests (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (rd_pending && queue_ready),
    .in_ready (queue_ready),
    .in_data  (list_req),
    .out_valid(vel.req_valid),
    .out_ready(vel.req_ready),
    .out_data (vel.req),
    .count    (queue_count)
  );

  // Results into the result RAM in arrival order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid_q <= 1'b0;
    end else begin
      res_valid_q <= vel.res_valid;
    end
  end

  always_ff @(posedge clk) begin
    res_q <= vel.res;
  end

  assign res_wr      = res_valid_q && (state == VEL_QUERY);
  assign res_wr_addr = received[DET_IDX_W-1:0];
  assign res_wr_data = res_q;

  // Cells of the dilation pass, tagged beside the map read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_rd_q   <= '0;
      tag_last_q <= '0;
    end else begin
      tag_rd_q   <= {tag_rd_q[MAP_LATENCY-2:0], scan_rd};
      tag_last_q <= {tag_last_q[MAP_LATENCY-2:0], scan_last};
    end
  end

  always_ff @(posedge clk) begin
    tag_row_q[0] <= scan_row;
    tag_col_q[0] <= scan_col;
    for (int i = 1; i < MAP_LATENCY; i++) begin
      tag_row_q[i] <= tag_row_q[i-1];
      tag_col_q[i] <= tag_col_q[i-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vel.cell_valid <= 1'b0;
    end else begin
      vel.cell_valid <= tag_rd_q[MAP_LATENCY-1];
    end
  end

  always_ff @(posedge clk) begin
    vel.cell_data.range   <= tag_row_q[MAP_LATENCY-1];
    vel.cell_data.doppler <= tag_col_q[MAP_LATENCY-1];
    vel.cell_data.value   <= map_entry;
    vel.cell_data.last    <= tag_last_q[MAP_LATENCY-1];
  end

endmodule
