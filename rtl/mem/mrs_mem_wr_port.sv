// Write client port

module mrs_mem_wr_port
  import mrs_pkg::*;
  import mrs_mem_pkg::*;
#(
  parameter mrs_mem_client_e CLIENT       = CLIENT_RC_WRITE,
  parameter int unsigned     BUFFER_DEPTH = 8
) (
  input  logic            clk,
  input  logic            rst_n,
         mrs_cfg_if.unit  cfg,
         mrs_wr_if.engine wr,
  output logic            refused,

  // Bursts to the write arbiter
  output logic                  issue_valid,
  input  logic                  issue_grant,
  output logic [AXI_ADDR_W-1:0] issue_addr,
  output logic [ AXI_LEN_W-1:0] issue_len,

  // Held beats to the W channel
  output logic [AXI_DATA_W-1:0] buffer_data,
  input  logic                  buffer_pop,

  // Write responses with this client's ID
  input logic resp_valid,
  input logic resp_error,

  // Beats leaving the buffer, with the slot of their request
  output logic sig_beat,
  output logic sig_slot
);

  localparam int unsigned BEATS = client_beats(CLIENT);
  localparam int unsigned FILL_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned BUFFER_CNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam int unsigned CPL_DEPTH = MAX_WR_OUTSTANDING;
  localparam int unsigned CPL_CNT_W = $clog2(CPL_DEPTH + 1);

  mrs_mem_plan_t plan;
  logic          plan_valid;
  logic          plan_ready;

  logic                    push;
  logic                    buffer_space;
  logic                    buffer_valid;
  logic                    buffer_out;
  logic [BUFFER_CNT_W-1:0] buffer_count;
  logic [      FILL_W-1:0] fill_q;
  logic                    fill_last;
  logic [BUFFER_CNT_W-1:0] whole_q;
  logic                    whole_in;
  logic                    whole_out;

  logic [    TAG_W-1:0] cpl_tag;
  logic                 cpl_space;
  logic                 cpl_valid;
  logic [CPL_CNT_W-1:0] cpl_count;

  logic              drop_beat;
  logic              drop_last;
  logic [FILL_W-1:0] drop_count_q;

  logic             rsp_valid_q;
  logic             rsp_error_q;
  logic [TAG_W-1:0] rsp_tag_q;
  logic             unused_signals;

  logic slot_space;
  logic slot_valid;

  // Accept requests and plan their bursts
  mrs_mem_agen #(
      .CLIENT(CLIENT)
  ) u_agen (
    .clk       (clk),
    .rst_n     (rst_n),
    .cfg       (cfg),
    .req_valid (wr.req_valid),
    .req_ready (wr.req_ready),
    .req       (wr.req),
    .refused   (refused),
    .plan_valid(plan_valid),
    .plan_ready(plan_ready),
    .plan      (plan)
  );

  // Hold the client's beats. A burst counts once all its beats are in, and the
  // buffer ignores the reset input, whose own branch wins.
  assign wr.data_ready = rst_n && buffer_space;
  assign push          = wr.data_valid && buffer_space;
  assign buffer_out    = buffer_pop || drop_beat;

  mrs_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (push),
    .in_ready (buffer_space),
    .in_data  (wr.data),
    .out_valid(buffer_valid),
    .out_ready(buffer_out),
    .out_data (buffer_data),
    .count    (buffer_count)
  );

  assign fill_last = (fill_q == FILL_W'(BEATS - 1));
  assign whole_in  = push && fill_last;
  assign whole_out = issue_grant || (drop_beat && drop_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_q  <= '0;
      whole_q <= '0;
    end else begin
      if (push) begin
        fill_q <= fill_last ? '0 : fill_q + 1'b1;
      end
      whole_q <= whole_q + BUFFER_CNT_W'(whole_in) - BUFFER_CNT_W'(whole_out);
    end
  end

  // Offer the oldest plan once its burst is held
  assign issue_valid = plan_valid && !plan.refused && (whole_q != '0) && cpl_space;
  assign issue_addr  = {plan.page, plan.beat, BEAT_LSB'(0)};
  assign issue_len   = plan.last_len;

  // Track issued bursts in order for tags
  mrs_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(CPL_DEPTH)
  ) u_cpl_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (issue_grant),
    .in_ready (cpl_space),
    .in_data  (plan.tag),
    .out_valid(cpl_valid),
    .out_ready(resp_valid),
    .out_data (cpl_tag),
    .count    (cpl_count)
  );

  // Drop the beats of a refused transfer once every earlier write has its
  // response, so that neither the W channel nor a B response can meet it
  assign drop_beat = plan_valid && plan.refused && (whole_q != '0) && !cpl_valid;
  assign drop_last = (drop_count_q == FILL_W'(BEATS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_count_q <= '0;
    end else if (drop_beat) begin
      drop_count_q <= drop_last ? '0 : drop_count_q + 1'b1;
    end
  end

  assign plan_ready = issue_grant || (drop_beat && drop_last);

  // Register the responses to the client
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= resp_valid || (drop_beat && drop_last);
    end
  end

  always_ff @(posedge clk) begin
    if (drop_beat && drop_last) begin
      rsp_error_q <= 1'b1;
      rsp_tag_q   <= plan.tag;
    end else if (resp_valid) begin
      rsp_error_q <= resp_error;
      rsp_tag_q   <= cpl_tag;
    end
  end

  assign wr.rsp_valid = rsp_valid_q;
  assign wr.rsp_error = rsp_error_q;
  assign wr.rsp_tag   = rsp_tag_q;

  // Keep the slot of each accepted request until its last beat leaves the
  // buffer. Six requests at most are pending (two in the address stages, two
  // plans and two issued units in the buffer), so the queue never fills.
  if (CLIENT == CLIENT_RC_WRITE || CLIENT == CLIENT_DC_WRITE) begin : g_sig
    localparam int unsigned SLOT_DEPTH = 8;
    localparam int unsigned SLOT_CNT_W = $clog2(SLOT_DEPTH + 1);
    logic                  accept;
    logic [    FILL_W-1:0] out_fill_q;
    logic                  out_last;
    logic [SLOT_CNT_W-1:0] slot_count;
    logic                  unused_count;

    assign accept   = wr.req_valid && wr.req_ready;
    assign out_last = (out_fill_q == FILL_W'(BEATS - 1));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_fill_q <= '0;
      end else if (buffer_out) begin
        out_fill_q <= out_last ? '0 : out_fill_q + 1'b1;
      end
    end

    mrs_fifo #(
        .WIDTH(1),
        .DEPTH(SLOT_DEPTH)
    ) u_slot_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept),
      .in_ready (slot_space),
      .in_data  (wr.req.slot),
      .out_valid(slot_valid),
      .out_ready(buffer_out && out_last),
      .out_data (sig_slot),
      .count    (slot_count)
    );

    assign sig_beat     = buffer_out;
    assign unused_count = ^slot_count;
  end else begin : g_no_sig
    assign slot_space = 1'b1;
    assign slot_valid = 1'b0;
    assign sig_beat   = 1'b0;
    assign sig_slot   = 1'b0;
  end

  // The slot queue's handshake flags only feed the checker
  assign unused_signals = ^{wr.data_last, plan.next_page, plan.len, plan.last_burst, plan.last_beat,
                            buffer_valid, buffer_count, cpl_count, slot_space, slot_valid};

endmodule
