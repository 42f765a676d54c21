// Read client port checker

module mrs_mem_rd_port_chk
  import mrs_pkg::*;
  import mrs_mem_pkg::*;
#(
  parameter mrs_mem_client_e CLIENT = CLIENT_TILE_READ
) (
  input logic                            clk,
  input logic                            rst_n,
  input logic                            req_valid,
  input logic                            req_ready,
  input mrs_mreq_t                       req,
  input logic                            data_valid,
  input logic                            data_last,
  input logic                            beat_valid,
  input logic                            cpl_valid,
  input logic                            refuse_beat,
  input logic                            issue_valid,
  input logic                            issue_grant,
  input logic      [         BEAT_W-1:0] issue_beat,
  input logic      [      AXI_LEN_W-1:0] issue_len,
  input logic                            last_burst,
  input logic      [TRANSFER_BEAT_W-1:0] last_beat
);

  localparam int PAGE_BEATS = 1 << BEAT_W;
  localparam int MAX_BEATS = client_beats(CLIENT);

  int issued_q;
  int delivered_q;

  // Count the beats issued for the oldest plan and delivered for the oldest transfer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_q    <= 0;
      delivered_q <= 0;
    end else begin
      if (issue_grant) begin
        issued_q <= last_burst ? 0 : issued_q + int'(issue_len) + 1;
      end
      if (data_valid) begin
        delivered_q <= data_last ? 0 : delivered_q + 1;
      end
    end
  end

  // Every burst stays inside one 4 KB page
  a_burst_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_valid |-> int'(issue_beat) + int'(issue_len) < PAGE_BEATS);

  // The bursts of a transfer add up to its beats, and never run past them, so
  // a BFP tile read stays within the 4 N_l beats of its plan
  a_issue_within :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_grant |-> issued_q + int'(issue_len) < int'(last_beat) + 1);
  a_issue_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_grant && last_burst |-> issued_q + int'(issue_len) == int'(last_beat));

  // No transfer delivers more beats than the longest of its client
  a_delivered_within :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid |-> delivered_q < MAX_BEATS);

  // The client holds its request until it is taken
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
      req
  ));

  // Every read beat belongs to an issued burst of this client
  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> cpl_valid);

  // Error beats of a refused transfer never meet read data
  a_refuse_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(beat_valid && refuse_beat));

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(data_valid));
  a_last_known :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid |-> !$isunknown(data_last));

endmodule
