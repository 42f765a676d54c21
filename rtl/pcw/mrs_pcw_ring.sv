// Ring entry issue and response tracking

module mrs_pcw_ring
  import mrs_pkg::*;
#(
  parameter int unsigned ENTRY_W = 224
) (
  input logic clk,
  input logic rst_n,

  // Composed entries
  input  logic               entry_valid,
  output logic               entry_ready,
  input  logic [ENTRY_W-1:0] entry,
  input  logic               entry_summary,

  // Ring settings
  input logic [ 4:0] ring_size_log,
  input logic [31:0] ring_tail,

  mrs_wr_if.client ring_wr,

  // Responses
  output logic        record_response,
  output logic        record_error,
  output logic        summary_response,
  output logic        response_error,
  output logic        idle,
  output logic        ring_full,
  output logic [31:0] head
);

  localparam int unsigned ENTRY_INDEX_W = RING_SIZE_LOG_MAX;

  logic [             31:0] issued_q;
  logic [             31:0] head_q;
  logic [             31:0] size_mask_q;
  logic [ENTRY_INDEX_W-1:0] index_mask_q;
  logic                     summary_out_q;
  logic                     req_valid_q;
  logic [ENTRY_INDEX_W-1:0] req_entry_q;
  logic                     data_valid_q;
  logic [      ENTRY_W-1:0] data_q;
  logic                     ring_full_q;

  logic [             31:0] used;
  logic                     room;
  logic                     req_free;
  logic                     data_free;
  logic                     issue;

  // Size masks. RING_SIZE only changes before the first commit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      size_mask_q  <= '1;
      index_mask_q <= '0;
    end else begin
      size_mask_q  <= ~((32'd1 << ring_size_log) - 32'd1);
      index_mask_q <= ENTRY_INDEX_W'((32'd1 << ring_size_log) - 32'd1);
    end
  end

  // Entry k is issued only while k - tail is below the ring size
  assign used        = issued_q - ring_tail;
  assign room        = (used & size_mask_q) == '0;
  assign req_free    = !req_valid_q || ring_wr.req_ready;
  assign data_free   = !data_valid_q || ring_wr.data_ready;
  assign issue       = entry_valid && room && req_free && data_free;

  assign entry_ready = issue;

  // Request and data channels, each held until taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q  <= 1'b0;
      data_valid_q <= 1'b0;
    end else begin
      if (issue) begin
        req_valid_q <= 1'b1;
      end else if (ring_wr.req_ready) begin
        req_valid_q <= 1'b0;
      end
      if (issue) begin
        data_valid_q <= 1'b1;
      end else if (ring_wr.data_ready) begin
        data_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      req_entry_q <= issued_q[ENTRY_INDEX_W-1:0] & index_mask_q;
      data_q      <= entry;
    end
  end

  always_comb begin
    ring_wr.req       = '0;
    ring_wr.req.entry = req_entry_q;
  end

  assign ring_wr.req_valid  = req_valid_q;
  assign ring_wr.data_valid = data_valid_q;
  assign ring_wr.data       = AXI_DATA_W'(data_q);
  assign ring_wr.data_last  = 1'b1;

  // Issue and response counts, with responses in issue order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_q      <= '0;
      head_q        <= '0;
      summary_out_q <= 1'b0;
    end else begin
      if (issue) begin
        issued_q <= issued_q + 1'b1;
      end
      if (ring_wr.rsp_valid) begin
        head_q <= head_q + 1'b1;
      end
      if (issue && entry_summary) begin
        summary_out_q <= 1'b1;
      end else if (ring_wr.rsp_valid) begin
        summary_out_q <= 1'b0;
      end
    end
  end

  // A stalled entry with no room marks the ring full
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_full_q <= 1'b0;
    end else begin
      ring_full_q <= entry_valid && !room;
    end
  end

  // The summary is issued alone, after every record of its frame has answered
  assign summary_response = ring_wr.rsp_valid && summary_out_q;
  assign record_response  = ring_wr.rsp_valid && !summary_out_q;
  assign record_error     = record_response && ring_wr.rsp_error;
  assign response_error   = ring_wr.rsp_valid && ring_wr.rsp_error;
  assign idle             = (issued_q == head_q);
  assign ring_full        = ring_full_q;
  assign head             = head_q;

  logic unused_tag;
  assign unused_tag = ^ring_wr.rsp_tag;

endmodule
