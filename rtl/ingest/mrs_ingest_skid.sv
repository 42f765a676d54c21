// Stream input register slice

module mrs_ingest_skid #(
  parameter int unsigned WIDTH = 1
) (
  input logic clk,
  input logic rst_n,
  input logic hold,

  // Stream port
  input  logic             in_valid,
  output logic             in_ready,
  input  logic [WIDTH-1:0] in_data,

  // Beat under judgement
  output logic             out_valid,
  input  logic             out_ready,
  output logic [WIDTH-1:0] out_data
);

  logic             ready_q;
  logic             head_valid_q;
  logic [WIDTH-1:0] head_data_q;
  logic             spare_valid_q;
  logic [WIDTH-1:0] spare_data_q;
  logic             take;
  logic             head_free;
  logic             spare_next;

  assign take       = in_valid && ready_q;
  assign head_free  = !head_valid_q || out_ready;
  assign spare_next = !head_free && (spare_valid_q || take);

  // Keep ready in a register of its own, low through reset and the cycle after
  // it, low in the cycle after a hold, and otherwise high while the spare entry
  // is empty
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q       <= 1'b0;
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      ready_q       <= !spare_next && !hold;
      head_valid_q  <= !head_free || spare_valid_q || take;
      spare_valid_q <= spare_next;
    end
  end

  // Refill the head from the spare first, so that beats keep their order
  always_ff @(posedge clk) begin
    if (head_free) begin
      head_data_q <= spare_valid_q ? spare_data_q : in_data;
    end
    if (!spare_valid_q) begin
      spare_data_q <= in_data;
    end
  end

  assign in_ready  = ready_q;
  assign out_valid = head_valid_q;
  assign out_data  = head_data_q;

endmodule
