// Population count of 32 bits

module mrs_cfar_popcount #(
  localparam int unsigned N = 32,
  localparam int unsigned COUNT_W = 6,
  localparam int unsigned GROUP = 8,
  localparam int unsigned GROUPS = N / GROUP,
  localparam int unsigned GROUP_COUNT_W = 4
) (
  input  logic [      N-1:0] bits,
  output logic [COUNT_W-1:0] count
);

  logic [GROUP_COUNT_W-1:0] group_count[GROUPS];

  // Count each byte, then add the bytes as a tree
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_count[g] = '0;
      for (int i = 0; i < GROUP; i++) begin
        group_count[g] = group_count[g] + GROUP_COUNT_W'(bits[g*GROUP+i]);
      end
    end
  end

  assign count = (COUNT_W'(group_count[0]) + COUNT_W'(group_count[1]))
               + (COUNT_W'(group_count[2]) + COUNT_W'(group_count[3]));

endmodule
