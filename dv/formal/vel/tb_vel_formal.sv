// Velocity disambiguation harness under random frames

module tb_vel_formal;

  import mrs_pkg::*;

  localparam int unsigned FRAMES = 400;
  localparam int unsigned RESET_ONE_IN = 20000;

  logic                       clk = 1'b0;
  logic                       reset;
  logic                       start_choice;
  logic                       next_choice;
  logic         [FRAME_W-1:0] frame_choice;
  logic                       slot_choice;
  logic                       aborted_choice;
  logic                       enable_choice;
  logic         [VEL_K_W-1:0] k_choice;
  logic                       tall_choice;
  logic         [FRAME_W-1:0] number_choice;
  logic                       generated_choice;
  logic                       tone_choice;
  logic         [RANGE_W-1:0] tone_range_choice;
  logic       [DOPPLER_W-1:0] tone_doppler_choice;
  logic signed [VEL_KS_W-1:0] tone_k_choice;
  logic                       req_choice;
  mrs_vel_req_t               req_data_choice;
  logic                       end_choice;
  logic         [  NCI_W-1:0] value_choice;
  logic        [mrs_vel_pkg::GROUPS-1:0][mrs_vel_pkg::KEPT_WORD_W-1:0] group_word_choice = '0;
  logic                                                 [2*NCI_W-1:0] lines_word_choice = '0;
  logic signed             [mrs_vel_pkg::RHO_S_W+DOPPLER_FULL_W-1:0] rho_product_choice = '0;
  logic signed                          [VEL_MU_W+DOPPLER_FULL_W-1:0] mu_product_choice = '0;
  int                         frames = 0;
  int                         passes = 0;
  int                         usable = 0;
  int                         requests = 0;
  int                         results = 0;
  int                         resets = 0;
  int                         shown = 0;
  int                         req_percent = 100;

  always #5 clk = !clk;

  vel_formal u_harness (
    .clk            (clk),
    .reset          (reset),
    .start_choice   (start_choice),
    .next_choice    (next_choice),
    .frame_choice   (frame_choice),
    .slot_choice    (slot_choice),
    .aborted_choice (aborted_choice),
    .enable_choice  (enable_choice),
    .k_choice       (k_choice),
    .tall_choice    (tall_choice),
    .number_choice  (number_choice),
    .generated_choice(generated_choice),
    .tone_choice    (tone_choice),
    .tone_range_choice(tone_range_choice),
    .tone_doppler_choice(tone_doppler_choice),
    .tone_k_choice  (tone_k_choice),
    .req_choice     (req_choice),
    .req_data_choice(req_data_choice),
    .end_choice     (end_choice),
    .value_choice   (value_choice),

    // Stand-in inputs stay low, as this run uses the real RAMs and multipliers
    .group_word_choice (group_word_choice),
    .lines_word_choice (lines_word_choice),
    .rho_product_choice(rho_product_choice),
    .mu_product_choice (mu_product_choice)
  );

  // Count frames, passes, requests and results
  always_ff @(posedge clk) begin
    if (u_harness.rst_n) begin
      frames   <= frames + int'(u_harness.start);
      passes   <= passes + int'(u_harness.vel.dilate_done);
      usable   <= usable + int'(u_harness.start && u_harness.ref_usable);
      requests <= requests + int'(u_harness.accept);
      results  <= results + int'(u_harness.vel.res_valid);
    end
  end

  // Drive random frames: mostly the next number with the feature on, some
  // aborted, off or out of sequence, and lists sent back to back or sparse
  task automatic drive();
    reset          = ($urandom_range(RESET_ONE_IN - 1) == 0);
    start_choice   = ($urandom_range(9) == 0);
    next_choice    = ($urandom_range(9) != 0);
    frame_choice   = FRAME_W'($urandom);
    slot_choice    = 1'($urandom);
    aborted_choice = ($urandom_range(9) == 0);
    enable_choice  = ($urandom_range(5) != 0);
    k_choice       = ($urandom_range(2) == 0) ? VEL_K_W'(15) : VEL_K_W'($urandom);
    tall_choice    = 1'($urandom);
    number_choice  = FRAME_W'($urandom);
    generated_choice = ($urandom_range(7) == 0);
    tone_choice    = ($urandom_range(3) == 0);
    tone_range_choice = RANGE_W'($urandom_range(3));
    tone_doppler_choice = DOPPLER_W'($urandom_range(3));
    tone_k_choice  = VEL_KS_W'($urandom);
    if (u_harness.start) begin
      req_percent = ($urandom_range(1) == 0) ? 97 : 20;
    end
    req_choice      = ($urandom_range(99) < req_percent);
    req_data_choice = mrs_vel_req_t'({$urandom, $urandom});
    if ($urandom_range(1) == 0) begin
      req_data_choice.range   = RANGE_W'($urandom_range(3));
      req_data_choice.doppler = DOPPLER_W'($urandom_range(3));
    end
    end_choice      = ($urandom_range(19) == 0);
    value_choice    = NCI_W'($urandom);
  endtask

  initial begin
    drive();
    while (passes < FRAMES) begin
      @(negedge clk);
      drive();
      resets += int'(reset);
      if (passes >= shown + 50) begin
        shown = passes;
        $display("tb_vel_formal: %0d dilation passes, %0d requests", passes, requests);
      end
    end
    if (usable == 0 || usable == frames) begin
      $fatal(1, "tb_vel_formal: %0d of %0d frames with a usable map", usable, frames);
    end
    $display("tb_vel_formal: %0d frames, %0d with a usable map, %0d passes, %0d resets", frames,
             usable, passes, resets);
    $display("tb_vel_formal: %0d requests, %0d results", requests, results);
    $display("tb_vel_formal: no assertion failed");
    $finish;
  end

endmodule
