// Velocity disambiguation steps of the control unit

  typedef struct {
    bit          enable;
    int          k;
    logic [15:0] rho_even;
    logic [15:0] rho_odd;
    logic [15:0] mu_even;
    logic [15:0] mu_odd;
    logic [15:0] cand;
    logic [15:0] gain;
    logic [15:0] weak_margin;
  } vel_set_t;

  int cov_vel_refused = 0;
  int cov_vel_accepted = 0;
  int cov_doppler_after_detect = 0;

  // Random set with rho inside the limits
  function automatic vel_set_t random_vel_set(input bit enable, input int k);
    vel_set_t set;
    set.enable      = enable;
    set.k           = k;
    set.rho_even    = 16'($urandom_range(VEL_RHO_MAX_EXP, VEL_RHO_MIN_EXP));
    set.rho_odd     = 16'($urandom_range(VEL_RHO_MAX_EXP, VEL_RHO_MIN_EXP));
    set.mu_even     = 16'($urandom);
    set.mu_odd      = 16'($urandom);
    set.cand        = 16'($urandom);
    set.gain        = 16'($urandom);
    set.weak_margin = 16'($urandom);
    return set;
  endfunction

  function automatic logic [31:0] vel_control(input vel_set_t set);
    return 32'(set.enable) | (32'(set.k & 'hF) << VEL_K_LSB);
  endfunction

  function automatic string vel_text(input bit enable, input int k, input logic [15:0] rho_even,
                                     input logic [15:0] rho_odd, input logic [15:0] mu_even,
                                     input logic [15:0] mu_odd, input logic [15:0] cand,
                                     input logic [15:0] gain, input logic [15:0] weak_margin);
    return $sformatf(
        "ENABLE %0b K %0d RHO 0x%04h 0x%04h MU 0x%04h 0x%04h CAND 0x%04h GAIN 0x%04h WEAK 0x%04h",
        enable, k, rho_even, rho_odd, mu_even, mu_odd, cand, gain, weak_margin);
  endfunction

  function automatic string vel_set_text(input vel_set_t set);
    return vel_text(set.enable, set.k, set.rho_even, set.rho_odd, set.mu_even, set.mu_odd,
                    set.cand, set.gain, set.weak_margin);
  endfunction

  function automatic string vel_cfg_text(input mrs_cfg_t c);
    return vel_text(c.vel, c.vel_k, c.vel_rho_even, c.vel_rho_odd, c.vel_mu_even, c.vel_mu_odd,
                    c.vel_cand, c.vel_gain, c.vel_weak);
  endfunction

  function automatic bit vel_matches(input mrs_cfg_t c, input vel_set_t set);
    return c.vel === set.enable && c.vel_k === VEL_K_W'(set.k) && c.vel_rho_even === set.rho_even &&
           c.vel_rho_odd === set.rho_odd && c.vel_mu_even === set.mu_even &&
           c.vel_mu_odd === set.mu_odd && c.vel_cand === set.cand && c.vel_gain === set.gain &&
           c.vel_weak === set.weak_margin;
  endfunction

  task automatic write_vel_set(input vel_set_t set, input int expect_err = 0);
    apb_write(A_VEL_CTRL, vel_control(set), 4'hF, expect_err);
    apb_write(A_VEL_RHO_EVEN, 32'(set.rho_even), 4'hF, expect_err);
    apb_write(A_VEL_RHO_ODD, 32'(set.rho_odd), 4'hF, expect_err);
    apb_write(A_VEL_MU_EVEN, 32'(set.mu_even), 4'hF, expect_err);
    apb_write(A_VEL_MU_ODD, 32'(set.mu_odd), 4'hF, expect_err);
    apb_write(A_VEL_CAND, 32'(set.cand), 4'hF, expect_err);
    apb_write(A_VEL_GAIN, 32'(set.gain), 4'hF, expect_err);
    apb_write(A_VEL_WEAK, 32'(set.weak_margin), 4'hF, expect_err);
  endtask

  task automatic expect_vel_pending(input vel_set_t set);
    apb_expect(A_VEL_CTRL, vel_control(set));
    apb_expect(A_VEL_RHO_EVEN, 32'(set.rho_even));
    apb_expect(A_VEL_RHO_ODD, 32'(set.rho_odd));
    apb_expect(A_VEL_MU_EVEN, 32'(set.mu_even));
    apb_expect(A_VEL_MU_ODD, 32'(set.mu_odd));
    apb_expect(A_VEL_CAND, 32'(set.cand));
    apb_expect(A_VEL_GAIN, 32'(set.gain));
    apb_expect(A_VEL_WEAK, 32'(set.weak_margin));
  endtask

  // Check the set that frame n took at its admission
  task automatic expect_vel_context(input int n, input vel_set_t set);
    if (!vel_matches(f_ctx[n], set)) begin
      fail($sformatf("frame %0d context %s, expected %s", n, vel_cfg_text(f_ctx[n]),
                     vel_set_text(set)));
    end
  endtask

  // Check a slot context as the units read it now
  task automatic expect_vel_slot(input int slot, input vel_set_t set, input string when);
    if (!vel_matches(cfg.ctx[slot], set)) begin
      fail($sformatf("cfg.ctx[%0d] %s: %s, expected %s", slot, when, vel_cfg_text(cfg.ctx[slot]),
                     vel_set_text(set)));
    end
  endtask

  // Commit and expect the given answer. An accepted set is taken by one frame
  // and checked in its context, and a refused one must leave the next frame
  // with the set of the frame before.
  task automatic commit_vel(input vel_set_t set, input bit ok, input string what);
    apb_write(A_CTRL, 32'h1, 4'hF, ok ? 0 : 1);
    expect_armed(ok, $sformatf("after a commit of %s", what));
    run_frames(1, 0);
    if (ok) begin
      cov_vel_accepted++;
      expect_vel_context(m_frames - 1, set);
    end else begin
      cov_vel_refused++;
      if (!same_set(f_ctx[m_frames-1], f_ctx[m_frames-2]))
        fail($sformatf("a refused commit of %s changed the next frame's set", what));
    end
  endtask

  task automatic step_vel_reset_values();
    logic [15:0] unmapped[4] = '{16'h1BC, 16'h1E0, 16'h1FC, 16'h1AC};
    $display("-- velocity disambiguation registers after reset");
    apb_expect(A_VEL_CTRL, 32'h0000_0F00);
    apb_expect(A_VEL_RHO_EVEN, 32'h0000_4000);
    apb_expect(A_VEL_RHO_ODD, 32'h0000_4000);
    apb_expect(A_VEL_MU_EVEN, 32'h0);
    apb_expect(A_VEL_MU_ODD, 32'h0);
    apb_expect(A_VEL_CAND, 32'h0000_1000);
    apb_expect(A_VEL_GAIN, 32'h0);
    apb_expect(A_VEL_WEAK, 32'h0000_0100);

    // Check the gap below the block and the word above it
    foreach (unmapped[i]) begin
      logic [31:0] rdata;
      apb_read(unmapped[i], rdata, 1);
      apb_write(unmapped[i], 32'hFFFF_FFFF, 4'hF, 1);
    end
  endtask

  // Check the fields, the byte strobes and the armed rule
  task automatic step_vel_registers();
    logic [15:0] words[7] = '{
      A_VEL_RHO_EVEN,
      A_VEL_RHO_ODD,
      A_VEL_MU_EVEN,
      A_VEL_MU_ODD,
      A_VEL_CAND,
      A_VEL_GAIN,
      A_VEL_WEAK
    };
    vel_set_t set;
    $display("-- velocity disambiguation registers: fields and byte strobes");
    disarm();
    wait_idle(5000);

    // Check ENABLE in byte 0 and K in byte 1, the other bits read zero
    apb_write(A_VEL_CTRL, 32'h0, 4'hF, 0);
    apb_expect(A_VEL_CTRL, 32'h0);
    apb_write(A_VEL_CTRL, 32'hFFFF_FFFF, 4'h1, 0);
    apb_expect(A_VEL_CTRL, 32'h001);
    apb_write(A_VEL_CTRL, 32'hFFFF_FFFF, 4'h2, 0);
    apb_expect(A_VEL_CTRL, 32'hF01);
    apb_write(A_VEL_CTRL, 32'hFFFF_FFFF, 4'hC, 0);
    apb_expect(A_VEL_CTRL, 32'hF01);
    apb_write(A_VEL_CTRL, 32'h0000_03FE, 4'hF, 0);
    apb_expect(A_VEL_CTRL, 32'h300);
    apb_write(A_VEL_CTRL, 32'hFFFF_F0FF, 4'h3, 0);
    apb_expect(A_VEL_CTRL, 32'h001);
    apb_write(A_VEL_CTRL, 32'h0000_0500, 4'h0, 0);
    apb_expect(A_VEL_CTRL, 32'h001);
    apb_write(A_VEL_CTRL, VEL_CTRL_RESET_EXP, 4'hF, 0);

    // Check the 16-bit words in bytes 0 and 1
    foreach (words[i]) begin
      apb_write(words[i], 32'hFFFF_FFFF, 4'hF, 0);
      apb_expect(words[i], 32'hFFFF);
      apb_write(words[i], 32'h1234_5678, 4'h1, 0);
      apb_expect(words[i], 32'hFF78);
      apb_write(words[i], 32'h1234_5678, 4'h2, 0);
      apb_expect(words[i], 32'h5678);
      apb_write(words[i], 32'hFFFF_FFFF, 4'hC, 0);
      apb_expect(words[i], 32'h5678);
      apb_write(words[i], 32'h0000_0000, 4'hF, 0);
      apb_expect(words[i], 32'h0);
    end

    $display("-- velocity disambiguation registers refused while armed");
    write_geometry(4, 4, 8, 8);
    apb_write(A_MIMO_MODE, 32'h0, 4'hF, 0);
    set = random_vel_set(1, 7);
    write_vel_set(set);
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    expect_armed(1, "after a commit with velocity disambiguation on");
    apb_write(A_VEL_CTRL, 32'h0F00, 4'hF, 1);
    apb_write(A_VEL_CTRL, 32'h0, 4'h0, 1);
    apb_write(A_VEL_CTRL, 32'h0500, 4'h2, 1);
    foreach (words[i]) begin
      apb_write(words[i], 32'h0000_1357, 4'hF, 1);
      apb_write(words[i], 32'h0, 4'h2, 1);
    end
    expect_vel_pending(set);
    run_frames(1, 0);
    expect_armed(0, "after the admission");
    expect_vel_context(m_frames - 1, set);
    apb_write(A_VEL_WEAK, 32'h0321, 4'hF, 0);
    apb_expect(A_VEL_WEAK, 32'h0321);
    wait_idle(5000);
  endtask

  // Commit checks and their boundaries, with the feature on and off
  task automatic step_vel_commit_check();
    logic [15:0] rho_values[6] = '{16'h1FFF, 16'h2000, 16'h7FFF, 16'h8000, 16'h0000, 16'hFFFF};
    vel_set_t set;
    int accepted_before;
    int refused_before;
    $display("-- commit check of every VEL_CTRL.K with ENABLE 0 and 1");
    disarm();
    wait_idle(5000);
    write_geometry(4, 4, 8, 8);
    apb_write(A_MIMO_MODE, 32'h0, 4'hF, 0);
    accepted_before = cov_vel_accepted;
    refused_before = cov_vel_refused;
    for (int enable = 0; enable < 2; enable++) begin
      for (int k = 0; k <= VEL_K_MAX; k++) begin
        set = random_vel_set(1'(enable), k);
        write_vel_set(set);
        commit_vel(set, !enable || k >= 1, $sformatf("ENABLE %0d K %0d", enable, k));
      end
    end
    wait_idle(10000);
    if (cov_vel_accepted - accepted_before != 16 + 15 || cov_vel_refused - refused_before != 1)
      fail("K commit counts differ from the limits");

    $display("-- commit check of each rho at its limits, for each parity");
    accepted_before = cov_vel_accepted;
    refused_before = cov_vel_refused;
    for (int enable = 0; enable < 2; enable++) begin
      for (int parity = 0; parity < 2; parity++) begin
        foreach (rho_values[i]) begin
          bit inside_limits = rho_values[i] >= VEL_RHO_MIN_EXP && rho_values[i] <= VEL_RHO_MAX_EXP;
          set = random_vel_set(1'(enable), $urandom_range(VEL_K_MAX, 1));
          if (parity == 0) set.rho_even = rho_values[i];
          else set.rho_odd = rho_values[i];
          write_vel_set(set);
          commit_vel(set, !enable || inside_limits,
                     $sformatf("ENABLE %0d %s rho 0x%04h", enable, parity ? "odd" : "even",
                               rho_values[i]));
        end
      end
    end
    wait_idle(10000);
    if (cov_vel_accepted - accepted_before != 12 + 4 || cov_vel_refused - refused_before != 8)
      fail("rho commit counts differ from the limits");

    $display("-- velocity disambiguation with DDM");
    write_geometry(6, 4, 8, 8);
    apb_write(A_MIMO_MODE, 32'h1, 4'hF, 0);
    apb_write(A_N_DDM, 32'h3, 4'hF, 0);
    set = random_vel_set(1, 4);
    write_vel_set(set);
    commit_vel(set, 0, "ENABLE 1 in DDM");
    set = random_vel_set(0, 4);
    write_vel_set(set);
    commit_vel(set, 1, "ENABLE 0 in DDM");
    expect_ddm_context(m_frames - 1, 1, 6, 3, reg_value(A_DDM_WEAK) [15:0]);

    // Take every bad value at once with the feature off
    set = random_vel_set(0, 0);
    set.rho_even = 16'h8000;
    set.rho_odd = 16'h1FFF;
    write_vel_set(set);
    commit_vel(set, 1, "ENABLE 0 in DDM with K 0 and both rho outside");
    set.enable = 1;
    write_vel_set(set);
    commit_vel(set, 0, "ENABLE 1 in DDM with K 0 and both rho outside");

    // Refuse a good velocity set with bad geometry, and a bad one with good geometry
    apb_write(A_MIMO_MODE, 32'h0, 4'hF, 0);
    write_geometry(0, 4, 8, 8);
    set = random_vel_set(1, 15);
    write_vel_set(set);
    commit_vel(set, 0, "ENABLE 1 with N_TX 0");
    write_geometry(4, 4, 8, 8);
    set = random_vel_set(1, 1);
    write_vel_set(set);
    commit_vel(set, 1, "ENABLE 1 K 1 in TDM");
    wait_idle(5000);
  endtask

  // Frames with different sets in flight, and commits in an admission cycle
  task automatic step_vel_contexts();
    int       first;
    vel_set_t set_a = random_vel_set(1, 15);
    vel_set_t set_b = random_vel_set(0, 3);
    vel_set_t set_c = random_vel_set(1, 1);
    vel_set_t set_d = random_vel_set(1, 9);
    $display("-- velocity disambiguation contexts of two frames in flight");
    disarm();
    wait_idle(10000);
    write_geometry(4, 4, 8, 8);
    apb_write(A_MIMO_MODE, 32'h0, 4'hF, 0);
    write_vel_set(set_a);
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    first = m_frames;
    stage_delay_min = '{0, 0, 300};
    stage_delay_max = '{30, 10, 400};
    run_frames(1, 0);

    // Arm B while frame first runs, and check both slots once the next frame holds its own
    write_vel_set(set_b);
    expect_vel_slot(first % 2, set_a, "after the admission of its frame");
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    run_frames(1, 0);
    @(negedge clk);
    #3;
    if (!in_flight(first) || !in_flight(first + 1))
      fail("the two frames were not in flight together");
    expect_vel_slot(first % 2, set_a, "with two frames in flight");
    expect_vel_slot((first + 1) % 2, set_b, "with two frames in flight");

    // Arm C for the frame that waits for the slot of frame first
    write_vel_set(set_c);
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    run_frames(1, 0);
    @(negedge clk);
    #3;
    expect_vel_slot((first + 1) % 2, set_b, "next to a frame with another set");
    expect_vel_slot((first + 2) % 2, set_c, "next to a frame with another set");
    expect_vel_context(first, set_a);
    expect_vel_context(first + 1, set_b);
    expect_vel_context(first + 2, set_c);
    wait_idle(10000);
    stage_delay_min = '{0, 0, 0};
    stage_delay_max = '{30, 10, 60};

    $display("-- active velocity disambiguation set kept without a commit");
    run_frames(2, 0);
    wait_idle(5000);
    expect_vel_context(m_frames - 2, set_c);
    expect_vel_context(m_frames - 1, set_c);
    expect_vel_slot(0, set_c, "after frames without a commit");
    expect_vel_slot(1, set_c, "after frames without a commit");

    $display("-- velocity disambiguation commit in the admission cycle goes to the next frame");
    write_vel_set(set_d);
    admit_during_write(A_CTRL, 32'h1, 0);
    expect_armed(1, "after a commit in the admission cycle");
    expect_vel_context(m_frames - 1, set_c);
    expect_vel_pending(set_d);
    wait_idle(5000);
    run_frames(1, 0);
    wait_idle(5000);
    expect_vel_context(m_frames - 1, set_d);

    $display("-- velocity disambiguation write in the admission cycle while armed");
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    admit_during_write(A_VEL_RHO_ODD, 32'h5555, 1);
    wait_idle(5000);
    apb_expect(A_VEL_RHO_ODD, 32'(set_d.rho_odd));
    expect_vel_context(m_frames - 1, set_d);
    apb_write(A_VEL_CTRL, VEL_CTRL_RESET_EXP, 4'hF, 0);
  endtask

  // The detection stage of a frame with the feature on runs two more passes
  // and so can take much longer than Doppler. Doppler of the next frame writes
  // the NCI map, so it must wait for the detection done whatever its time.
  task automatic step_vel_long_detection();
    int first;
    $display("-- long detection stages hold the next Doppler stage");
    disarm();
    wait_idle(10000);
    write_geometry(4, 4, 8, 8);
    write_vel_set(random_vel_set(1, 15));
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    first = m_frames;
    ingest_gap_max = 2;
    acq_delay_max = 10;
    stage_delay_min = '{0, 200, 0};
    stage_delay_max = '{20, 900, 40};
    run_frames(10, 0);
    wait_idle(30000);
    for (int n = first + 1; n < m_frames; n++) begin
      if (f_start[DOPPLER][n] <= f_done[DETECT][n-1])
        fail($sformatf("Doppler of frame %0d started before detection of frame %0d was done", n,
                       n - 1));

      // Count the frames whose Doppler stage was otherwise free to start
      if (f_acq[n] < f_done[DETECT][n-1] && f_done[DOPPLER][n-1] < f_done[DETECT][n-1] &&
          (n < 2 || f_done[ANGLE][n-2] < f_done[DETECT][n-1]))
        cov_doppler_after_detect++;
    end
    $display("   %0d Doppler starts held by a detection stage alone", cov_doppler_after_detect);
    if (cov_doppler_after_detect == 0) fail("no Doppler start waited for detection alone");
    ingest_gap_max = 20;
    acq_delay_max = 40;
    stage_delay_min = '{0, 0, 0};
    stage_delay_max = '{30, 10, 60};
    apb_write(A_VEL_CTRL, VEL_CTRL_RESET_EXP, 4'hF, 0);
  endtask
