// Ingest input ownership harness under random stimulus

module tb_own_formal;

  import mrs_pkg::*;

  localparam int unsigned GEN_FRAMES = 400;
  localparam int unsigned CYCLE_LIMIT = 2000000;
  localparam int unsigned RESET_ONE_IN = 30000;

  logic                   clk = 1'b0;
  logic                   reset;
  logic                   s_axis_tvalid;
  logic [AXIS_DATA_W-1:0] s_axis_tdata;
  logic [AXIS_USER_W-1:0] s_axis_tuser;
  logic                   s_axis_tlast;
  logic                   configure_choice;
  logic                   selftest_choice;
  logic                   grant_choice;
  logic [  FRAME_W-1:0]   frame_choice;
  logic [          3:0]   tx_choice;
  logic [          7:0]   loop_choice;
  logic [          7:0]   beats_choice;
  logic                   tone_add_choice;
  logic                   job_ready_choice;
  logic                   release_choice;
  logic                   release_half_choice;
  logic                   smp_ready_choice;
  mrs_tone_pair_t         sum_choice;
  int                     cycles = 0;
  int                     gen_frames = 0;
  int                     stream_frames = 0;
  int                     held_beats = 0;
  int                     overtaken = 0;
  int                     resets = 0;
  int                     shown = 0;
  int                     stream_percent = 50;
  mrs_tuser_t             user;

  always #5 clk = !clk;

  own_formal u_harness (.*);

  // Count generated frames, stream admissions, held beats and overtaken frame starts
  always_ff @(posedge clk) begin
    if (u_harness.rst_n) begin
      gen_frames    <= gen_frames + int'(u_harness.frame_end);
      stream_frames <= stream_frames + int'(u_harness.acq.grant && !u_harness.acq.req_generated);
      held_beats    <= held_beats + int'(u_harness.owner_q && s_axis_tvalid);
      overtaken     <= overtaken + int'(u_harness.gen_grant && u_harness.u_ingest.u_rx.waiting);
    end
  end

  // Drive a stream of short runs with frame starts now and then, sparse grants
  // and self-test requests, and a geometry drawn at each admission
  task automatic drive();
    reset            = ($urandom_range(RESET_ONE_IN - 1) == 0);
    configure_choice = ($urandom_range(99) == 0);
    selftest_choice  = ($urandom_range(299) == 0);
    grant_choice     = ($urandom_range(3) == 0);
    frame_choice     = FRAME_W'($urandom);
    tx_choice        = 4'($urandom_range(3));
    loop_choice      = 8'($urandom_range(3));
    beats_choice     = 8'($urandom_range(3));
    tone_add_choice  = 1'($urandom);
    job_ready_choice    = 1'($urandom);
    release_choice      = 1'($urandom);
    release_half_choice = 1'($urandom);
    smp_ready_choice    = ($urandom_range(3) != 0);
    sum_choice       = mrs_tone_pair_t'({$urandom, $urandom, $urandom});
    if ($urandom_range(999) == 0) begin
      stream_percent = $urandom_range(1) ? 95 : 10;
    end
    user             = mrs_tuser_t'($urandom);
    user.frame_start = ($urandom_range(15) == 0);
    user.loop        = LOOP_W'($urandom_range(1));
    user.tx          = TX_W'($urandom_range(1));
    s_axis_tvalid    = ($urandom_range(99) < stream_percent);
    s_axis_tdata     = {$urandom, $urandom};
    s_axis_tuser     = AXIS_USER_W'(user);
    s_axis_tlast     = 1'($urandom);
  endtask

  initial begin
    drive();
    reset = 1'b1;
    while (gen_frames < GEN_FRAMES) begin
      @(negedge clk);
      drive();
      cycles++;
      resets += int'(reset);
      if (cycles >= CYCLE_LIMIT) begin
        $fatal(1, "tb_own_formal: %0d generated frames after %0d cycles", gen_frames, cycles);
      end
      if (gen_frames >= shown + 50) begin
        shown = gen_frames;
        $display("tb_own_formal: %0d generated frames, %0d stream admissions", gen_frames,
                 stream_frames);
      end
    end
    if (held_beats == 0 || overtaken == 0 || stream_frames == 0) begin
      $fatal(1, "tb_own_formal: %0d held beats, %0d overtaken frame starts, %0d stream admissions",
             held_beats, overtaken, stream_frames);
    end
    $display("tb_own_formal: %0d cycles, %0d generated frames, %0d stream admissions, %0d resets",
             cycles, gen_frames, stream_frames, resets);
    $display("tb_own_formal: %0d beats held back, %0d waiting frame starts overtaken", held_beats,
             overtaken);
    $display("tb_own_formal: no assertion failed");
    $finish;
  end

endmodule
