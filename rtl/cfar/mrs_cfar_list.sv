// Detection list and its stream

module mrs_cfar_list
  import mrs_pkg::*;
#(
  localparam int unsigned LEN_W = DET_IDX_W + 1,
  localparam int unsigned MSG_W = $bits(mrs_det_msg_t),
  localparam int unsigned FIFO_DEPTH = 4,
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1)
) (
  input logic clk,
  input logic rst_n,

  // Writes from the passes
  input logic                     wr,
  input logic     [DET_IDX_W-1:0] wr_addr,
  input mrs_det_t                 wr_data,

  // Stream of a final list
  input logic                            send,
  input logic            [    LEN_W-1:0] length,
  input logic            [DET_CNT_W-1:0] total,
  input logic            [DET_CNT_W-1:0] drops,
        mrs_hs_if.source                 det
);

  typedef enum logic [1:0] {
    SEND_IDLE,
    SEND_ENTRIES,
    SEND_END
  } send_e;

  send_e                         state;
  logic         [     LEN_W-1:0] rd_next;
  logic                          rd_issue;
  logic                          rd_pending;
  mrs_det_t                      rd_data;
  logic                          ram_en;
  logic         [ DET_IDX_W-1:0] ram_addr;
  mrs_det_msg_t                  push_msg;
  logic                          push;
  logic                          fifo_ready;
  logic         [FIFO_CNT_W-1:0] fifo_count;
  logic         [  FIFO_CNT_W:0] fifo_claimed;
  logic                          room;
  logic                          end_push;

  // Room for one more word, counting a read in flight
  assign fifo_claimed = {1'b0, fifo_count} + (FIFO_CNT_W + 1)'(rd_pending);
  assign room         = fifo_claimed < (FIFO_CNT_W + 1)'(FIFO_DEPTH);
  assign rd_issue     = (state == SEND_ENTRIES) && (rd_next != length) && room;
  assign end_push     = (state == SEND_END) && !rd_pending && fifo_ready;

  // List RAM; passes and the stream never overlap
  assign ram_en       = wr || rd_issue;
  assign ram_addr     = wr ? wr_addr : rd_next[DET_IDX_W-1:0];

  mrs_ram_1p #(
    .DEPTH(DET_MAX),
    .WIDTH($bits(mrs_det_t))
  ) u_list (
    .clk  (clk),
    .en   (ram_en),
    .we   (wr),
    .addr (ram_addr),
    .wdata(wr_data),
    .rdata(rd_data)
  );

  // Read entries in order, then the end marker
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= SEND_IDLE;
      rd_next    <= '0;
      rd_pending <= 1'b0;
    end else begin
      rd_pending <= rd_issue;
      case (state)
        SEND_IDLE: begin
          if (send) begin
            state   <= SEND_ENTRIES;
            rd_next <= '0;
          end
        end
        SEND_ENTRIES: begin
          if (rd_issue) begin
            rd_next <= rd_next + 1'b1;
          end else if (rd_next == length) begin
            state <= SEND_END;
          end
        end
        SEND_END: begin
          if (end_push) begin
            state <= SEND_IDLE;
          end
        end
        default: begin
          state <= SEND_IDLE;
        end
      endcase
    end
  end

  // Entry or end marker into the output queue
  always_comb begin
    push_msg = '0;
    if (rd_pending) begin
      push_msg.det = rd_data;
    end else begin
      push_msg.is_end = 1'b1;
      push_msg.total  = total;
      push_msg.drops  = drops;
    end
  end

  assign push = rd_pending || end_push;

  mrs_fifo #(
    .WIDTH(MSG_W),
    .DEPTH(FIFO_DEPTH)
  ) u_queue (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (push),
    .in_ready (fifo_ready),
    .in_data  (push_msg),
    .out_valid(det.valid),
    .out_ready(det.ready),
    .out_data (det.data),
    .count    (fifo_count)
  );

endmodule
