// Address register slice of the port guard

module mrs_mem_slice #(
  parameter int unsigned WIDTH = 52
) (
  input logic clk,
  input logic rst_n,
  input logic axi_rst_n,
  input logic hold,

  // From the engine
  input  logic             in_valid,
  output logic             in_ready,
  input  logic [WIDTH-1:0] in_data,

  // To the port
  output logic             out_valid,
  input  logic             out_ready,
  output logic [WIDTH-1:0] out_data,
  output logic             out_load,
  output logic [WIDTH-1:0] load_data
);

  logic             out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic             out_free;
  logic             take;
  logic             move;

  // Take from the engine only while the spare register is empty, so that the
  // engine never sees the port's ready
  assign in_ready = !hold && !skid_valid_q;
  assign take     = in_valid && in_ready && rst_n;
  assign out_free = !out_valid_q || out_ready;
  assign move     = skid_valid_q || take;

  // A request on the port stays there until accepted. Nothing new reaches the
  // port in a block reset, and a request still in the spare register is
  // dropped, as the engine forgets it too.
  assign out_load = out_free && rst_n && move;

  always_ff @(posedge clk) begin
    if (!axi_rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= rst_n && move;
    end
  end

  assign load_data = skid_valid_q ? skid_data_q : in_data;

  always_ff @(posedge clk) begin
    if (out_free) begin
      out_data_q <= load_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!axi_rst_n || !rst_n) begin
      skid_valid_q <= 1'b0;
    end else if (out_free) begin
      skid_valid_q <= 1'b0;
    end else if (take) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!skid_valid_q) begin
      skid_data_q <= in_data;
    end
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

endmodule
