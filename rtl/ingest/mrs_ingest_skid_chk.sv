// Stream input slice checker

module mrs_ingest_skid_chk #(
  parameter int unsigned WIDTH = 1
) (
  input logic             clk,
  input logic             rst_n,
  input logic             hold,
  input logic             in_valid,
  input logic             in_ready,
  input logic [WIDTH-1:0] in_data,
  input logic             out_valid,
  input logic             out_ready,
  input logic [WIDTH-1:0] out_data
);

  logic [      1:0] held_q;
  logic [WIDTH-1:0] shadow_q[2];
  logic             push;
  logic             pop;
  logic             slot;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;
  assign slot = 1'(held_q - 2'(pop));

  // Shadow queue of the beats taken and not yet passed on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      shadow_q[0] <= shadow_q[1];
    end
    if (push) begin
      shadow_q[slot] <= in_data;
    end
  end

  // Ready stays low in reset and in the first cycle after it
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |=> !in_ready);

  // No beat is lost: every beat taken is offered, and none is taken without room
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (held_q != 2'd2));
  a_offered :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (held_q != 2'd0));

  // No beat is duplicated or reordered
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (out_data == shadow_q[0]));

  // Full rate: ready whenever a place is free, except just after reset or a hold
  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rst_n && !hold) ##1 (held_q != 2'd2) |-> in_ready);
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hold |=> !in_ready);

endmodule
