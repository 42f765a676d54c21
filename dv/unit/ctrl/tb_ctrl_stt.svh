// Injected-tone self-test steps of the control unit

  typedef struct {
    bit          add;
    int          noise;
    logic [23:0] alpha;
    logic [23:0] beta;
    logic [31:0] seed;
    bit          cell_enable;
    int          range;
    int          doppler;
    int          k;
    logic [7:0]  az;
    logic [7:0]  tol;
    logic [8:0]  snr;
    logic [2:0]  sig_enable;
    logic [31:0] sig_expected[3];
  } tone_set_t;

  int cov_tone_refused = 0;
  int cov_tone_accepted = 0;

  localparam logic [15:0] TONE_WORDS[10] = '{
    A_TONE_CTRL,
    A_TONE_ALPHA,
    A_TONE_BETA,
    A_TONE_SEED,
    A_CHECK_CELL,
    A_CHECK_ANGLE,
    A_SIG_CTRL,
    A_SIG_RC_EXPECT,
    A_SIG_DC_EXPECT,
    A_SIG_REC_EXPECT
  };

  // Random set that passes the commit check for frames of nrange range bins
  function automatic tone_set_t random_tone_set(input int nrange);
    tone_set_t set;
    set.add        = 1'($urandom);
    set.noise      = $urandom_range(TONE_NOISE_MAX_EXP, 0);
    set.alpha      = 24'($urandom);
    set.beta       = 24'($urandom);
    set.seed       = $urandom;
    set.cell_enable       = 1'($urandom);
    set.range      = $urandom_range(nrange - 1, 0);
    set.doppler    = $urandom_range(127, 0);
    set.k          = $urandom_range(30, 0) - 15;
    set.az         = 8'($urandom);
    set.tol        = 8'($urandom);
    set.snr        = 9'($urandom);
    set.sig_enable = 3'($urandom);
    foreach (set.sig_expected[i]) set.sig_expected[i] = $urandom;
    return set;
  endfunction

  // Register words of a set, in the order of TONE_WORDS
  function automatic logic [31:0] tone_word(input tone_set_t set, input int index);
    case (index)
      0: return 32'(set.add) | (32'(set.noise & 'h1F) << TONE_NOISE_LSB);
      1: return 32'(set.alpha);
      2: return 32'(set.beta);
      3: return set.seed;
      4:
      return (32'(set.range & 'hFF) << CELL_RANGE_LSB) |
          (32'(set.doppler & 'h7F) << CELL_DOPPLER_LSB) | (32'(set.k & 'h1F) << CELL_K_LSB) |
          (32'(set.cell_enable) << CELL_ENABLE_BIT);
      5: return 32'(set.az) | (32'(set.tol) << ANGLE_TOL_LSB) | (32'(set.snr) << ANGLE_SNR_LSB);
      6: return 32'(set.sig_enable);
      default: return set.sig_expected[index-7];
    endcase
  endfunction

  function automatic string tone_text(input tone_set_t set);
    return $sformatf(
        "ADD %0b NOISE %0d ALPHA 0x%06h BETA 0x%06h SEED 0x%08h CELL %0b R %0d D %0d K %0d AZ %0d TOL %0d SNR %0d SIG %03b 0x%08h 0x%08h 0x%08h",
        set.add, set.noise, set.alpha, set.beta, set.seed, set.cell_enable, set.range, set.doppler,
        set.k, set.az, set.tol, set.snr, set.sig_enable, set.sig_expected[0], set.sig_expected[1],
        set.sig_expected[2]);
  endfunction

  function automatic string tone_cfg_text(input mrs_cfg_t c);
    return $sformatf(
        "ADD %0b NOISE %0d ALPHA 0x%06h BETA 0x%06h SEED 0x%08h CELL %0b R %0d D %0d K %0d AZ %0d TOL %0d SNR %0d SIG %03b 0x%08h 0x%08h 0x%08h",
        c.tone_add, c.tone_noise, c.tone_alpha, c.tone_beta, c.tone_seed, c.check_cell,
        c.check_range, c.check_doppler, c.check_k, c.check_az, c.check_az_tol, c.check_snr,
        c.sig_enable, c.sig_expected[0], c.sig_expected[1], c.sig_expected[2]);
  endfunction

  function automatic bit tone_matches(input mrs_cfg_t c, input tone_set_t set);
    return c.tone_add === set.add && c.tone_noise === 5'(set.noise) && c.tone_alpha === set.alpha &&
           c.tone_beta === set.beta && c.tone_seed === set.seed &&
           c.check_cell === set.cell_enable &&
           c.check_range === 8'(set.range) && c.check_doppler === 7'(set.doppler) &&
           c.check_k === 5'(set.k) && c.check_az === set.az && c.check_az_tol === set.tol &&
           c.check_snr === set.snr && c.sig_enable === set.sig_enable &&
           c.sig_expected[0] === set.sig_expected[0] && c.sig_expected[1] === set.sig_expected[1] &&
           c.sig_expected[2] === set.sig_expected[2];
  endfunction

  task automatic write_tone_set(input tone_set_t set, input int expect_err = 0);
    foreach (TONE_WORDS[i]) apb_write(TONE_WORDS[i], tone_word(set, i), 4'hF, expect_err);
  endtask

  task automatic expect_tone_pending(input tone_set_t set);
    foreach (TONE_WORDS[i]) apb_expect(TONE_WORDS[i], tone_word(set, i));
  endtask

  // Check the set, the generated flag and the stream count that frame n took
  task automatic expect_tone_context(input int n, input tone_set_t set);
    if (!tone_matches(f_ctx[n], set)) begin
      fail($sformatf("frame %0d context %s, expected %s", n, tone_cfg_text(f_ctx[n]),
                     tone_text(set)));
    end
  endtask

  task automatic expect_frame_kind(input int n, input bit generated, input int stream_count);
    if (f_ctx[n].generated !== generated || f_ctx[n].stream_count !== 16'(stream_count)) begin
      fail($sformatf("frame %0d generated %0b stream count %0d, expected %0b %0d", n,
                     f_ctx[n].generated, f_ctx[n].stream_count, generated, stream_count));
    end
  endtask

  // Stream count that the admission after frame n gives a frame
  function automatic int count_after(input int n);
    return int'(f_ctx[n].stream_count) + (f_ctx[n].generated ? 0 : 1);
  endfunction

  task automatic expect_selftest(input bit pending, input string what);
    logic [31:0] rdata;
    apb_read(A_CTRL, rdata, 0);
    if (rdata[CTRL_SELFTEST_BIT] !== pending)
      fail($sformatf("CTRL.SELFTEST reads %0b %s", rdata[CTRL_SELFTEST_BIT], what));
  endtask

  // Commit and expect the given answer; an accepted set goes to the next frame
  task automatic commit_tone(input tone_set_t set, input bit ok, input string what);
    apb_write(A_CTRL, 32'h1, 4'hF, ok ? 0 : 1);
    expect_armed(ok, $sformatf("after a commit of %s", what));
    run_frames(1, 0);
    if (ok) begin
      cov_tone_accepted++;
      expect_tone_context(m_frames - 1, set);
    end else begin
      cov_tone_refused++;
      if (!same_set(f_ctx[m_frames-1], f_ctx[m_frames-2]))
        fail($sformatf("a refused commit of %s changed the next frame's set", what));
    end
  endtask

  // Access with its setup phase in the cycle in which the reset inputs are
  // released, so that it is decided in the first cycle after the reset
  task automatic access_after_reset(input bit write, input logic [15:0] addr,
                                    input logic [31:0] wdata, input logic [31:0] expected);
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = write;
    apb.paddr   = addr;
    apb.pwdata  = wdata;
    apb.pstrb   = write ? 4'hF : 4'h0;
    @(negedge clk);
    apb.penable = 1'b1;
    #1;
    if (apb.pready !== 1'b0) fail("PREADY high in the first access cycle after reset");
    @(negedge clk);
    #1;
    if (apb.pready !== 1'b1 || apb.pslverr !== 1'b0 || (!write && apb.prdata !== expected))
      fail($sformatf("access to 0x%03h in the first cycle after reset: PRDATA 0x%08h PSLVERR %0b",
                     addr, apb.prdata, apb.pslverr));
    @(negedge clk);
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
  endtask

  // Drive one self-test result for one cycle, then other values without valid
  task automatic pulse_stt(input mrs_stt_status_t status, input logic [31:0] signature[3]);
    @(negedge clk);
    stt_valid_drive  = 1'b1;
    stt_status_drive = status;
    stt_sig_drive    = {signature[2], signature[1], signature[0]};
    @(negedge clk);
    stt_valid_drive  = 1'b0;
    stt_status_drive = mrs_stt_status_t'($urandom);
    stt_sig_drive    = {$urandom, $urandom, $urandom};
  endtask

  // STT_STATUS as the register map places the fields
  function automatic logic [31:0] stt_word(input int frame, input int sig_rc, input int sig_dc,
                                           input int sig_rec, input int cell_check,
                                           input bit generated, input bit failed);
    return 32'(frame & 'hFFFF) | (32'(sig_rc & 3) << 16) | (32'(sig_dc & 3) << 18) |
        (32'(sig_rec & 3) << 20) | (32'(cell_check & 7) << 24) | (32'(generated) << 27) |
        (32'(failed) << 28);
  endfunction

  task automatic step_stt_reset_values();
    logic [15:0] unmapped[9] = '{
      16'h0BC,
      16'h0D0,
      16'h180,
      16'h1AC,
      16'h1B0,
      16'h1B8,
      16'h1BC,
      16'h1E0,
      16'h200
    };
    logic [15:0] results[4] = '{A_STT_STATUS, A_STT_SIG_RC, A_STT_SIG_DC, A_STT_SIG_REC};
    $display("-- self-test registers after reset, read-only results and the gaps around them");
    foreach (TONE_WORDS[i]) apb_expect(TONE_WORDS[i], 32'h0);
    foreach (results[i]) begin
      apb_expect(results[i], 32'h0);
      apb_write(results[i], 32'hFFFF_FFFF, 4'hF, 1);
      apb_expect(results[i], 32'h0);
    end
    expect_selftest(0, "after reset");
    foreach (unmapped[i]) begin
      logic [31:0] rdata;
      apb_read(unmapped[i], rdata, 1);
      apb_write(unmapped[i], 32'hFFFF_FFFF, 4'hF, 1);
    end
  endtask

  // Check the fields, the byte strobes and the armed rule
  task automatic step_stt_registers();
    logic [31:0] widest[10] = '{
      32'h0000_1F01,
      32'h00FF_FFFF,
      32'h00FF_FFFF,
      32'hFFFF_FFFF,
      32'h801F_7FFF,
      32'h01FF_FFFF,
      32'h0000_0007,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF
    };
    tone_set_t set;
    $display("-- self-test registers: fields and byte strobes");
    disarm();
    wait_idle(5000);
    foreach (TONE_WORDS[i]) begin
      apb_write(TONE_WORDS[i], 32'hFFFF_FFFF, 4'hF, 0);
      apb_expect(TONE_WORDS[i], widest[i]);
      for (int strobe = 0; strobe < 16; strobe++) begin
        apb_write(TONE_WORDS[i], $urandom, 4'(strobe), 0);
        apb_expect(TONE_WORDS[i], read_view(TONE_WORDS[i]));
      end
      apb_write(TONE_WORDS[i], 32'h0, 4'hF, 0);
      apb_expect(TONE_WORDS[i], 32'h0);
    end

    $display("-- self-test registers refused while armed");
    write_geometry(4, 4, 8, 8);
    set = random_tone_set(8);
    write_tone_set(set);
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    expect_armed(1, "after a commit with a self-test set");
    foreach (TONE_WORDS[i]) begin
      apb_write(TONE_WORDS[i], ~tone_word(set, i), 4'hF, 1);
      apb_write(TONE_WORDS[i], 32'h0, 4'(1 << $urandom_range(3, 0)), 1);
    end
    expect_tone_pending(set);
    run_frames(1, 0);
    expect_armed(0, "after the admission");
    expect_tone_context(m_frames - 1, set);
    @(negedge clk);
    #3;
    if (!tone_matches(cfg.ctx[(m_frames-1)%2], set))
      fail($sformatf("cfg.ctx[%0d] %s, expected %s", (m_frames - 1) % 2,
                     tone_cfg_text(cfg.ctx[(m_frames-1)%2]), tone_text(set)));

    // A frame without a commit keeps the set
    run_frames(1, 0);
    expect_tone_context(m_frames - 1, set);
    apb_write(A_TONE_SEED, 32'h1234_5678, 4'hF, 0);
    apb_expect(A_TONE_SEED, 32'h1234_5678);
    wait_idle(5000);
  endtask

  // Tone cell range against N_RANGE, the wrap count and the noise width
  task automatic step_stt_commit_check();
    int        accepted_before;
    int        refused_before;
    int        ranges[6] = '{0, 6, 7, 8, 9, 255};
    tone_set_t set;
    $display("-- commit check of every TONE_CTRL.NOISE");
    disarm();
    wait_idle(5000);
    write_geometry(4, 4, 8, 8);
    accepted_before = cov_tone_accepted;
    refused_before  = cov_tone_refused;
    for (int noise = 0; noise < 32; noise++) begin
      set = random_tone_set(8);
      set.noise = noise;
      write_tone_set(set);
      commit_tone(set, noise <= TONE_NOISE_MAX_EXP, $sformatf("NOISE %0d", noise));
    end
    wait_idle(10000);
    if (cov_tone_accepted - accepted_before != 17 || cov_tone_refused - refused_before != 15)
      fail("NOISE commit counts differ from the limit");

    $display("-- commit check of every CHECK_CELL.K with ENABLE 0 and 1");
    accepted_before = cov_tone_accepted;
    refused_before  = cov_tone_refused;
    for (int enable = 0; enable < 2; enable++) begin
      for (int k = -16; k < 16; k++) begin
        set = random_tone_set(8);
        set.cell_enable = 1'(enable);
        set.k = k;
        write_tone_set(set);
        commit_tone(set, k != -16, $sformatf("ENABLE %0d K %0d", enable, k));
      end
    end
    wait_idle(10000);
    if (cov_tone_accepted - accepted_before != 62 || cov_tone_refused - refused_before != 2)
      fail("K commit counts differ from the limit");

    $display("-- commit check of CHECK_CELL.RANGE against N_RANGE 8 and 256");
    accepted_before = cov_tone_accepted;
    refused_before  = cov_tone_refused;
    for (int enable = 0; enable < 2; enable++) begin
      foreach (ranges[i]) begin
        set = random_tone_set(8);
        set.cell_enable = 1'(enable);
        set.range = ranges[i];
        write_tone_set(set);
        commit_tone(set, !enable || ranges[i] < 8,
                    $sformatf("ENABLE %0d RANGE %0d with N_RANGE 8", enable, ranges[i]));
      end
    end
    write_geometry(4, 4, 8, 256);
    set = random_tone_set(256);
    set.cell_enable = 1;
    set.range = 255;
    write_tone_set(set);
    commit_tone(set, 1, "ENABLE 1 RANGE 255 with N_RANGE 256");
    wait_idle(10000);
    if (cov_tone_accepted - accepted_before != 6 + 3 + 1 || cov_tone_refused - refused_before != 3)
      fail("RANGE commit counts differ from the limit");

    // Refuse a good set with bad geometry, and every fault at once
    write_geometry(4, 4, 7, 8);
    set = random_tone_set(8);
    write_tone_set(set);
    commit_tone(set, 0, "a good self-test set with N_SAMP 7");
    write_geometry(4, 4, 8, 8);
    set.cell_enable = 1;
    set.range = 8;
    set.k = -16;
    set.noise = 31;
    write_tone_set(set);
    commit_tone(set, 0, "RANGE 8, K -16 and NOISE 31 together");
    set = random_tone_set(8);
    write_tone_set(set);
    commit_tone(set, 1, "a good self-test set");
    wait_idle(5000);
  endtask

  // Table 10 takes 192 words per set with the in-use rule of the small tables
  task automatic step_stt_table();
    int set_used;
    $display("-- tone weight table: length, both sets and the table IDs around it");
    disarm();
    wait_idle(5000);
    for (int set = 0; set < 2; set++) begin
      table_burst(TBL_TONE_WEIGHT_ID, set, 0, 3, 0);
      table_burst(TBL_TONE_WEIGHT_ID, set, TONE_WEIGHT_WORDS_EXP - 2, 2, 0);
      apb_expect(A_TBL_INDEX, 32'(TONE_WEIGHT_WORDS_EXP));
      apb_write(A_TBL_DATA, 32'h1234_5678, 4'hF, 1);
      apb_expect(A_TBL_INDEX, 32'(TONE_WEIGHT_WORDS_EXP));
    end
    table_burst(9, 0, 0, 1, 1);
    for (int id = 11; id < 16; id++) table_burst(id, $urandom_range(1, 0), 0, 1, 1);

    $display("-- tone weight table write to a set in use");
    set_used = $urandom_range(1, 0);
    apb_write(A_TABLE_SET, 32'(set_used), 4'hF, 0);
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    stage_delay_min = '{0, 0, 300};
    stage_delay_max = '{30, 10, 400};
    run_frames(1, 0);
    @(negedge clk);
    #3;
    if (!in_flight(m_frames - 1)) fail("no frame in flight for the in-use test");
    table_burst(TBL_TONE_WEIGHT_ID, set_used, 0, 2, 1);
    table_burst(TBL_TONE_WEIGHT_ID, !set_used, 5, 2, 0);
    wait_idle(10000);
    table_burst(TBL_TONE_WEIGHT_ID, set_used, 0, 1, 0);
    stage_delay_min = '{0, 0, 0};
    stage_delay_max = '{30, 10, 60};
  endtask

  // The request, its pending bit and the generated admission that clears it
  task automatic step_stt_request();
    int        first;
    int        generated_before;
    tone_set_t set;
    $display("-- CTRL.SELFTEST request and pending bit");
    disarm();
    wait_idle(5000);
    first = m_frames;
    apb_write(A_CTRL, 32'h4, 4'h2, 0);
    expect_selftest(0, "after a request without the byte strobe of bit 2");
    apb_write(A_CTRL, 32'h4, 4'h1, 0);
    expect_selftest(1, "after a request");
    apb_write(A_CTRL, 32'h0, 4'hF, 0);
    expect_selftest(1, "after a write of 0");
    apb_write(A_CTRL, 32'h6, 4'hF, 0);
    apb_expect(A_CTRL, 32'h6);
    apb_write(A_CTRL, 32'h4, 4'hF, 0);
    apb_expect(A_CTRL, 32'h4);
    wait_cycles(50);
    if (m_frames != first) fail("a frame was admitted without a frame start");

    $display("-- one generated frame for repeated requests");
    first = m_frames;
    generated_before = cov_gen_admissions;
    serve_selftest = 1;
    run_frames(2, 0);
    wait_idle(5000);
    if (cov_gen_admissions - generated_before != 1)
      fail($sformatf("%0d generated frames for one pending request",
                     cov_gen_admissions - generated_before));
    expect_frame_kind(first, 1, count_after(first - 1));
    expect_frame_kind(first + 1, 0, count_after(first - 1));
    expect_frame_kind(first + 2, 0, count_after(first - 1) + 1);
    if (!same_set(f_ctx[first], f_ctx[first-1])) fail("the generated frame changed the set");
    expect_selftest(0, "after the generated admission");

    $display("-- COMMIT and SELFTEST in one write");
    set = random_tone_set(8);
    write_tone_set(set);
    first = m_frames;
    apb_write(A_CTRL, 32'h5, 4'hF, 0);
    expect_armed(1, "after COMMIT and SELFTEST");
    expect_selftest(1, "after COMMIT and SELFTEST");
    run_frames(1, 0);
    wait_idle(5000);
    expect_frame_kind(first, 1, count_after(first - 1));
    expect_tone_context(first, set);
    expect_frame_kind(first + 1, 0, count_after(first - 1));
    expect_tone_context(first + 1, set);

    $display("-- SELFTEST in a refused commit has no effect");
    write_geometry(0, 4, 8, 8);
    apb_write(A_CTRL, 32'h5, 4'hF, 1);
    expect_selftest(0, "after a refused commit with SELFTEST");
    expect_armed(0, "after a refused commit with SELFTEST");
    write_geometry(4, 4, 8, 8);
    serve_selftest = 0;
  endtask

  // Requests decided in the cycle of a stream and of a generated admission
  task automatic step_stt_same_cycle();
    int first;
    $display("-- SELFTEST decided in the cycle of a stream admission");
    disarm();
    wait_idle(5000);
    first = m_frames;
    admit_during_write(A_CTRL, 32'h4, 0, 0);
    expect_frame_kind(first, 0, count_after(first - 1));
    expect_selftest(1, "after a request in a stream admission cycle");

    $display("-- SELFTEST decided in the cycle of the generated admission");
    wait_idle(5000);
    admit_during_write(A_CTRL, 32'h4, 0, 1);
    expect_frame_kind(first + 1, 1, count_after(first));
    expect_selftest(0, "after a request in the generated admission cycle");

    $display("-- COMMIT and SELFTEST decided in the cycle of a stream admission");
    wait_idle(5000);
    admit_during_write(A_CTRL, 32'h5, 0, 0);
    expect_frame_kind(first + 2, 0, count_after(first));
    expect_armed(1, "after a commit in an admission cycle");
    expect_selftest(1, "after a request in a stream admission cycle");
    wait_idle(5000);
    admit_during_write(A_CTRL, 32'h0, 0, 1);
    expect_frame_kind(first + 3, 1, count_after(first) + 1);
    expect_armed(0, "after the generated admission took the armed set");
    expect_selftest(0, "after the generated admission");
    wait_idle(5000);
  endtask

  // A request while a frame start waits for its slot is served first, on that slot
  task automatic step_stt_waiting_frame();
    int first;
    bit waited = 0;
    $display("-- SELFTEST while a frame start waits for its slot");
    disarm();
    wait_idle(10000);
    first = m_frames;
    stage_delay_min = '{0, 0, 300};
    stage_delay_max = '{30, 10, 400};
    serve_selftest = 1;
    fork
      run_frames(3, 0);
      begin
        do begin
          @(negedge clk);
          #3;
        end while (!(m_frames == first + 2 && acq.req && !acq.grant));
        wait_cycles(4);
        #3;
        waited = (m_frames == first + 2) && acq.req && in_flight(first);
        if (!waited) fail("the frame start did not wait for its slot");
        apb_write(A_CTRL, 32'h4, 4'hF, 0);
      end
    join
    wait_idle(10000);
    expect_frame_kind(first + 2, 1, count_after(first + 1));
    expect_frame_kind(first + 3, 0, count_after(first + 1));
    serve_selftest = 0;
    stage_delay_min = '{0, 0, 0};
    stage_delay_max = '{30, 10, 60};
  endtask

  // Count stream frames, aborted ones included, and skip generated ones
  task automatic step_stt_stream_count();
    int first;
    int count;
    int generated = 0;
    $display("-- stream frame count with aborted and generated frames");
    disarm();
    wait_idle(5000);
    first = m_frames;
    abort_percent = 30;
    serve_selftest = 1;
    for (int i = 0; i < 12; i++) begin
      if (i == 0 || $urandom_range(2, 0) == 0) apb_write(A_CTRL, 32'h4, 4'hF, 0);
      run_frames(1, 0);
    end
    wait_idle(10000);
    serve_selftest = 0;
    abort_percent = 0;
    count = count_after(first - 1);
    for (int n = first; n < m_frames; n++) begin
      expect_frame_kind(n, f_ctx[n].generated, count);
      if (f_ctx[n].generated) generated++;
      else count++;
    end
    $display("   %0d frames, %0d of them generated", m_frames - first, generated);
    if (generated == 0) fail("no generated frame among the counted frames");
    apb_write(A_IRQ_STATUS, IRQ_ALL, 4'hF, 0);
    apb_write(A_ERR_STATUS, ERR_ALL, 4'hF, 0);
  endtask

  // Result registers and the SELFTEST interrupt
  task automatic step_stt_results();
    mrs_stt_status_t status;
    logic     [31:0] signature[3];
    logic     [31:0] expected;
    $display("-- self-test result registers and IRQ_STATUS.SELFTEST");
    apb_write(A_IRQ_STATUS, IRQ_ALL, 4'hF, 0);
    apb_write(A_IRQ_ENABLE, 32'(1 << I_SELFTEST), 4'hF, 0);

    // A passed frame loads the registers without an interrupt, reserved bits read zero
    status = '1;
    status.failed = 1'b0;
    status.frame = 16'h1234;
    status.sig_check = {SIG_OUT_W'(2'd3), SIG_OUT_W'(2'd1), SIG_OUT_W'(2'd0)};
    status.cell_check = CELL_DROPPED;
    status.generated = 1'b1;
    signature = '{32'h1111_2222, 32'h3333_4444, 32'h5555_6666};
    pulse_stt(status, signature);
    expected = stt_word('h1234, 0, 1, 3, 4, 1, 0);
    apb_expect(A_STT_STATUS, expected);
    apb_expect(A_STT_SIG_RC, 32'h1111_2222);
    apb_expect(A_STT_SIG_DC, 32'h3333_4444);
    apb_expect(A_STT_SIG_REC, 32'h5555_6666);
    apb_expect(A_IRQ_STATUS, 32'h0);
    if (irq !== 1'b0) fail("irq high after a passed self-test");

    // A failed frame sets the interrupt
    status = '0;
    status.failed = 1'b1;
    status.frame = 16'hBEEF;
    status.sig_check = {SIG_OUT_W'(2'd1), SIG_OUT_W'(2'd2), SIG_OUT_W'(2'd1)};
    status.cell_check = CELL_PASSED;
    signature = '{$urandom, $urandom, $urandom};
    pulse_stt(status, signature);
    apb_expect(A_STT_STATUS, stt_word('hBEEF, 1, 2, 1, 1, 0, 1));
    apb_expect(A_STT_SIG_REC, signature[2]);
    apb_expect(A_IRQ_STATUS, 32'(1 << I_SELFTEST));
    if (irq !== 1'b1) fail("irq low with SELFTEST set and enabled");
    apb_write(A_IRQ_STATUS, 32'(1 << I_SELFTEST), 4'h1, 0);
    apb_expect(A_IRQ_STATUS, 32'h0);
    if (irq !== 1'b0) fail("irq high after the clear");
    apb_expect(A_STT_STATUS, stt_word('hBEEF, 1, 2, 1, 1, 0, 1));

    // Results are read only
    apb_write(A_STT_STATUS, 32'h0, 4'hF, 1);
    apb_write(A_STT_SIG_RC, 32'h0, 4'hF, 1);
    apb_expect(A_STT_STATUS, stt_word('hBEEF, 1, 2, 1, 1, 0, 1));
    apb_expect(A_STT_SIG_RC, signature[0]);

    // A failed result in the cycle of the clear wins over it
    $display("-- IRQ_STATUS.SELFTEST clear against a failed result in the same cycle");
    fork
      apb_write(A_IRQ_STATUS, IRQ_ALL, 4'hF, 0);
      begin
        wait_cycles(1);
        pulse_stt(status, signature);
      end
    join
    apb_expect(A_IRQ_STATUS, 32'(1 << I_SELFTEST));
    apb_write(A_IRQ_STATUS, IRQ_ALL, 4'hF, 0);
    apb_write(A_IRQ_ENABLE, 32'h0, 4'hF, 0);
    apb_expect(A_IRQ_STATUS, 32'h0);
  endtask

  // Reset clears a pending request and the results, also with an access right after it
  task automatic step_stt_reset();
    logic [31:0] signature[3] = '{32'hA, 32'hB, 32'hC};
    mrs_stt_status_t status = '0;
    $display("-- reset with a self-test request pending, CTRL read in the first cycle after it");
    disarm();
    wait_idle(5000);
    status.frame = 16'h77;
    status.failed = 1'b1;
    pulse_stt(status, signature);
    apb_write(A_CTRL, 32'h4, 4'hF, 0);
    expect_selftest(1, "before the reset");
    @(negedge clk);
    hold_reset();
    wait_cycles(3);
    release_reset();
    access_after_reset(0, A_CTRL, '0, 32'h0);
    apb_expect(A_STT_STATUS, 32'h0);
    apb_expect(A_STT_SIG_REC, 32'h0);
    apb_expect(A_IRQ_STATUS, 32'h0);

    $display("-- SELFTEST in the first cycle after reset waits for the first commit");
    @(negedge clk);
    hold_reset();
    wait_cycles(2);
    release_reset();
    access_after_reset(1, A_CTRL, 32'h4, '0);
    expect_selftest(1, "after a request in the first cycle after reset");
    serve_selftest = 1;
    frames_to_send = 1;
    ingest_auto = 1;
    wait_cycles(100);
    if (m_frames != 0) fail("a frame was admitted before the first commit");
    expect_selftest(1, "before the first commit");
    write_geometry(4, 4, 8, 8);
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    run_frames(2, 0);
    wait_idle(5000);
    serve_selftest = 0;
    expect_frame_kind(0, 1, 0);
    expect_frame_kind(1, 0, 0);
    expect_frame_kind(2, 0, 1);
    expect_selftest(0, "after the generated frame");
  endtask

  // Requests, results, tone registers and events at random with frames running
  task automatic step_stt_traffic();
    bit stop_traffic = 0;
    int generated_before = cov_gen_admissions;
    $display("-- self-test requests and results in random traffic");
    disarm();
    wait_idle(5000);
    write_geometry(4, 4, 8, 8);
    write_tone_set(random_tone_set(8));
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    abort_percent = 15;
    events_random = 1;
    stt_random = 1;
    serve_selftest = 1;
    ingest_gap_max = 6;
    stage_delay_max = '{40, 8, 120};
    frames_to_send = 40;
    ingest_auto = 1;
    fork
      begin
        while (!stop_traffic) begin
          case ($urandom_range(5, 0))
            0: apb_write(A_CTRL, 32'h4 | 32'($urandom_range(1, 0)), 4'hF);
            1: apb_write(TONE_WORDS[$urandom_range(9, 0)], $urandom, 4'($urandom));
            2: apb_write(A_IRQ_STATUS, 32'(1 << I_SELFTEST), 4'hF);
            3: begin
              logic [31:0] rdata;
              apb_read(A_STT_STATUS + 16'(4 * $urandom_range(3, 0)), rdata);
            end
            4: begin
              apb_write(A_TBL_SEL, 32'(TBL_TONE_WEIGHT_ID) | (32'($urandom_range(1, 0)) << 8),
                        4'hF);
              apb_write(A_TBL_INDEX, 32'($urandom_range(193, 188)), 4'hF);
              apb_write(A_TBL_DATA, $urandom, 4'($urandom));
            end
            default: random_apb_op();
          endcase
        end
      end
      begin
        while (frames_to_send > 0) begin
          @(negedge clk);
          #3;
          if (acq.grant && !acq.req_generated) frames_to_send--;
        end
        stop_traffic = 1;
      end
    join
    ingest_auto = 0;
    events_random = 0;
    stt_random = 0;
    ev_drive = '0;
    stt_valid_drive = 1'b0;
    abort_percent = 0;
    wait_idle(20000);
    serve_selftest = 0;
    ingest_gap_max = 20;
    stage_delay_max = '{30, 10, 60};
    $display("   %0d generated frames", cov_gen_admissions - generated_before);
    if (cov_gen_admissions == generated_before) fail("no generated frame in random traffic");
  endtask
