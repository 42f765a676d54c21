// DDM rotation pick harness under random detections

module tb_pick_formal;

  import mrs_pkg::*;

  localparam int unsigned DETECTIONS = 20000;

  logic                  clk = 1'b0;
  logic                  reset;
  logic                  start_choice;
  logic [           1:0] rows_choice;
  logic [           1:0] n_ddm_choice;
  logic [DDM_WEAK_W-1:0] weak_choice;
  logic                  power_choice;
  logic [          15:0] power_low;
  logic [          14:0] power_mid;
  logic [           1:0] power_high;
  logic                  narrow;
  int                    detections = 0;
  int                    weak_count = 0;
  int                    boundary = 0;
  int                    resets = 0;
  int                    shown = 0;

  always #5 clk = !clk;

  // Powers cover bits 0 to 32
  pick_formal #(
    .BITS_LOW (16),
    .BITS_MID (15),
    .BITS_HIGH(2),
    .MID_AT   (16),
    .HIGH_AT  (31)
  ) u_harness (
    .clk         (clk),
    .reset       (reset),
    .start_choice(start_choice),
    .rows_choice (rows_choice),
    .n_ddm_choice(n_ddm_choice),
    .weak_choice (weak_choice),
    .power_choice(power_choice),
    .power_low   (power_low),
    .power_mid   (power_mid),
    .power_high  (power_high)
  );

  // Count detections, weak flags and hits of S2 * 256 = w * S1
  always_ff @(posedge clk) begin
    if (u_harness.rst_n && u_harness.done) begin
      detections <= detections + 1;
      weak_count <= weak_count + int'(u_harness.weak_rotation);
      boundary   <= boundary + int'(u_harness.scaled_second == u_harness.scaled_least);
    end
  end

  // Drive random settings and powers. Half the detections use powers of 0 to
  // 3, and two thirds use a factor of 255, 256, 257 or 512, so that ties and
  // the weak boundary come up often.
  task automatic drive();
    reset        = ($urandom_range(2999) == 0);
    start_choice = ($urandom_range(3) == 0);
    if (start_choice && !u_harness.busy_q) begin
      narrow       = $urandom_range(1);
      rows_choice  = 2'($urandom);
      n_ddm_choice = 2'($urandom);
      case ($urandom_range(5))
        0: weak_choice = 16'd255;
        1: weak_choice = 16'd256;
        2: weak_choice = 16'd257;
        3: weak_choice = 16'd512;
        default: weak_choice = 16'($urandom);
      endcase
    end
    power_choice = ($urandom_range(2) != 0);
    power_low    = narrow ? 16'($urandom_range(3)) : 16'($urandom);
    power_mid    = narrow ? '0 : 15'($urandom);
    power_high   = narrow ? '0 : 2'($urandom);
  endtask

  initial begin
    narrow = 1'b0;
    drive();
    while (detections < DETECTIONS) begin
      @(negedge clk);
      drive();
      resets += int'(reset);
      if (detections >= shown + 5000) begin
        shown = detections;
        $display("tb_pick_formal: %0d detections", detections);
      end
    end
    $display("tb_pick_formal: %0d detections, %0d weak, %0d on the boundary, %0d resets",
             detections, weak_count, boundary, resets);
    $display("tb_pick_formal: no assertion failed");
    $finish;
  end

endmodule
