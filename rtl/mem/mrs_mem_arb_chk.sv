// Round-robin arbiter checker

module mrs_mem_arb_chk #(
  parameter int unsigned N = 2,
  localparam int unsigned PASS_W = $clog2(N + 1)
) (
  input logic         clk,
  input logic         rst_n,
  input logic [N-1:0] request,
  input logic         advance,
  input logic [N-1:0] select
);

  logic [PASS_W-1:0] passed_q[N];

  // Count grants to others while a requester waits
  for (genvar i = 0; i < N; i++) begin : g_req
    always_ff @(posedge clk) begin
      if (!rst_n || !request[i] || (advance && select[i])) begin
        passed_q[i] <= '0;
      end else if (advance && passed_q[i] != PASS_W'(N)) begin
        passed_q[i] <= passed_q[i] + 1'b1;
      end
    end

    // Every waiting requester is served before any other is served twice
    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n) passed_q[i] < PASS_W'(N));
  end

  // One requester selected whenever any asks
  a_select_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(select));
  a_select_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (select & ~request) == '0);
  a_select_any :
  assert property (@(posedge clk) disable iff (!rst_n) request != '0 |-> select != '0);

endmodule
