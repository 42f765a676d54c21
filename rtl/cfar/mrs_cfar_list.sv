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
  input logic     [    NCI_W-1:0] wr_entry,

  // Reads of the disambiguation pass, one cycle of latency
  input  logic                         pass_rd,
  input  logic         [DET_IDX_W-1:0] pass_rd_addr,
  output mrs_vel_req_t                 pass_req,

  // Velocity results in list order
  input logic                         res_wr,
  input logic         [DET_IDX_W-1:0] res_wr_addr,
  input mrs_vel_res_t                 res_wr_data,

  // Stream of a final list
  input logic                            send,
  input logic            [    LEN_W-1:0] length,
  input logic            [DET_CNT_W-1:0] total,
  input logic            [DET_CNT_W-1:0] drops,
  input logic                            vel_on,
  input logic                            vel_no_map,
  input logic                            tone_dropped,
        mrs_hs_if.source                 det
);

  typedef enum logic [1:0] {
    SEND_IDLE,
    SEND_ENTRIES,
    SEND_END
  } send_e;

  typedef struct packed {
    logic [NCI_W-1:0] entry;
    mrs_det_t         det;
  } word_t;

  send_e                         state;
  logic         [     LEN_W-1:0] rd_next;
  logic                          rd_issue;
  logic                          rd_pending;
  word_t                         rd_word;
  mrs_vel_res_t                  rd_res;
  logic                          ram_en;
  logic         [ DET_IDX_W-1:0] ram_addr;
  logic         [ DET_IDX_W-1:0] read_addr;
  word_t                         ram_wdata;
  logic                          res_en;
  logic         [ DET_IDX_W-1:0] res_addr;
  logic                          send_vel;
  logic                          send_no_map;
  logic                          send_tone_dropped;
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

  // List RAM; passes, the disambiguation reads and the stream never overlap
  assign read_addr    = pass_rd ? pass_rd_addr : rd_next[DET_IDX_W-1:0];
  assign ram_en       = wr || pass_rd || rd_issue;
  assign ram_addr     = wr ? wr_addr : read_addr;
  assign ram_wdata    = '{entry: wr_entry, det: wr_data};

  mrs_ram_1p #(
    .DEPTH(DET_MAX),
    .WIDTH($bits(word_t))
  ) u_list (
    .clk  (clk),
    .en   (ram_en),
    .we   (wr),
    .addr (ram_addr),
    .wdata(ram_wdata),
    .rdata(rd_word)
  );

  // Request of the disambiguation pass from the word read
  assign pass_req = '{
      range: rd_word.det.range,
      doppler: rd_word.det.doppler,
      noise: rd_word.det.noise,
      entry: rd_word.entry
    };

  // Result RAM, read beside the list word
  assign res_en = res_wr || rd_issue;
  assign res_addr = res_wr ? res_wr_addr : rd_next[DET_IDX_W-1:0];

  mrs_ram_1p #(
    .DEPTH(DET_MAX),
    .WIDTH($bits(mrs_vel_res_t))
  ) u_results (
    .clk  (clk),
    .en   (res_en),
    .we   (res_wr),
    .addr (res_addr),
    .wdata(res_wr_data),
    .rdata(rd_res)
  );

  // Read entries in order, then the end marker
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state             <= SEND_IDLE;
      rd_next           <= '0;
      rd_pending        <= 1'b0;
      send_vel          <= 1'b0;
      send_no_map       <= 1'b0;
      send_tone_dropped <= 1'b0;
    end else begin
      rd_pending <= rd_issue;
      case (state)
        SEND_IDLE: begin
          if (send) begin
            state             <= SEND_ENTRIES;
            rd_next           <= '0;
            send_vel          <= vel_on;
            send_no_map       <= vel_no_map;
            send_tone_dropped <= tone_dropped;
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

  // Entry or end marker into the output queue. The result RAM holds stale
  // words for a frame without the passes, so its fields are cleared then.
  always_comb begin
    push_msg = '0;
    if (rd_pending) begin
      push_msg.det = rd_word.det;
      if (send_vel) begin
        push_msg.vel = rd_res;
      end
    end else begin
      push_msg.is_end       = 1'b1;
      push_msg.vel_no_map   = send_no_map;
      push_msg.tone_dropped = send_tone_dropped;
      push_msg.total        = total;
      push_msg.drops        = drops;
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
