// Record interrupt coalescing

module mrs_pcw_coal (
  input  logic        clk,
  input  logic        rst_n,
  input  logic [15:0] coal_count,
  input  logic [23:0] coal_timeout,
  input  logic        record_response,
  input  logic        summary_response,
  output logic        records_irq
);

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned TIMER_W = 24;

  logic [COUNT_W-1:0] pending_q;
  logic [TIMER_W-1:0] timer_q;
  logic               records_irq_q;

  logic [  COUNT_W:0] pending_next;
  logic [  COUNT_W:0] threshold;
  logic               count_hit;
  logic               time_hit;
  logic               fire;

  // A count of zero acts as one, a timeout of zero never fires
  assign pending_next = {1'b0, pending_q} + (COUNT_W + 1)'(record_response);
  assign threshold    = (coal_count == '0) ? (COUNT_W + 1)'(1) : {1'b0, coal_count};
  assign count_hit    = (pending_next != '0) && (pending_next >= threshold);
  assign time_hit     = (pending_q != '0) && (coal_timeout != '0) && (timer_q >= coal_timeout);
  assign fire         = count_hit || time_hit;

  // Records answered and not yet covered, and the age of the oldest
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q     <= '0;
      timer_q       <= '0;
      records_irq_q <= 1'b0;
    end else begin
      records_irq_q <= fire;
      if (fire || summary_response) begin
        pending_q <= '0;
        timer_q   <= '0;
      end else begin
        pending_q <= pending_next[COUNT_W-1:0];
        if (pending_q == '0) begin
          timer_q <= TIMER_W'(record_response);
        end else if (timer_q != '1) begin
          timer_q <= timer_q + 1'b1;
        end
      end
    end
  end

  assign records_irq = records_irq_q;

endmodule
