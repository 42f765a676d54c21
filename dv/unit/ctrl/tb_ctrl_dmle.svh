// Elevation DML steps of the control unit

  typedef struct {
    bit          enable;
    int          len;
    logic [15:0] tau1;
    logic [15:0] tau_noise;
    logic [15:0] tau2;
  } dmle_set_t;

  // Record the last word on the table port
  bit          tbl_seen = 0;
  logic [TBL_ID_W-1:0] tbl_seen_id;
  logic [15:0] tbl_seen_index;
  logic [31:0] tbl_seen_data;

  always @(negedge clk) begin
    #2;
    if (tbl.wr === 1'b1) begin
      tbl_seen       = 1;
      tbl_seen_id    = tbl.id;
      tbl_seen_index = tbl.index;
      tbl_seen_data  = tbl.data;
    end
  end

  function automatic dmle_set_t random_dmle_set(input bit enable, input int len);
    dmle_set_t set;
    set.enable    = enable;
    set.len       = len;
    set.tau1      = 16'($urandom);
    set.tau_noise = 16'($urandom);
    set.tau2      = 16'($urandom);
    return set;
  endfunction

  function automatic logic [31:0] dmle_control(input dmle_set_t set);
    return 32'(set.enable) | (32'(set.len) << DMLE_LEN_LSB);
  endfunction

  function automatic string dmle_text(input bit enable, input int len, input logic [15:0] tau1,
                                      input logic [15:0] tau_noise, input logic [15:0] tau2);
    return $sformatf("ENABLE %0b LEN %0d TAU1 %0d TAU_NOISE %0d TAU2 %0d", enable, len, tau1,
                     tau_noise, tau2);
  endfunction

  function automatic bit dmle_matches(input mrs_cfg_t c, input dmle_set_t set);
    return c.dmle === set.enable && c.dmle_len === EL_LEN_W'(set.len) && c.dmle_tau1 === set.tau1 &&
           c.dmle_tau_noise === set.tau_noise && c.dmle_tau2 === set.tau2;
  endfunction

  task automatic write_dmle_set(input dmle_set_t set, input int expect_err = 0);
    apb_write(A_DMLE_CTRL, dmle_control(set), 4'hF, expect_err);
    apb_write(A_DMLE_TAU1, 32'(set.tau1), 4'hF, expect_err);
    apb_write(A_DMLE_TAU_NOISE, 32'(set.tau_noise), 4'hF, expect_err);
    apb_write(A_DMLE_TAU2, 32'(set.tau2), 4'hF, expect_err);
  endtask

  task automatic expect_dmle_pending(input dmle_set_t set);
    apb_expect(A_DMLE_CTRL, dmle_control(set));
    apb_expect(A_DMLE_TAU1, 32'(set.tau1));
    apb_expect(A_DMLE_TAU_NOISE, 32'(set.tau_noise));
    apb_expect(A_DMLE_TAU2, 32'(set.tau2));
  endtask

  // Check the set that frame n took at its admission
  task automatic expect_dmle_context(input int n, input dmle_set_t set);
    if (!dmle_matches(f_ctx[n], set)) begin
      fail($sformatf(
           "frame %0d context %s, expected %s",
           n,
           dmle_text(
             f_ctx[n].dmle, f_ctx[n].dmle_len, f_ctx[n].dmle_tau1, f_ctx[n].dmle_tau_noise,
             f_ctx[n].dmle_tau2
           ),
           dmle_text(
             set.enable, set.len, set.tau1, set.tau_noise, set.tau2
           )
           ));
    end
  endtask

  // Check a slot context as the units read it now
  task automatic expect_dmle_slot(input int slot, input dmle_set_t set, input string when);
    if (!dmle_matches(cfg.ctx[slot], set)) begin
      fail($sformatf(
           "cfg.ctx[%0d] %s: %s, expected %s",
           slot,
           when,
           dmle_text(
             cfg.ctx[slot].dmle, cfg.ctx[slot].dmle_len, cfg.ctx[slot].dmle_tau1,
             cfg.ctx[slot].dmle_tau_noise, cfg.ctx[slot].dmle_tau2
           ),
           dmle_text(
             set.enable, set.len, set.tau1, set.tau_noise, set.tau2
           )
           ));
    end
  endtask

  task automatic step_dmle_reset_values();
    $display("-- elevation DML registers after reset");
    apb_expect(A_DMLE_CTRL, 32'h0000_0800);
    apb_expect(A_DMLE_TAU1, 32'd1311);
    apb_expect(A_DMLE_TAU_NOISE, 32'd304);
    apb_expect(A_DMLE_TAU2, 32'd16384);
  endtask

  // Check the fields, the byte strobes and the armed rule
  task automatic step_dmle_registers();
    logic [15:0] taus[3] = '{A_DMLE_TAU1, A_DMLE_TAU_NOISE, A_DMLE_TAU2};
    dmle_set_t   set;
    $display("-- elevation DML registers: fields and byte strobes");
    disarm();
    wait_idle(5000);

    // Check ENABLE in byte 0 and LEN in byte 1
    apb_write(A_DMLE_CTRL, 32'h0, 4'hF, 0);
    apb_expect(A_DMLE_CTRL, 32'h0);
    apb_write(A_DMLE_CTRL, 32'hFFFF_FFFF, 4'h1, 0);
    apb_expect(A_DMLE_CTRL, 32'h001);
    apb_write(A_DMLE_CTRL, 32'hFFFF_FFFF, 4'h2, 0);
    apb_expect(A_DMLE_CTRL, 32'hF01);
    apb_write(A_DMLE_CTRL, 32'hFFFF_FFFF, 4'hC, 0);
    apb_expect(A_DMLE_CTRL, 32'hF01);
    apb_write(A_DMLE_CTRL, 32'h0000_05FE, 4'hF, 0);
    apb_expect(A_DMLE_CTRL, 32'h500);
    apb_write(A_DMLE_CTRL, 32'hFFFF_F0FF, 4'h3, 0);
    apb_expect(A_DMLE_CTRL, 32'h001);
    apb_write(A_DMLE_CTRL, 32'h0000_0300, 4'h0, 0);
    apb_expect(A_DMLE_CTRL, 32'h001);

    // Check the 16-bit thresholds in bytes 0 and 1
    foreach (taus[i]) begin
      apb_write(taus[i], 32'hFFFF_FFFF, 4'hF, 0);
      apb_expect(taus[i], 32'hFFFF);
      apb_write(taus[i], 32'h1234_5678, 4'h1, 0);
      apb_expect(taus[i], 32'hFF78);
      apb_write(taus[i], 32'h1234_5678, 4'h2, 0);
      apb_expect(taus[i], 32'h5678);
      apb_write(taus[i], 32'hFFFF_FFFF, 4'hC, 0);
      apb_expect(taus[i], 32'h5678);
      apb_write(taus[i], 32'h0000_0000, 4'hF, 0);
      apb_expect(taus[i], 32'h0);
    end

    $display("-- elevation DML registers refused while armed");
    write_geometry(4, 4, 8, 8);
    set = random_dmle_set(1, 6);
    write_dmle_set(set);
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    expect_armed(1, "after a commit with elevation DML on");
    apb_write(A_DMLE_CTRL, 32'h0800, 4'hF, 1);
    apb_write(A_DMLE_CTRL, 32'h0, 4'h0, 1);
    foreach (taus[i]) begin
      apb_write(taus[i], 32'(~set.tau1), 4'hF, 1);
      apb_write(taus[i], 32'h0, 4'h2, 1);
    end
    expect_dmle_pending(set);
    run_frames(1, 0);
    expect_armed(0, "after the admission");
    expect_dmle_context(m_frames - 1, set);
    apb_write(A_DMLE_TAU2, 32'h0123, 4'hF, 0);
    apb_expect(A_DMLE_TAU2, 32'h0123);
    wait_idle(5000);
  endtask

  // Commit every LEN with ENABLE on and off, and run one frame after each commit
  task automatic step_dmle_commit_check();
    int accepted = 0;
    int refused = 0;
    $display("-- commit check of every DMLE_CTRL.LEN with ENABLE 0 and 1");
    disarm();
    wait_idle(5000);
    write_geometry(4, 4, 8, 8);
    for (int enable = 0; enable < 2; enable++) begin
      for (int len = 0; len < 16; len++) begin
        dmle_set_t set = random_dmle_set(1'(enable), len);
        bit ok = !enable || (len >= 3 && len <= 8);
        write_dmle_set(set);
        apb_write(A_CTRL, 32'h1, 4'hF, ok ? 0 : 1);
        expect_armed(ok, $sformatf("after a commit of ENABLE %0d LEN %0d", enable, len));
        run_frames(1, 0);
        if (ok) begin
          accepted++;
          expect_dmle_context(m_frames - 1, set);
        end else begin
          refused++;
          if (!same_set(f_ctx[m_frames-1], f_ctx[m_frames-2]))
            fail($sformatf("a refused commit of LEN %0d changed the next frame's set", len));
        end
      end
    end
    wait_idle(10000);
    $display("   %0d commits accepted, %0d refused", accepted, refused);
    if (accepted != 16 + 6 || refused != 10) fail("commit check counts differ from the limits");

    // Refuse a bad geometry or a bad element count, in TDM and in DDM
    write_geometry(0, 4, 8, 8);
    write_dmle_set(random_dmle_set(1, 8));
    apb_write(A_CTRL, 32'h1, 4'hF, 1);
    write_geometry(4, 4, 8, 8);
    apb_write(A_MIMO_MODE, 32'h1, 4'hF, 0);
    apb_write(A_N_DDM, 32'h2, 4'hF, 0);
    write_dmle_set(random_dmle_set(1, 2));
    apb_write(A_CTRL, 32'h1, 4'hF, 1);
    write_dmle_set(random_dmle_set(1, 3));
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    run_frames(1, 0);
    wait_idle(5000);
    apb_write(A_MIMO_MODE, 32'h0, 4'hF, 0);
  endtask

  // Run frames with different sets in flight, then commit in an admission cycle
  task automatic step_dmle_contexts();
    int        first;
    dmle_set_t set_a = random_dmle_set(1, 3);
    dmle_set_t set_b = random_dmle_set(0, 8);
    dmle_set_t set_c = random_dmle_set(1, 8);
    dmle_set_t set_d = random_dmle_set(0, 2);
    $display("-- elevation DML contexts of two frames in flight");
    disarm();
    wait_idle(10000);
    write_geometry(4, 4, 8, 8);
    write_dmle_set(set_a);
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    first = m_frames;
    stage_delay_min = '{0, 0, 300};
    stage_delay_max = '{30, 10, 400};
    run_frames(1, 0);

    // Arm B while frame first runs, and check both slots once the next frame holds its own
    write_dmle_set(set_b);
    expect_dmle_slot(first % 2, set_a, "after the admission of its frame");
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    run_frames(1, 0);
    @(negedge clk);
    #3;
    if (!in_flight(first) || !in_flight(first + 1)) fail("the two frames were not in flight together");
    expect_dmle_slot(first % 2, set_a, "with two frames in flight");
    expect_dmle_slot((first + 1) % 2, set_b, "with two frames in flight");

    // Arm C for the frame that waits for the slot of frame first
    write_dmle_set(set_c);
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    run_frames(1, 0);
    @(negedge clk);
    #3;
    expect_dmle_slot((first + 1) % 2, set_b, "next to a frame with another set");
    expect_dmle_slot((first + 2) % 2, set_c, "next to a frame with another set");
    expect_dmle_context(first, set_a);
    expect_dmle_context(first + 1, set_b);
    expect_dmle_context(first + 2, set_c);
    wait_idle(10000);
    stage_delay_min = '{0, 0, 0};
    stage_delay_max = '{30, 10, 60};

    $display("-- active elevation DML set kept without a commit");
    run_frames(1, 0);
    wait_idle(5000);
    expect_dmle_context(m_frames - 1, set_c);
    expect_dmle_slot((m_frames - 1) % 2, set_c, "after a frame without a commit");

    $display("-- elevation DML commit in the admission cycle goes to the following frame");
    write_dmle_set(set_d);
    admit_during_write(A_CTRL, 32'h1, 0);
    expect_armed(1, "after a commit in the admission cycle");
    expect_dmle_context(m_frames - 1, set_c);
    expect_dmle_pending(set_d);
    wait_idle(5000);
    run_frames(1, 0);
    wait_idle(5000);
    expect_dmle_context(m_frames - 1, set_d);

    $display("-- elevation DML write in the admission cycle while armed");
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    admit_during_write(A_DMLE_CTRL, 32'h0501, 1);
    wait_idle(5000);
    apb_expect(A_DMLE_CTRL, dmle_control(set_d));
    expect_dmle_context(m_frames - 1, set_d);
    apb_write(A_DMLE_CTRL, DMLE_CTRL_RESET_EXP, 4'hF, 0);
  endtask

  // Write one word and check that the table port carried it
  task automatic expect_table_word(input int id, input int index, input logic [31:0] data);
    apb_write(A_TBL_SEL, 32'(id), 4'hF, 0);
    apb_write(A_TBL_INDEX, 32'(index), 4'hF, 0);
    tbl_seen = 0;
    apb_write(A_TBL_DATA, data, 4'hF, 0);
    if (!tbl_seen || tbl_seen_id !== TBL_ID_W'(id) || tbl_seen_index !== 16'(index) ||
        tbl_seen_data !== data) begin
      fail($sformatf(
           "table %0d word %0d: port wrote %0b id %0d index %0d data 0x%08h, expected 0x%08h",
           id,
           index,
           tbl_seen,
           tbl_seen_id,
           tbl_seen_index,
           tbl_seen_data,
           data
           ));
    end
    apb_expect(A_TBL_INDEX, 32'(index + 1));
  endtask

  // Check tables 7 and 8 against the large-table rule
  task automatic step_dmle_tables();
    logic [31:0] rdata;
    $display("-- TBL_SEL table ID in bits 3:0");
    wait_idle(5000);
    apb_write(A_CTRL, 32'h0, 4'hF, 0);
    apb_write(A_TBL_SEL, 32'h7, 4'hF, 0);
    apb_expect(A_TBL_SEL, 32'h7);
    apb_write(A_TBL_SEL, 32'h108, 4'hF, 0);
    apb_expect(A_TBL_SEL, 32'h108);
    apb_write(A_TBL_SEL, 32'hFFFF_FFFF, 4'hF, 0);
    apb_expect(A_TBL_SEL, 32'h10F);
    apb_write(A_TBL_SEL, 32'h0000_0017, 4'h1, 0);
    apb_expect(A_TBL_SEL, 32'h107);
    apb_write(A_TBL_SEL, 32'h0000_0008, 4'hF, 0);
    apb_expect(A_TBL_SEL, 32'h8);

    $display("-- tables 7 and 8 without hold");
    table_burst(7, 0, 0, 2, 1);
    table_burst(8, 1, 5, 2, 1);
    apb_expect(A_TBL_INDEX, 32'd5);

    $display("-- tables 7 and 8 under hold with the angle stage idle");
    apb_write(A_CTRL, 32'h2, 4'hF, 0);
    table_burst(7, 0, 0, 4, 0);
    apb_expect(A_TBL_INDEX, 32'd4);
    table_burst(7, 1, EL_DIRECTION_WORDS_EXP - 2, 2, 0);
    apb_expect(A_TBL_INDEX, 32'(EL_DIRECTION_WORDS_EXP));
    apb_write(A_TBL_DATA, 32'h1234_5678, 4'hF, 1);
    apb_expect(A_TBL_INDEX, 32'(EL_DIRECTION_WORDS_EXP));
    table_burst(8, 0, EL_DIRECTION_WORDS_EXP, 2, 0);
    table_burst(8, 1, EL_PAIR_WORDS_EXP - 3, 3, 0);
    apb_expect(A_TBL_INDEX, 32'(EL_PAIR_WORDS_EXP));
    apb_write(A_TBL_DATA, 32'h1234_5678, 4'hF, 1);
    apb_expect(A_TBL_INDEX, 32'(EL_PAIR_WORDS_EXP));
    table_burst(8, 0, 16'hFFFF, 1, 1);
    table_burst(7, 0, 16'hFFFF, 1, 1);

    // Check id, index and data on the port, with the byte strobes applied
    expect_table_word(7, 0, 32'hA5A5_5A5A);
    expect_table_word(7, EL_DIRECTION_WORDS_EXP - 1, 32'h0BAD_F00D);
    expect_table_word(8, 0, 32'h8000_0001);
    expect_table_word(8, EL_PAIR_WORDS_EXP - 1, 32'hFFFF_FFFF);
    apb_write(A_TBL_SEL, 32'd8, 4'hF, 0);
    apb_write(A_TBL_INDEX, 32'd1234, 4'hF, 0);
    tbl_seen = 0;
    apb_write(A_TBL_DATA, 32'hDEAD_BEEF, 4'h5, 0);
    if (!tbl_seen || tbl_seen_id !== 4'd8 || tbl_seen_index !== 16'd1234 ||
        tbl_seen_data !== 32'h00AD_00EF)
      fail($sformatf("table 8 word with strobes 0x5 wrote 0x%08h", tbl_seen_data));

    // Refuse IDs past the last table
    table_burst(9, 0, 0, 1, 1);
    table_burst(15, 1, 0, 1, 1);

    $display("-- tables 7 and 8 under hold with frames waiting for the angle stage");
    run_frames(2, 0);
    wait_cycles(600);
    if (busy_view(ANGLE)) fail("angle stage started under hold");
    table_burst(7, 0, 100, 2, 0);
    table_burst(8, 1, 2000, 2, 0);
    apb_write(A_CTRL, 32'h0, 4'hF, 0);
    table_burst(7, 0, 0, 1, 1);

    $display("-- tables 7 and 8 while an angle stage runs");
    wait_idle(10000);
    stage_delay_max = '{30, 10, 400};
    stage_delay_min = '{0, 0, 300};
    run_frames(1, 0);
    while (!st_busy[ANGLE]) @(negedge clk);
    apb_write(A_CTRL, 32'h2, 4'hF, 0);
    table_burst(7, 0, 0, 2, 1);
    table_burst(8, 0, 0, 2, 1);
    apb_expect(A_TBL_INDEX, 32'd0);
    apb_read(A_STATUS, rdata, 0);
    if (rdata[5] !== 1'b1) fail("ANGLE_BUSY low while the stage runs");

    // Accept again once the stage is done under the hold
    while (st_busy[ANGLE]) @(negedge clk);
    wait_cycles(2);
    table_burst(8, 0, 7, 1, 0);
    apb_write(A_CTRL, 32'h0, 4'hF, 0);
    wait_idle(10000);
    stage_delay_max = '{30, 10, 60};
    stage_delay_min = '{0, 0, 0};
    if (cov_el_table_writes == 0 || cov_el_table_refused == 0)
      fail("no accepted or no refused write to tables 7 and 8");
  endtask
