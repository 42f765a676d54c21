// Stream source with random gaps

module mrs_tb_stream_src #(
  parameter int unsigned W = 32
) (
  input  logic         clk,
  output logic         valid,
  output logic [W-1:0] data,
  input  logic         ready
);

  int unsigned     gap_pct = 0;
  longint unsigned accepted = 0;

  initial begin
    valid = 1'b0;
    data  = '0;
  end

  // Count the handshakes that the rising edge takes
  always @(posedge clk) begin
    if (valid && ready) accepted <= accepted + 1;
  end

  // Offer one item from a falling edge and wait until it is taken
  task automatic send(input logic [W-1:0] item);
    longint unsigned taken;
    while ((gap_pct != 0) && (($urandom % 100) < gap_pct)) begin
      valid = 1'b0;
      @(negedge clk);
    end
    taken = accepted;
    valid = 1'b1;
    data  = item;
    do begin
      @(negedge clk);
    end while (accepted == taken);
  endtask

  // Offer an item without waiting for it
  task automatic offer(input logic [W-1:0] item);
    valid = 1'b1;
    data  = item;
  endtask

  task automatic idle();
    valid = 1'b0;
  endtask

endmodule
