// Read client port

module mrs_mem_rd_port
  import mrs_pkg::*;
  import mrs_mem_pkg::*;
#(
  parameter mrs_mem_client_e CLIENT = CLIENT_TILE_READ
) (
  input  logic            clk,
  input  logic            rst_n,
         mrs_cfg_if.unit  cfg,
         mrs_rd_if.engine rd,
  output logic            refused,

  // Bursts to the read arbiter
  output logic                  issue_valid,
  input  logic                  issue_grant,
  output logic [AXI_ADDR_W-1:0] issue_addr,
  output logic [ AXI_LEN_W-1:0] issue_len,

  // Read beats with this client's ID
  input logic                  beat_valid,
  input logic [AXI_DATA_W-1:0] beat_data,
  input logic                  beat_error,
  input logic                  beat_last
);

  localparam int unsigned CPL_DEPTH = MAX_RD_OUTSTANDING;
  localparam int unsigned CPL_CNT_W = $clog2(CPL_DEPTH + 1);

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             last;
  } cpl_t;

  mrs_mem_plan_t plan;
  logic          plan_valid;
  logic          plan_ready;

  logic [BURST_INDEX_W-1:0] burst_q;
  logic [       PAGE_W-1:0] page_q;
  logic                     first_burst;
  logic                     last_burst;
  logic [       PAGE_W-1:0] issue_page;
  logic [       BEAT_W-1:0] issue_beat;

  cpl_t                 cpl_in;
  cpl_t                 cpl_head;
  logic                 cpl_space;
  logic                 cpl_valid;
  logic                 cpl_pop;
  logic [CPL_CNT_W-1:0] cpl_count;

  logic                       refuse_beat;
  logic                       refuse_last;
  logic [TRANSFER_BEAT_W-1:0] refuse_count_q;

  logic                  data_valid_q;
  logic [AXI_DATA_W-1:0] data_q;
  logic                  data_error_q;
  logic                  data_last_q;
  logic [     TAG_W-1:0] data_tag_q;
  logic                  unused_count;

  // Accept requests and plan their bursts
  mrs_mem_agen #(
      .CLIENT(CLIENT)
  ) u_agen (
    .clk       (clk),
    .rst_n     (rst_n),
    .cfg       (cfg),
    .req_valid (rd.req_valid),
    .req_ready (rd.req_ready),
    .req       (rd.req),
    .refused   (refused),
    .plan_valid(plan_valid),
    .plan_ready(plan_ready),
    .plan      (plan)
  );

  // Offer the bursts of the oldest plan, each after the first on the next page
  assign first_burst = (burst_q == '0);
  assign last_burst  = (burst_q == plan.last_burst);
  assign issue_page  = first_burst ? plan.page : page_q;
  assign issue_beat  = first_burst ? plan.beat : '0;
  assign issue_len   = last_burst ? plan.last_len : plan.len;
  assign issue_addr  = {issue_page, issue_beat, BEAT_LSB'(0)};
  assign issue_valid = plan_valid && !plan.refused && cpl_space;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_q <= '0;
    end else if (issue_grant) begin
      burst_q <= last_burst ? '0 : burst_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_grant) begin
      page_q <= first_burst ? plan.next_page : page_q + 1'b1;
    end
  end

  // Track issued bursts in order for tags and the transfer end
  assign cpl_in.tag  = plan.tag;
  assign cpl_in.last = last_burst;
  assign cpl_pop     = beat_valid && beat_last;

  mrs_fifo #(
      .WIDTH($bits(cpl_t)),
      .DEPTH(CPL_DEPTH)
  ) u_cpl_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (issue_grant),
    .in_ready (cpl_space),
    .in_data  (cpl_in),
    .out_valid(cpl_valid),
    .out_ready(cpl_pop),
    .out_data (cpl_head),
    .count    (cpl_count)
  );

  assign unused_count = ^cpl_count;

  // Answer a refused transfer with error beats once every earlier burst is in,
  // so that no read beat of this client can arrive meanwhile
  assign refuse_beat = plan_valid && plan.refused && !cpl_valid;
  assign refuse_last = (refuse_count_q == plan.last_beat);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refuse_count_q <= '0;
    end else if (refuse_beat) begin
      refuse_count_q <= refuse_last ? '0 : refuse_count_q + 1'b1;
    end
  end

  assign plan_ready = (issue_grant && last_burst) || (refuse_beat && refuse_last);

  // Register the beats to the client
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= beat_valid || refuse_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (refuse_beat) begin
      data_q       <= '0;
      data_error_q <= 1'b1;
      data_last_q  <= refuse_last;
      data_tag_q   <= plan.tag;
    end else if (beat_valid) begin
      data_q       <= beat_data;
      data_error_q <= beat_error;
      data_last_q  <= beat_last && cpl_head.last;
      data_tag_q   <= cpl_head.tag;
    end
  end

  assign rd.data_valid = data_valid_q;
  assign rd.data       = data_q;
  assign rd.data_error = data_error_q;
  assign rd.data_last  = data_last_q;
  assign rd.data_tag   = data_tag_q;

endmodule
