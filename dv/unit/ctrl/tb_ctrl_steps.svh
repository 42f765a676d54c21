// Test steps of the control unit

  // Pull rst_n, axi_rst_n or both low, chosen at random
  task automatic hold_reset();
    int kind = $urandom_range(2, 0);
    rst_n     = (kind == 1);
    axi_rst_n = (kind == 0);
  endtask

  task automatic release_reset();
    rst_n     = 1'b1;
    axi_rst_n = 1'b1;
  endtask

  // Read ID with its setup phase in the last cycle of the block reset, the
  // cycle in which the reset inputs are released, so that its first access
  // cycle is the first cycle after the reset
  task automatic read_after_reset();
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b0;
    apb.paddr   = A_ID;
    apb.pstrb   = 4'h0;
    @(negedge clk);
    apb.penable = 1'b1;
    #1;
    if (apb.pready !== 1'b0) fail("PREADY high in the first access cycle after reset");
    @(negedge clk);
    #1;
    if (apb.pready !== 1'b1 || apb.prdata !== ID_EXP || apb.pslverr !== 1'b0)
      fail("ID read in the first cycle after reset");
    @(negedge clk);
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
  endtask

  task automatic reset_block(input int cycles);
    @(negedge clk);
    hold_reset();
    repeat (cycles) @(negedge clk);
    release_reset();
    read_after_reset();
  endtask

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_idle(input int limit);
    int waited = 0;
    @(negedge clk);
    #3;
    while ((frames_to_send > 0 || st_busy[0] || st_busy[1] || st_busy[2] ||
            acq_queue.size() > 0 || in_flight(
      slot_frame[0]
    ) || in_flight(
      slot_frame[1]
    )) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= limit) fail("frames did not drain");
  endtask

  // Read every register and compare with the reset value
  task automatic check_reset_values();
    for (int a = 0; a <= A_VEL_LAST + 4; a += 4) begin
      reg_info_t info = reg_info(16'(a));
      logic [31:0] rdata;
      apb_read(16'(a), rdata, info.mapped ? 0 : 1);
      if (info.mapped && !(a >= 'h80 && a <= 'hA8) && a != 'h8 && a != 'h30 && rdata !== info.reset) begin
        fail($sformatf("reset value of 0x%03h is 0x%08h, expected 0x%08h", a, rdata, info.reset));
      end
    end
  endtask

  task automatic step_first_cycle_access();
    logic [31:0] rdata;
    $display("-- access in the first cycle after reset");

    // rst_n alone, axi_rst_n alone and both
    for (int kind = 0; kind < 3; kind++) begin
      @(negedge clk);
      rst_n     = (kind == 1);
      axi_rst_n = (kind == 0);
      wait_cycles(2);
      release_reset();
      read_after_reset();
    end

    // Setup phase as the reset inputs fall, access phase in the one cycle of
    // block reset: the access waits and is decided in the first cycle after it
    @(negedge clk);
    hold_reset();
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b0;
    apb.paddr   = A_ID;
    @(negedge clk);
    release_reset();
    apb.penable = 1'b1;
    #1;
    if (apb.pready !== 1'b0) fail("PREADY high in reset");
    @(negedge clk);
    #1;
    if (apb.pready !== 1'b0) fail("PREADY high in the first access cycle after reset");
    @(negedge clk);
    #1;
    if (apb.pready !== 1'b1 || apb.prdata !== ID_EXP || apb.pslverr !== 1'b0)
      fail("ID read held through reset");
    @(negedge clk);
    apb.psel    = 1'b0;
    apb.penable = 1'b0;

    // A write held through reset lands after it on the reset state
    @(negedge clk);
    hold_reset();
    fork
      apb_write(A_IRQ_ENABLE, 32'h15, 4'hF, 0);
      begin
        wait_cycles(4);
        release_reset();
      end
    join
    apb_expect(A_IRQ_ENABLE, 32'h15);
    apb_write(A_IRQ_ENABLE, 32'h0, 4'hF, 0);

    // Reset inputs falling in the setup, first access or second access cycle:
    // only a write not yet decided when the block enters reset lands
    $display("-- reset entered with an access in progress");
    for (int offset = 0; offset < 3; offset++) begin
      apb_write(A_IRQ_ENABLE, 32'h0A, 4'hF, 0);
      fork
        apb_write(A_IRQ_ENABLE, 32'h15, 4'hF, 0);
        begin
          wait_cycles(offset + 1);
          hold_reset();
          wait_cycles(3);
          release_reset();
        end
      join
      apb_expect(A_IRQ_ENABLE, (offset == 0) ? 32'h15 : 32'h0);
    end

    // A read decided as the reset inputs fall returns the value before reset
    apb_write(A_COAL_COUNT, 32'h1234, 4'hF, 0);
    fork
      begin
        apb_read(A_COAL_COUNT, rdata, 0);
        if (rdata !== 32'h1234) fail($sformatf("read decided before reset 0x%08h", rdata));
      end
      begin
        wait_cycles(2);
        hold_reset();
        wait_cycles(2);
        release_reset();
      end
    join
    apb_expect(A_COAL_COUNT, 32'h0);
    apb_write(A_IRQ_ENABLE, 32'h0, 4'hF, 0);
  endtask

  task automatic step_reset_values();
    logic [15:0] unmapped[8] = '{
      16'h044,
      16'h07C,
      16'h0B4,
      16'h0FC,
      16'h180,
      16'h200,
      16'h1000,
      16'hFFFC
    };
    $display("-- reset values and unmapped addresses");
    check_reset_values();
    foreach (unmapped[i]) begin
      logic [31:0] rdata;
      apb_read(unmapped[i], rdata, 1);
      apb_write(unmapped[i], 32'hFFFF_FFFF, 4'hF, 1);
    end
    // Byte offsets are ignored
    apb_expect(16'h002, ID_EXP);
  endtask

  task automatic step_read_only();
    logic [15:0] read_only[5] = '{A_ID, A_STATUS, A_FRAME_NEXT, A_RING_HEAD, A_CNT_FORMAT_ERRORS};
    $display("-- writes to read-only registers");
    foreach (read_only[i]) begin
      apb_write(read_only[i], $urandom, 4'hF, 1);
    end
    for (int a = A_CNT_FIRST; a <= A_CNT_LAST; a += 4) begin
      apb_write(16'(a), $urandom, 4'($urandom), 1);
    end
    apb_expect(A_ID, ID_EXP);
  endtask

  // Random values and strobes into every writable register, before any commit
  task automatic step_read_write();
    logic [15:0] rw[$];
    $display("-- read and write with byte strobes");
    rw = '{
      A_CTRL,
      A_IRQ_ENABLE,
      A_COAL_COUNT,
      A_COAL_TIMEOUT,
      A_RING_BASE_LO,
      A_RING_BASE_HI,
      A_RING_TAIL,
      A_TBL_SEL,
      A_TBL_INDEX
    };
    for (int a = A_N_TX; a <= A_LAST; a += 4) rw.push_back(16'(a));
    for (int a = A_VEL_CTRL; a <= A_VEL_LAST; a += 4) rw.push_back(16'(a));
    for (int round = 0; round < 6; round++) begin
      foreach (rw[i]) begin
        logic [31:0] value = $urandom;
        logic [ 3:0] strb = 4'($urandom);
        if (rw[i] == A_CTRL) begin
          value[0] = 1'b0;
          value[CTRL_SELFTEST_BIT] = 1'b0;
        end
        apb_write(rw[i], value, strb, 0);
        apb_expect(rw[i], read_view(rw[i]));
      end
    end

    // Ring size limits
    for (int v = 0; v < 32; v++) begin
      apb_write(A_RING_SIZE, 32'(v), 4'hF, (v >= 4 && v <= 16) ? 0 : 1);
      apb_expect(A_RING_SIZE, read_view(A_RING_SIZE));
    end
    apb_write(A_RING_SIZE, 32'h1F, 4'h0, 0);
    apb_write(A_RING_SIZE, 32'd6, 4'hF, 0);
    apb_expect(A_RING_SIZE, 32'd6);

    // Back to the reset values for the following steps
    apb_write(A_RING_SIZE, 32'd4, 4'hF, 0);
    foreach (rw[i]) begin
      apb_write(rw[i], reg_info(rw[i]).reset, 4'hF, 0);
    end
    apb_write(A_IRQ_ENABLE, 32'h0, 4'hF, 0);
    check_reset_values();
  endtask

  task automatic table_burst(input int id, input bit set, input int first, input int count,
                             input int expect_err);
    apb_write(A_TBL_SEL, 32'(id) | (32'(set) << 8), 4'hF, 0);
    apb_write(A_TBL_INDEX, 32'(first), 4'hF, 0);
    for (int i = 0; i < count; i++) begin
      apb_write(A_TBL_DATA, $urandom, 4'($urandom), expect_err);
    end
  endtask

  task automatic step_tables();
    $display("-- table writes with auto-increment");
    for (int id = 0; id <= 4; id++) begin
      for (int set = 0; set < 2; set++) begin
        int words = table_words_exp(id);
        table_burst(id, set, 0, 3, 0);
        table_burst(id, set, words - 2, 2, 0);
        apb_expect(A_TBL_INDEX, 32'(words));
        apb_write(A_TBL_DATA, 32'h1234_5678, 4'hF, 1);
        apb_expect(A_TBL_INDEX, 32'(words));
      end
    end
    apb_expect(A_TBL_DATA, 32'h0);

    $display("-- large tables without hold");
    table_burst(7, 0, 0, 2, 1);
    table_burst(5, 0, 0, 2, 1);
    table_burst(6, 1, 0, 2, 1);

    $display("-- large tables under hold with the angle stage idle");
    apb_write(A_CTRL, 32'h2, 4'hF, 0);
    table_burst(5, 0, 0, 4, 0);
    table_burst(5, 1, DIRECTION_WORDS_EXP - 1, 1, 0);
    apb_write(A_TBL_DATA, 32'h0, 4'hF, 1);
    table_burst(6, 0, PAIR_WORDS_EXP - 2, 2, 0);
    apb_expect(A_TBL_INDEX, 32'h0);
    apb_write(A_CTRL, 32'h0, 4'hF, 0);
    table_burst(6, 0, 0, 1, 1);
  endtask

  task automatic write_geometry(input int ntx, input int nloop, input int nsamp, input int nrange,
                                input int expect_err = 0);
    apb_write(A_N_TX, 32'(ntx), 4'hF, expect_err);
    apb_write(A_N_LOOP, 32'(nloop), 4'hF, expect_err);
    apb_write(A_N_SAMP, 32'(nsamp), 4'hF, expect_err);
    apb_write(A_N_RANGE, 32'(nrange), 4'hF, expect_err);
  endtask

  task automatic step_commit();
    int bad[8][4] = '{
      '{0, 8, 16, 16},
      '{13, 8, 16, 16},
      '{4, 0, 16, 16},
      '{4, 129, 16, 16},
      '{4, 8, 15, 16},
      '{4, 8, 258, 16},
      '{4, 8, 16, 0},
      '{4, 8, 16, 257}
    };
    $display("-- commits of bad geometry");
    foreach (bad[i]) begin
      write_geometry(bad[i][0], bad[i][1], bad[i][2], bad[i][3]);
      apb_write(A_CTRL, 32'h1, 4'hF, 1);
      apb_expect(A_STATUS, 32'h0);
    end
    // A commit bit without its byte strobe is no commit
    write_geometry(4, 8, 16, 16);
    apb_write(A_CTRL, 32'h1, 4'h2, 0);
    apb_expect(A_STATUS, 32'h0);

    $display("-- commit, armed set and ring registers");
    apb_write(A_RING_BASE_LO, 32'h1234_5600, 4'hF, 0);
    apb_write(A_RING_BASE_HI, 32'h5A, 4'hF, 0);
    apb_write(A_RING_SIZE, 32'd8, 4'hF, 0);
    apb_write(A_RECIP_NS, 32'd4096, 4'hF, 0);
    apb_write(A_TABLE_SET, 32'd1, 4'hF, 0);
    apb_write(A_RC_BASE0_LO, 32'h1000_0000, 4'hF, 0);
    apb_write(A_RC_BASE1_LO, 32'h2000_0000, 4'hF, 0);
    apb_write(A_DC_BASE0_LO, 32'h3000_0000, 4'hF, 0);
    apb_write(A_DC_BASE1_LO, 32'h4000_0000, 4'hF, 0);
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    apb_expect(A_STATUS, 32'h3);
    apb_write(A_N_TX, 32'd5, 4'hF, 1);
    apb_write(A_CFAR_SCALE, 32'd5, 4'h1, 1);
    apb_expect(A_N_TX, 32'd4);
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    apb_write(A_RING_BASE_LO, 32'h0, 4'hF, 1);
    apb_write(A_RING_BASE_HI, 32'h0, 4'hF, 1);
    apb_write(A_RING_SIZE, 32'd5, 4'hF, 1);
    apb_expect(A_RING_SIZE, 32'd8);
    apb_write(A_RING_TAIL, 32'h55, 4'hF, 0);
    apb_write(A_CTRL, 32'h0, 4'hF, 0);
    apb_expect(A_STATUS, 32'h3);
  endtask

  // Frames flow with random stage times while software reads and writes
  task automatic run_frames(input int count, input int apb_ops);
    frames_to_send = count;
    ingest_auto = 1;
    fork
      begin
        // Sample after the model so that it has seen the admission
        while (frames_to_send > 0) begin
          @(negedge clk);
          #3;
          if (acq.grant && !acq.req_generated) frames_to_send--;
        end
      end
      begin
        for (int i = 0; i < apb_ops && frames_to_send > 0; i++) begin
          random_apb_op();
        end
      end
    join
    ingest_auto = 0;
  endtask

  task automatic random_apb_op();
    int kind = $urandom_range(11, 0);
    logic [31:0] rdata;
    case (kind)
      0, 1: apb_read(A_STATUS, rdata);
      2: apb_read($urandom_range(3, 0) == 0 ? A_CNT_FORMAT_ERRORS :
                  16'(A_CNT_FIRST + 4 * $urandom_range(10, 0)), rdata);
      3: apb_write(16'(A_N_TX + 4 * $urandom_range(7, 4)), $urandom, 4'($urandom));
      4: apb_write(A_TABLE_SET, 32'($urandom_range(1, 0)), 4'hF);
      5: apb_write(A_CTRL, 32'h1, 4'hF);
      6: begin
        apb_write(A_TBL_SEL, 32'($urandom_range(4, 0)) | (32'($urandom_range(1, 0)) << 8), 4'hF);
        apb_write(A_TBL_INDEX, 32'($urandom_range(8, 0)), 4'hF);
        apb_write(A_TBL_DATA, $urandom, 4'hF);
      end
      7: apb_write(A_IRQ_STATUS, $urandom, 4'($urandom));
      8: apb_write(A_ERR_STATUS, $urandom, 4'($urandom));
      9: apb_write(16'(A_VEL_CTRL + 4 * $urandom_range(7, 0)), $urandom, 4'($urandom));
      10: begin
        logic [31:0] value = $urandom;
        value[11:8] = 4'($urandom_range(9, 2));
        apb_write(16'(A_DMLE_CTRL + 4 * $urandom_range(3, 0)), value, 4'($urandom));
      end
      11: begin
        int id = $urandom_range(8, 5);
        int last = table_words_exp(id) - 1;
        apb_write(A_CTRL, 32'h2, 4'hF);
        apb_write(A_TBL_SEL, 32'(id) | (32'($urandom_range(1, 0)) << 8), 4'hF);
        apb_write(A_TBL_INDEX, 32'($urandom_range(1, 0) ? $urandom_range(last + 1, last - 1) :
                                   $urandom_range(3, 0)), 4'hF);
        apb_write(A_TBL_DATA, $urandom, 4'($urandom));
        apb_write(A_CTRL, 32'h0, 4'hF);
      end
      default: apb_read(A_IRQ_STATUS, rdata);
    endcase
  endtask

  task automatic step_frames();
    logic [31:0] rdata;
    $display("-- four frames on one commit");
    run_frames(4, 0);
    wait_idle(5000);
    apb_expect(A_FRAME_NEXT, 32'd4);
    apb_expect(A_CNT_FIRST, 32'd4);

    $display("-- geometry change at an odd frame");
    run_frames(1, 0);
    while (m_frames < 5) @(negedge clk);
    write_geometry(8, 64, 128, 128);
    apb_write(A_RECIP_NS, 32'd512, 4'hF, 0);
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    run_frames(4, 0);
    wait_idle(5000);
    if (f_ctx[5].n_tx !== 4'd8 || f_ctx[8].n_tx !== 4'd8 || f_ctx[4].n_tx !== 4'd4) begin
      fail("geometry change did not take effect at frame 5");
    end

    $display("-- frames with aborts, slow angle stages and random register traffic");
    abort_percent   = 25;
    stage_delay_max = '{40, 8, 200};
    ingest_gap_max  = 4;
    events_random   = 1;
    run_frames(30, 1000);
    wait_idle(20000);

    // Leave a set that passes the commit check for the steps that follow
    disarm();
    apb_write(A_DMLE_CTRL, 32'h0800, 4'hF, 0);
    apb_write(A_VEL_CTRL, VEL_CTRL_RESET_EXP, 4'hF, 0);
    events_random = 0;
    ev_drive = '0;
    abort_percent = 0;
    stage_delay_max = '{30, 10, 60};
    ingest_gap_max = 20;
  endtask

  // Drive a frame start so that its admission falls in a chosen access phase
  task automatic admit_during_write(input logic [15:0] addr, input logic [31:0] value,
                                    input int expect_err, input bit generated = 0);
    logic [31:0] rdata;
    logic err;
    @(negedge clk);
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b1;
    apb.paddr   = addr;
    apb.pwdata  = value;
    apb.pstrb   = 4'hF;
    @(negedge clk);
    apb.penable = 1'b1;
    manual_req  = 1'b1;
    manual_generated = generated;
    acq.req     = 1'b1;
    acq.req_generated = generated;
    #1;
    if (acq.grant !== 1'b1) fail("admission did not fall in the first access cycle");
    @(negedge clk);
    manual_req = 1'b0;
    manual_generated = 1'b0;
    acq.req    = 1'b0;
    acq.req_generated = 1'b0;
    #1;
    if (apb.pready !== 1'b1) fail("no PREADY in the second access cycle");
    if (apb.pslverr !== expect_err[0])
      fail($sformatf("write 0x%03h in the admission cycle: PSLVERR %0b", addr, apb.pslverr));
    @(negedge clk);
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    rdata       = '0;
    err         = 0;
  endtask

  // Let one frame take an armed set so that the pending set is writable
  task automatic disarm();
    if (m_armed) begin
      run_frames(1, 0);
      wait_idle(5000);
    end
  endtask

  task automatic step_same_cycle();
    logic [31:0] rdata;
    $display("-- pending write in the admission cycle while armed");
    disarm();
    write_geometry(2, 16, 32, 32);
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    admit_during_write(A_N_TX, 32'd3, 1);
    wait_idle(5000);
    apb_expect(A_N_TX, 32'd2);
    if (f_ctx[m_frames-1].n_tx !== 4'd2) fail("admission did not take the armed set");

    $display("-- commit in the admission cycle");
    apb_write(A_N_TX, 32'd6, 4'hF, 0);
    admit_during_write(A_CTRL, 32'h1, 0);
    apb_read(A_STATUS, rdata, 0);
    if (!m_armed) fail("commit in the admission cycle did not arm");
    if (f_ctx[m_frames-1].n_tx !== 4'd2)
      fail("commit in the admission cycle changed that admission");
    wait_idle(5000);
    run_frames(1, 0);
    wait_idle(5000);
    if (f_ctx[m_frames-1].n_tx !== 4'd6)
      fail($sformatf(
           "armed set not taken by the following admission: frame %0d n_tx %0d armed %0b",
           m_frames - 1,
           f_ctx[m_frames-1].n_tx,
           m_armed
           ));

    $display("-- pending write in the admission cycle while not armed");
    admit_during_write(A_N_TX, 32'd7, 0);
    wait_idle(5000);
    apb_expect(A_N_TX, 32'd7);
    if (f_ctx[m_frames-1].n_tx !== 4'd6) fail("unarmed write changed the admitted set");

    $display("-- table write in the admission cycle of a frame naming its set");
    apb_write(A_TABLE_SET, 32'd0, 4'hF, 0);
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    apb_write(A_TBL_SEL, 32'h0, 4'hF, 0);
    apb_write(A_TBL_INDEX, 32'd5, 4'hF, 0);
    stage_delay_max = '{200, 10, 60};
    admit_during_write(A_TBL_DATA, 32'hCAFE, 0);
    apb_write(A_TBL_DATA, 32'hBEEF, 4'hF, 1);
    apb_write(A_TBL_SEL, 32'h100, 4'hF, 0);
    apb_write(A_TBL_DATA, 32'hBEEF, 4'hF, 0);
    wait_idle(5000);
    apb_write(A_TBL_SEL, 32'h0, 4'hF, 0);
    apb_write(A_TBL_DATA, 32'hBEEF, 4'hF, 0);
    stage_delay_max = '{30, 10, 60};
  endtask

  task automatic step_angle_hold();
    logic [31:0] rdata;
    $display("-- angle hold stops angle starts");
    apb_write(A_CTRL, 32'h2, 4'hF, 0);
    run_frames(2, 0);
    wait_cycles(600);
    if (st_busy[ANGLE] || busy_view(ANGLE)) fail("angle stage started under hold");
    apb_read(A_STATUS, rdata, 0);
    if (rdata[5] !== 1'b0) fail("ANGLE_BUSY under hold");
    table_burst(5, 0, 0, 2, 0);
    table_burst(6, 0, 10, 2, 0);
    apb_write(A_CTRL, 32'h0, 4'hF, 0);

    $display("-- large-table write while an angle stage runs");
    stage_delay_max = '{30, 10, 400};
    stage_delay_min = '{0, 0, 300};
    while (!st_busy[ANGLE]) @(negedge clk);
    apb_write(A_CTRL, 32'h2, 4'hF, 0);
    table_burst(5, 0, 0, 1, 1);
    apb_read(A_STATUS, rdata, 0);
    if (rdata[5] !== 1'b1) fail("ANGLE_BUSY low while the stage runs");
    apb_write(A_CTRL, 32'h0, 4'hF, 0);
    wait_idle(10000);

    // With detection fixed at three cycles its done falls in cycle s + 4 after
    // a start in cycle s, and the angle start decision in cycle s + 5
    $display("-- hold set in the cycle of the angle start decision");
    stage_delay_max = '{30, 3, 60};
    stage_delay_min = '{0, 3, 0};
    for (int early = 0; early < 2; early++) begin
      int angle_before = st_next[ANGLE];
      run_frames(1, 0);
      do begin
        @(negedge clk);
        #2;
      end while (!st_start[DETECT]);
      wait_cycles(early ? 2 : 3);
      apb_write(A_CTRL, 32'h2, 4'hF, 0);
      wait_cycles(4);
      if (early == 0 && st_next[ANGLE] == angle_before)
        fail("hold set with the start decision stopped the stage");
      if (early == 1 && st_next[ANGLE] != angle_before)
        fail("hold set before the start decision did not stop the stage");
      apb_write(A_CTRL, 32'h0, 4'hF, 0);
      wait_idle(5000);
    end
    stage_delay_max = '{30, 10, 60};
    stage_delay_min = '{0, 0, 0};
  endtask

  // Drive one set of events for one cycle, optionally with a W1C write in the same cycle
  task automatic pulse_events(input events_t e);
    @(negedge clk);
    ev_drive = e;
    @(negedge clk);
    ev_drive = '0;
  endtask

  task automatic step_interrupts();
    events_t e;
    logic [31:0] rdata;
    $display("-- interrupt status, enable and W1C");
    apb_write(A_IRQ_STATUS, 32'h1F, 4'hF, 0);
    apb_write(A_ERR_STATUS, ERR_ALL, 4'hF, 0);
    apb_write(A_IRQ_ENABLE, 32'h1F, 4'hF, 0);
    apb_expect(A_IRQ_STATUS, 32'h0);

    e = '0;
    e.records_irq = 1;
    pulse_events(e);
    apb_expect(A_IRQ_STATUS, 32'h1);
    if (irq !== 1'b1) fail("irq low with RECORDS enabled");
    apb_write(A_IRQ_ENABLE, 32'h1E, 4'hF, 0);
    if (irq !== 1'b0) fail("irq high with RECORDS disabled");
    apb_write(A_IRQ_STATUS, 32'h1, 4'hF, 0);
    apb_expect(A_IRQ_STATUS, 32'h0);

    // ERROR on a 0 to 1 change only
    e = '0;
    e.snap_read_error = 1;
    pulse_events(e);
    apb_expect(A_ERR_STATUS, 32'h10);
    apb_expect(A_IRQ_STATUS, 32'h8);
    apb_write(A_IRQ_STATUS, 32'h8, 4'hF, 0);
    pulse_events(e);
    apb_expect(A_IRQ_STATUS, 32'h0);

    // Clear and event in the same cycle: the event wins
    $display("-- W1C against events in the same cycle");
    for (int i = 0; i < 40; i++) begin
      fork
        apb_write(i % 2 ? A_ERR_STATUS : A_IRQ_STATUS, ERR_ALL, 4'hF, 0);
        begin
          wait_cycles(2);
          e = $bits(events_t)'({$urandom, $urandom});
          e.clip = '0;
          ev_drive = e;
          @(negedge clk);
          ev_drive = '0;
        end
      join
      apb_read(A_IRQ_STATUS, rdata, 0);
      apb_read(A_ERR_STATUS, rdata, 0);
    end
    fork
      apb_write(A_CLIP_FLAGS, 32'hFFFF, 4'h3, 0);
      begin
        wait_cycles(2);
        ev_drive.clip = 16'h8001;
        @(negedge clk);
        ev_drive = '0;
      end
    join
    apb_expect(A_CLIP_FLAGS, 32'h8001);
    apb_write(A_CLIP_FLAGS, 32'h8001, 4'h1, 0);
    apb_expect(A_CLIP_FLAGS, 32'h8000);

    $display("-- counter read in its update cycle");
    fork
      apb_read(16'(A_CNT_FIRST + 4 * C_LINES), rdata, 0);
      begin
        wait_cycles(2);
        ev_drive.line_done = 1;
        @(negedge clk);
        ev_drive = '0;
      end
    join

    $display("-- overflow counts saturate");
    @(negedge clk);
    ev_drive.doppler_overflow = 1;
    ev_drive.doppler_overflow_slot = 1'b1;
    ev_drive.range_overflow = 1;
    ev_drive.range_overflow_slot = 1'b0;
    repeat (65540) @(negedge clk);
    ev_drive = '0;
    @(negedge clk);
    if (cfg.fstat[1].doppler_overflow_count !== 16'hFFFF)
      fail("Doppler overflow count did not saturate");
    if (cfg.fstat[0].range_overflow_count !== 16'hFFFF)
      fail("range overflow count did not saturate");
    apb_write(A_IRQ_ENABLE, 32'h0, 4'hF, 0);
  endtask

  // Frames on alternating formats, two of them in flight, each checked
  // against the format committed before it
  task automatic step_cube_format();
    bit   commit_before[8] = '{1, 0, 1, 1, 0, 1, 1, 1};
    bit   format       [8] = '{1, 1, 0, 1, 1, 0, 1, 0};
    int   first;
    logic [31:0] rdata;
    $display("-- cube format committed per frame, two frames in flight");
    disarm();
    wait_idle(5000);
    first = m_frames;
    stage_delay_max = '{60, 10, 120};
    for (int i = 0; i < 8; i++) begin
      if (commit_before[i]) begin
        while (m_armed) @(negedge clk);
        apb_write(A_CUBE_FORMAT, 32'hFFFF_FFFE | 32'(format[i]), 4'hF, 0);
        apb_expect(A_CUBE_FORMAT, 32'(format[i]));
        apb_write(A_CTRL, 32'h1, 4'hF, 0);
        apb_write(A_CUBE_FORMAT, 32'(!format[i]), 4'hF, 1);
        apb_expect(A_CUBE_FORMAT, 32'(format[i]));
      end
      run_frames(1, 0);
      @(posedge clk);
      #1;
      if (cfg.ctx[(first+i)%2].cube_bfp !== format[i]) begin
        fail($sformatf(
             "frame %0d context format %0b, expected %0b",
             first + i,
             cfg.ctx[(first+i)%2].cube_bfp,
             format[i]
             ));
      end
    end
    wait_idle(10000);
    for (int i = 0; i < 8; i++) begin
      if (f_ctx[first+i].cube_bfp !== format[i]) begin
        fail($sformatf("frame %0d took format %0b, expected %0b", first + i,
                       f_ctx[first+i].cube_bfp, format[i]));
      end
    end
    stage_delay_max = '{30, 10, 60};

    $display("-- cube format write in the admission cycle while armed");
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    admit_during_write(A_CUBE_FORMAT, 32'h1, 1);
    wait_idle(5000);
    apb_expect(A_CUBE_FORMAT, 32'h0);
    if (f_ctx[m_frames-1].cube_bfp !== 1'b0) fail("format write in the admission cycle took effect");
    apb_write(A_CUBE_FORMAT, 32'h1, 4'hE, 0);
    apb_expect(A_CUBE_FORMAT, 32'h0);
    apb_read(A_STATUS, rdata, 0);
  endtask

  // Format errors of tiles and snapshots, alone and in one cycle
  task automatic step_format_errors();
    events_t     e;
    logic [31:0] count;
    $display("-- format error counter, ERR_STATUS.FORMAT and frame status");
    apb_write(A_IRQ_STATUS, 32'h1F, 4'hF, 0);
    apb_write(A_ERR_STATUS, ERR_ALL, 4'hF, 0);
    apb_read(A_CNT_FORMAT_ERRORS, count, 0);
    if (cfg.fstat[0].format_error !== 1'b0 || cfg.fstat[1].format_error !== 1'b0)
      fail("format error in the frame status before any event");

    // Tile and snapshot in one cycle: both counted, one ERROR interrupt
    e = '0;
    e.tile_format_error = 1;
    e.tile_format_error_slot = 1'b0;
    e.snap_format_error = 1;
    pulse_events(e);
    count += 2;
    apb_expect(A_CNT_FORMAT_ERRORS, count);
    apb_expect(A_ERR_STATUS, 32'(1 << E_FORMAT));
    apb_expect(A_IRQ_STATUS, 32'h8);
    if (cfg.fstat[0].format_error !== 1'b1 || cfg.fstat[1].format_error !== 1'b0)
      fail("tile format error of slot 0 not in the frame status of slot 0 alone");

    // A snapshot format error while the bit is set: counted, no new interrupt
    apb_write(A_IRQ_STATUS, 32'h8, 4'hF, 0);
    e = '0;
    e.snap_format_error = 1;
    pulse_events(e);
    count += 1;
    apb_expect(A_CNT_FORMAT_ERRORS, count);
    apb_expect(A_IRQ_STATUS, 32'h0);
    if (cfg.fstat[1].format_error !== 1'b0) fail("snapshot format error set the frame status");

    // A tile format error of slot 1 after a clear: bit and interrupt again
    apb_write(A_ERR_STATUS, 32'(1 << E_FORMAT), 4'hF, 0);
    apb_expect(A_ERR_STATUS, 32'h0);
    e = '0;
    e.tile_format_error = 1;
    e.tile_format_error_slot = 1'b1;
    pulse_events(e);
    count += 1;
    apb_expect(A_CNT_FORMAT_ERRORS, count);
    apb_expect(A_ERR_STATUS, 32'(1 << E_FORMAT));
    apb_expect(A_IRQ_STATUS, 32'h8);
    if (cfg.fstat[1].format_error !== 1'b1) fail("tile format error of slot 1 not in its frame status");

    // Both events in every cycle for a while
    @(negedge clk);
    ev_drive.tile_format_error = 1;
    ev_drive.snap_format_error = 1;
    repeat (37) begin
      @(negedge clk);
      ev_drive.tile_format_error_slot = 1'($urandom);
    end
    ev_drive = '0;
    count += 74;
    apb_expect(A_CNT_FORMAT_ERRORS, count);

    // The next admission to each slot clears its flag
    run_frames(2, 0);
    wait_idle(5000);
    if (cfg.fstat[0].format_error !== 1'b0 || cfg.fstat[1].format_error !== 1'b0)
      fail("admission did not clear the format error of the frame status");
    apb_write(A_IRQ_STATUS, 32'h1F, 4'hF, 0);
    apb_write(A_ERR_STATUS, ERR_ALL, 4'hF, 0);
  endtask

  // Expect the DDM fields of one frame's context
  task automatic expect_ddm_context(input int n, input bit ddm, input int ntx, input int nddm,
                                    input logic [15:0] weak_factor);
    if (f_ctx[n].ddm !== ddm || f_ctx[n].n_tx !== 4'(ntx) || f_ctx[n].n_ddm !== 4'(nddm) ||
        f_ctx[n].ddm_weak !== weak_factor) begin
      fail($sformatf(
           "frame %0d context DDM %0b N_TX %0d N_DDM %0d DDM_WEAK 0x%04h, expected %0b %0d %0d 0x%04h",
           n,
           f_ctx[n].ddm,
           f_ctx[n].n_tx,
           f_ctx[n].n_ddm,
           f_ctx[n].ddm_weak,
           ddm,
           ntx,
           nddm,
           weak_factor
           ));
    end
  endtask

  task automatic expect_armed(input bit armed, input string what);
    logic [31:0] rdata;
    apb_read(A_STATUS, rdata, 0);
    if (rdata[1] !== armed) fail($sformatf("STATUS.ARMED %0b %s", rdata[1], what));
  endtask

  // MIMO_MODE, N_DDM and DDM_WEAK: fields, strobes and the armed rule
  task automatic step_ddm_registers();
    $display("-- DDM registers: fields and byte strobes");
    disarm();
    wait_idle(5000);
    apb_write(A_MIMO_MODE, 32'h0, 4'hF, 0);
    apb_write(A_MIMO_MODE, 32'hFFFF_FFFF, 4'hE, 0);
    apb_expect(A_MIMO_MODE, 32'h0);
    apb_write(A_MIMO_MODE, 32'hFFFF_FFFF, 4'h1, 0);
    apb_expect(A_MIMO_MODE, 32'h1);
    apb_write(A_MIMO_MODE, 32'h0000_0002, 4'hF, 0);
    apb_expect(A_MIMO_MODE, 32'h0);

    apb_write(A_N_DDM, 32'h3, 4'hF, 0);
    apb_write(A_N_DDM, 32'hFFFF_FFF5, 4'hE, 0);
    apb_expect(A_N_DDM, 32'h3);
    apb_write(A_N_DDM, 32'hFFFF_FFF5, 4'h1, 0);
    apb_expect(A_N_DDM, 32'h5);
    apb_write(A_N_DDM, 32'h0000_00F0, 4'hF, 0);
    apb_expect(A_N_DDM, 32'h0);

    apb_write(A_DDM_WEAK, 32'h0400, 4'hF, 0);
    apb_write(A_DDM_WEAK, 32'hFFFF_ABCD, 4'h1, 0);
    apb_expect(A_DDM_WEAK, 32'h04CD);
    apb_write(A_DDM_WEAK, 32'h1234_5678, 4'h2, 0);
    apb_expect(A_DDM_WEAK, 32'h56CD);
    apb_write(A_DDM_WEAK, 32'hFFFF_FFFF, 4'hC, 0);
    apb_expect(A_DDM_WEAK, 32'h56CD);
    apb_write(A_DDM_WEAK, 32'hFFFF_FFFF, 4'hF, 0);
    apb_expect(A_DDM_WEAK, 32'hFFFF);

    $display("-- DDM registers refused while armed");
    write_geometry(6, 4, 8, 8);
    apb_write(A_MIMO_MODE, 32'h1, 4'hF, 0);
    apb_write(A_N_DDM, 32'h2, 4'hF, 0);
    apb_write(A_DDM_WEAK, 32'h0180, 4'hF, 0);
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    expect_armed(1, "after a DDM commit");
    apb_write(A_MIMO_MODE, 32'h0, 4'hF, 1);
    apb_write(A_N_DDM, 32'h4, 4'hF, 1);
    apb_write(A_DDM_WEAK, 32'h0200, 4'h1, 1);
    apb_write(A_DDM_WEAK, 32'h0, 4'h0, 1);
    apb_expect(A_MIMO_MODE, 32'h1);
    apb_expect(A_N_DDM, 32'h2);
    apb_expect(A_DDM_WEAK, 32'h0180);
    run_frames(1, 0);
    expect_armed(0, "after the admission");
    expect_ddm_context(m_frames - 1, 1, 6, 2, 16'h0180);
    apb_write(A_N_DDM, 32'h4, 4'hF, 0);
    apb_expect(A_N_DDM, 32'h4);
    wait_idle(5000);
  endtask

  // Every N_TX and N_DDM in both modes, each accepted set taken by one frame
  task automatic step_ddm_commit_check();
    int accepted = 0;
    int refused = 0;
    $display("-- commit check of every N_TX and N_DDM in TDM and DDM");
    write_geometry(4, 4, 8, 8);
    for (int ddm = 0; ddm < 2; ddm++) begin
      apb_write(A_MIMO_MODE, 32'(ddm), 4'hF, 0);
      for (int ntx = 0; ntx < 16; ntx++) begin
        apb_write(A_N_TX, 32'(ntx), 4'hF, 0);
        for (int nddm = 0; nddm < 16; nddm++) begin
          logic [15:0] weak_factor = 16'($urandom);
          bit ok = (ntx >= 1) && (ntx <= 12) &&
                   (ddm == 0 || ((ntx >= 2) && (nddm >= 1) && (nddm <= ntx - 1)));
          apb_write(A_N_DDM, 32'(nddm), 4'hF, 0);
          apb_write(A_DDM_WEAK, 32'(weak_factor), 4'hF, 0);
          apb_write(A_CTRL, 32'h1, 4'hF, ok ? 0 : 1);
          expect_armed(ok, $sformatf("after a commit of DDM %0d N_TX %0d N_DDM %0d", ddm, ntx, nddm));
          if (ok) begin
            accepted++;
            run_frames(1, 0);
            expect_ddm_context(m_frames - 1, 1'(ddm), ntx, nddm, weak_factor);
          end else begin
            refused++;
          end
        end
      end
    end
    wait_idle(10000);
    $display("   %0d commits accepted, %0d refused", accepted, refused);
    if (accepted != 12 * 16 + 66 || refused != 2 * 256 - accepted)
      fail("commit check counts differ from the limits");

    // The frame after the last accepted set keeps it without a commit
    run_frames(1, 0);
    wait_idle(5000);
    if (!same_set(f_ctx[m_frames-1], f_ctx[m_frames-2])) fail("a frame without a commit changed its set");
  endtask

  // A commit decided while a frame start waits for its slot reaches that frame
  task automatic step_ddm_waiting_frame();
    int first;
    logic [15:0] weak_factor = 16'($urandom);
    bit waited = 0;
    $display("-- DDM commit while a frame start waits for its slot");
    wait_idle(10000);
    apb_write(A_MIMO_MODE, 32'h0, 4'hF, 0);
    write_geometry(4, 4, 8, 8);
    apb_write(A_N_DDM, 32'h1, 4'hF, 0);
    apb_write(A_DDM_WEAK, 32'h0400, 4'hF, 0);
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    first = m_frames;
    stage_delay_min = '{0, 0, 300};
    stage_delay_max = '{30, 10, 400};
    fork
      run_frames(3, 0);
      begin
        // Frame first + 2 requests while frame first still holds its slot
        do begin
          @(negedge clk);
          #3;
        end while (!(m_frames == first + 2 && acq.req && !acq.grant));
        wait_cycles(4);
        #3;
        waited = (m_frames == first + 2) && acq.req && in_flight(first);
        if (!waited) fail("the frame start did not wait for its slot");
        apb_write(A_MIMO_MODE, 32'h1, 4'hF, 0);
        apb_write(A_N_TX, 32'd8, 4'hF, 0);
        apb_write(A_N_DDM, 32'd5, 4'hF, 0);
        apb_write(A_DDM_WEAK, 32'(weak_factor), 4'hF, 0);
        apb_write(A_CTRL, 32'h1, 4'hF, 0);
        if (m_frames != first + 2 || !acq.req)
          fail("the waiting frame was admitted before the commit was decided");
      end
    join
    expect_armed(0, "after the waiting frame was admitted");
    expect_ddm_context(first, 0, 4, 1, 16'h0400);
    expect_ddm_context(first + 1, 0, 4, 1, 16'h0400);
    expect_ddm_context(first + 2, 1, 8, 5, weak_factor);
    if (cfg.ctx[(first+2)%2].ddm !== 1'b1 || cfg.ctx[(first+2)%2].n_ddm !== 4'd5 ||
        cfg.ctx[(first+2)%2].ddm_weak !== weak_factor || cfg.ctx[(first+1)%2].ddm !== 1'b0)
      fail("slot contexts of a TDM and a DDM frame in flight");
    wait_idle(10000);
    stage_delay_min = '{0, 0, 0};
    stage_delay_max = '{30, 10, 60};

    $display("-- TDM commit in the admission cycle goes to the following frame");
    apb_write(A_MIMO_MODE, 32'h0, 4'hF, 0);
    admit_during_write(A_CTRL, 32'h1, 0);
    expect_armed(1, "after a commit in the admission cycle");
    expect_ddm_context(m_frames - 1, 1, 8, 5, weak_factor);
    wait_idle(5000);
    run_frames(1, 0);
    wait_idle(5000);
    expect_ddm_context(m_frames - 1, 0, 8, 5, weak_factor);
  endtask

  task automatic step_reset_traffic();
    bit stop_traffic = 0;
    $display("-- reset in mid-traffic");
    abort_percent = 20;
    events_random = 1;
    frames_to_send = 20;
    ingest_auto = 1;
    fork
      begin
        while (!stop_traffic) random_apb_op();
      end
      begin
        wait_cycles($urandom_range(1500, 300));
        stop_traffic = 1;
      end
    join

    // Reset with frames and events in flight and a write held in its access phase
    fork
      apb_write(A_IRQ_ENABLE, 32'h1F, 4'hF, 0);
      begin
        wait_cycles(1);
        hold_reset();
        events_random = 0;
        ev_drive = '0;
        ring_head_drive = '0;
        ingest_auto = 0;
        frames_to_send = 0;
        wait_cycles(3);
        release_reset();
      end
    join
    abort_percent = 0;
    apb_expect(A_IRQ_ENABLE, 32'h1F);
    apb_write(A_IRQ_ENABLE, 32'h0, 4'hF, 0);
    check_reset_values();
    write_geometry(3, 4, 8, 8);
    apb_write(A_CTRL, 32'h1, 4'hF, 0);
    run_frames(3, 0);
    wait_idle(5000);
    apb_expect(A_FRAME_NEXT, 32'd3);
  endtask
