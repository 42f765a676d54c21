// Frame slot and one registered context field

module mrs_dml_frame_field #(
  parameter int unsigned WIDTH = 16
) (
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        start,
  input  logic                        start_slot,
  input  logic [      1:0][WIDTH-1:0] slot_field,
  output logic                        frame_slot,
  output logic [WIDTH-1:0]            field
);

  // Take the slot at the start of the stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_slot <= 1'b0;
    end else if (start) begin
      frame_slot <= start_slot;
    end
  end

  // Register the field of that slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      field <= '0;
    end else begin
      field <= slot_field[frame_slot];
    end
  end

endmodule
