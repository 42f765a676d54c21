// Memory engine testbench

`timescale 1ns / 1ps

module tb_mem;
  import mrs_pkg::*;
  import mem_tb_pkg::*;

  logic clk;
  logic rst_n_in;
  logic axi_rst_n;
  logic core_rst_n;

  string  test_name;
  bit     bfp_run;
  int     cycles;
  longint refusal_pulses;
  int     resets_block;
  int     resets_axi;
  int     resets_both;

  mrs_cfg_if cfg ();
  mrs_evt_if evt ();
  mrs_axi_if axi ();
  mrs_wr_if rc_wr ();
  mrs_wr_if dc_wr ();
  mrs_wr_if ring_wr ();
  mrs_rd_if tile_rd ();
  mrs_rd_if snap_rd ();
  mrs_sig_if sig ();

  logic ring_sig_clear;
  logic ring_sig_clear_slot;

  assign core_rst_n = rst_n_in & axi_rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  mrs_mem u_dut (
    .clk      (clk),
    .rst_n    (core_rst_n),
    .axi_rst_n(axi_rst_n),
    .cfg      (cfg),
    .rc_wr    (rc_wr),
    .tile_rd  (tile_rd),
    .dc_wr    (dc_wr),
    .snap_rd  (snap_rd),
    .ring_wr  (ring_wr),
    .evt      (evt),
    .axi      (axi),
    .sig      (sig)
  );

  mem_axi_model u_model (
    .clk      (clk),
    .rst_n    (core_rst_n),
    .axi_rst_n(axi_rst_n),
    .axi      (axi)
  );

  mem_wr_client #(
      .ID(ID_RC_WRITE)
  ) u_rc (
    .clk           (clk),
    .rst_n         (core_rst_n),
    .cfg           (cfg),
    .wr            (rc_wr),
    .sig_clear     (sig.rc_clear),
    .sig_clear_slot(sig.rc_clear_slot),
    .sig_value     (sig.rc_sig)
  );

  mem_wr_client #(
      .ID(ID_DC_WRITE)
  ) u_dc (
    .clk           (clk),
    .rst_n         (core_rst_n),
    .cfg           (cfg),
    .wr            (dc_wr),
    .sig_clear     (sig.dc_clear),
    .sig_clear_slot(sig.dc_clear_slot),
    .sig_value     (sig.dc_sig)
  );

  mem_wr_client #(
      .ID(ID_RING_WRITE)
  ) u_ring (
    .clk           (clk),
    .rst_n         (core_rst_n),
    .cfg           (cfg),
    .wr            (ring_wr),
    .sig_clear     (ring_sig_clear),
    .sig_clear_slot(ring_sig_clear_slot),
    .sig_value     (sig.rc_sig)
  );

  mem_rd_client #(
      .ID(ID_TILE_READ)
  ) u_tile (
    .clk  (clk),
    .rst_n(core_rst_n),
    .cfg  (cfg),
    .rd   (tile_rd)
  );

  mem_rd_client #(
      .ID(ID_SNAP_READ)
  ) u_snap (
    .clk  (clk),
    .rst_n(core_rst_n),
    .cfg  (cfg),
    .rd   (snap_rd)
  );

  // Count cycles between edges, refusal pulses, and cycles with transfers of
  // both formats in the engine, overall and per client
  always @(negedge clk) begin
    cycle++;
  end

  always @(posedge clk) begin
    int formats[2];
    if (core_rst_n && evt.owner_refused) begin
      refusal_pulses++;
    end
    formats = '{0, 0};
    for (int i = 0; i < 5; i++) begin
      formats[0] += pending_format[i][0];
      formats[1] += pending_format[i][1];
      if (pending_format[i][0] != 0 && pending_format[i][1] != 0) begin
        mixed_client_cycles[i]++;
      end
    end
    if (formats[0] != 0 && formats[1] != 0) begin
      mixed_cycles++;
    end
  end

  // Pick bases in separate regions, with the other slot's fields set apart
  task automatic setup_layout();
    for (int s = 0; s < 2; s++) begin
      rc_base[s] = (longint'(1 + s) << 36) | (longint'($urandom_range(1 << 20)) << 12);
      dc_base[s] = (longint'(3 + s) << 36) | (longint'($urandom_range(1 << 20)) << 12);
    end
    ring_size_log = rand_range(RING_SIZE_LOG_MIN, RING_SIZE_LOG_MAX);
    // Align the ring to twice its size, so that an entry bit past the size shows
    ring_base = (longint'(15) << 36) | (longint'($urandom_range(1 << 14)) << (6 + ring_size_log));
    for (int s = 0; s < 2; s++) begin
      cfg.ctx[s]          = '0;
      cfg.ctx[s].rc_base0 = 28'($urandom);
      cfg.ctx[s].rc_base1 = 28'($urandom);
      cfg.ctx[s].dc_base0 = 28'($urandom);
      cfg.ctx[s].dc_base1 = 28'($urandom);
      cfg.fstat[s]        = '0;
    end
    cfg.ctx[0].rc_base0 = 28'(rc_base[0] >> 12);
    cfg.ctx[1].rc_base1 = 28'(rc_base[1] >> 12);
    cfg.ctx[0].dc_base0 = 28'(dc_base[0] >> 12);
    cfg.ctx[1].dc_base1 = 28'(dc_base[1] >> 12);
    cfg.ring_base       = 35'(ring_base >> 5);
    cfg.ring_size_log   = 5'(ring_size_log);
    cfg.configured      = 1'b1;
    cfg.ring_tail       = '0;
    cfg.coal_count      = '0;
    cfg.coal_timeout    = '0;
    $display("[%0d] layout: RC 0x%0h 0x%0h, DC 0x%0h 0x%0h, ring 0x%0h of 2^%0d", cycle,
             rc_base[0], rc_base[1], dc_base[0], dc_base[1], ring_base, ring_size_log);
  endtask

  // Give writers one slot and readers the other. Owners change between clock
  // edges, so that no client sees half of a change.
  task automatic set_owners(bit flip);
    @(negedge clk);
    cfg.rc_owner[flip]  = OWNER_INGEST;
    cfg.rc_owner[!flip] = OWNER_DOPPLER;
    cfg.dc_owner[flip]  = OWNER_DOPPLER;
    cfg.dc_owner[!flip] = OWNER_ANGLE;
    @(posedge clk);
  endtask

  task automatic set_random_owners();
    @(negedge clk);
    for (int s = 0; s < 2; s++) begin
      cfg.rc_owner[s] = mrs_owner_e'($urandom_range(3));
      cfg.dc_owner[s] = mrs_owner_e'($urandom_range(3));
    end
    @(posedge clk);
  endtask

  // Readers own both slots, so that one read client has both formats in flight
  task automatic set_reader_owners();
    @(negedge clk);
    for (int s = 0; s < 2; s++) begin
      cfg.rc_owner[s] = OWNER_DOPPLER;
      cfg.dc_owner[s] = OWNER_ANGLE;
    end
    @(posedge clk);
  endtask

  // Format and geometry of a slot's context, changed between clock edges
  task automatic set_context(int slot, bit bfp, int loops, int slots);
    @(negedge clk);
    cfg.ctx[slot].cube_bfp = bfp;
    cfg.ctx[slot].n_loop   = 8'(loops);
    cfg.ctx[slot].n_tx     = 4'(slots);
    @(posedge clk);
    $display("[%0d] slot %0d: %0s, N_l %0d, N_tx %0d", cycle, slot, bfp ? "BFP" : "16-bit", loops,
             slots);
  endtask

  // Draw a geometry, with the loop counts at the burst edges drawn often
  task automatic draw_context(int slot, bit bfp);
    int loops;
    int edge_index;
    edge_index = rand_range(0, $size(LOOP_EDGES) - 1);
    loops      = chance(50) ? LOOP_EDGES[edge_index] : rand_range(1, N_LOOP_MAX);
    set_context(slot, bfp, loops, rand_range(1, N_TX_MAX));
  endtask

  // Formats of the two slots in one phase of a BFP run
  task automatic draw_formats(int phase);
    case (phase % 4)
      0: begin
        draw_context(0, 1);
        draw_context(1, 1);
      end
      1: begin
        draw_context(0, 1);
        draw_context(1, 0);
      end
      2: begin
        draw_context(0, 0);
        draw_context(1, 1);
      end
      default: begin
        draw_context(0, chance(50));
        draw_context(1, chance(50));
      end
    endcase
  endtask

  // Change one slot's context now and then while requests are in flight, until
  // the gap is set back to zero
  task automatic churn_contexts();
    while (churn_gap > 0) begin
      repeat (rand_range(churn_gap / 2, churn_gap)) @(posedge clk);
      if (churn_gap > 0) begin
        draw_context(rand_range(0, 1), chance(50));
        context_changes++;
      end
    end
  endtask

  // Flood with short transfers to fill the outstanding limits
  task automatic set_flood();
    arready_pct                 = 100;
    awready_pct                 = 100;
    wready_pct                  = 100;
    rvalid_pct                  = 100;
    bvalid_pct                  = 100;
    lat_min                     = 110;
    lat_max                     = 120;
    max_inflight[ID_SNAP_READ]  = 64;
    max_inflight[ID_RING_WRITE] = 64;
    foreach (data_pct[i]) data_pct[i] = 100;
    set_traffic(0, 100, 10, 10, 100);
  endtask

  task automatic set_traffic(int tile, int snap, int rc, int dc, int ring);
    gen_pct[ID_TILE_READ]  = tile;
    gen_pct[ID_SNAP_READ]  = snap;
    gen_pct[ID_RC_WRITE]   = rc;
    gen_pct[ID_DC_WRITE]   = dc;
    gen_pct[ID_RING_WRITE] = ring;
  endtask

  task automatic random_knobs();
    arready_pct = rand_range(30, 100);
    awready_pct = rand_range(30, 100);
    wready_pct  = rand_range(30, 100);
    rvalid_pct  = rand_range(50, 100);
    bvalid_pct  = rand_range(50, 100);
    foreach (data_pct[i]) begin
      data_pct[i] = rand_range(30, 100);
    end
  endtask

  function automatic int total_inflight();
    int n;
    n = 0;
    foreach (inflight[i]) begin
      n += inflight[i];
    end
    return n;
  endfunction

  // Stop new traffic and wait for every transfer to finish
  task automatic quiesce();
    int waited;
    @(negedge clk);
    traffic_on = 0;
    waited = 0;
    while (total_inflight() != 0 || u_model.reads != 0 || u_model.writes != 0
           || u_model.window) begin
      @(posedge clk);
      waited++;
      if (waited > 50000) begin
        fail($sformatf("no progress: %0d transfers still in flight", total_inflight()));
        foreach (inflight[i]) begin
          $display("  client %0d: %0d in flight", i, inflight[i]);
        end
        $fatal(1, "hang");
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic run_phase(int length);
    @(negedge clk);
    traffic_on = 1;
    repeat (length) @(posedge clk);
    quiesce();
  endtask

  // Pulse the block reset, the port reset or both
  task automatic pulse_reset(int kind, int length);
    @(negedge clk);
    if (kind != 1) begin
      rst_n_in = 1'b0;
    end
    if (kind != 0) begin
      axi_rst_n = 1'b0;
    end
    repeat (length) @(negedge clk);
    rst_n_in  = 1'b1;
    axi_rst_n = 1'b1;
    @(posedge clk);
    case (kind)
      0: resets_block++;
      1: resets_axi++;
      default: resets_both++;
    endcase
  endtask

  // Block resets aimed at a waiting request, a cut burst, or anywhere
  task automatic aimed_reset();
    int aim;
    int waited;
    aim = rand_range(0, 3);
    waited = 0;
    while (waited < 3000) begin
      @(posedge clk);
      waited++;
      if (aim == 0 && axi.arvalid && !axi.arready) break;
      if (aim == 1 && axi.awvalid && !axi.awready) break;
      if (aim == 2 && axi.wvalid && !axi.wlast) break;
      if (aim == 3 && chance(2)) break;
    end
    pulse_reset(0, rand_range(1, 4));
  endtask

  // Memory contents against the expected image
  task automatic check_memory();
    int checked;
    checked = 0;
    foreach (exp_mem[a]) begin
      if (model_read(a) != exp_mem[a]) begin
        fail($sformatf("memory at 0x%0h differs from the expected image", a * AXI_BEAT_BYTES));
      end
      checked++;
    end
    foreach (model_mem[a]) begin
      if (!exp_mem.exists(a) && model_mem[a] != pattern(a)) begin
        fail($sformatf("memory at 0x%0h written by no completed transfer", a * AXI_BEAT_BYTES));
      end
    end
    foreach (exp_bursts[i]) begin
      if (exp_bursts[i].size() != 0) begin
        fail($sformatf("ID %0d: %0d requested bursts never issued", i, exp_bursts[i].size()));
      end
    end
    $display("[%0d] memory: %0d written beats match", cycle, checked);
  endtask

  // Signatures of both cube clients against the reference
  task automatic check_signatures();
    u_rc.check_sig();
    u_dc.check_sig();
    $display("[%0d] signatures: RC 0x%08h 0x%08h, DC 0x%08h 0x%08h, %0d compares so far", cycle,
             sig.rc_sig[0], sig.rc_sig[1], sig.dc_sig[0], sig.dc_sig[1], sig_checks);
  endtask

  task automatic report();
    string names[8];
    names[ID_RC_WRITE]   = "range-cube writes";
    names[ID_TILE_READ]  = "tile reads";
    names[ID_DC_WRITE]   = "Doppler-cube writes";
    names[ID_SNAP_READ]  = "snapshot reads";
    names[ID_RING_WRITE] = "ring writes";
    for (int i = 0; i < 5; i++) begin
      $display("  %-20s %0d done, %0d with errors, %0d refused", names[i], done_xfers[i],
               error_xfers[i], refused_xfers[i]);
    end
    $display("  outstanding at the port: %0d reads, %0d writes at most", u_model.max_reads,
             u_model.max_writes);
    $display("  R beats of different IDs interleaved: %0s", u_model.r_interleaved ? "yes" : "no");
    if (bfp_run) begin
      for (int i = 0; i < 5; i++) begin
        $display("  %-20s %0d in BFP, %0d of them refused", names[i], bfp_done[i] + bfp_refused[i],
                 bfp_refused[i]);
      end
      foreach (bfp_tile_loops[n]) begin
        $display("  BFP tile reads of N_l %0d: %0d", n, bfp_tile_loops[n]);
      end
      foreach (bfp_snap_slots[n]) begin
        $display("  BFP snapshots of N_tx %0d: %0d, %0d across 4 KB", n, bfp_snap_slots[n],
                 bfp_snap_split.exists(n) ? bfp_snap_split[n] : 0);
      end
      $display("  cycles with both formats in flight: %0d, %0d in tile and %0d in snapshot reads",
               mixed_cycles, mixed_client_cycles[ID_TILE_READ], mixed_client_cycles[ID_SNAP_READ]);
      $display("  context changes in flight: %0d", context_changes);
    end
  endtask

  // Tests
  task automatic test_traffic();
    err_permille = 50;
    any_slot = 0;
    for (int phase = 0; phase < 6; phase++) begin
      set_owners(phase[0]);
      random_knobs();
      foreach (max_inflight[i]) begin
        max_inflight[i] = rand_range(2, 12);
      end
      if (phase == 2) begin
        set_flood();
      end else begin
        lat_min = 80;
        lat_max = 120;
        set_traffic(rand_range(1, 5), rand_range(5, 40), rand_range(5, 40), rand_range(5, 40),
                    rand_range(2, 30));
      end
      $display("[%0d] phase %0d: owners flipped %0d", cycle, phase, phase[0]);
      run_phase(cycles / 6);
    end
    if (u_model.max_reads != MAX_RD_OUTSTANDING || u_model.max_writes != MAX_WR_OUTSTANDING) begin
      fail($sformatf(
           "outstanding limits not reached: %0d reads, %0d writes",
           u_model.max_reads,
           u_model.max_writes
           ));
    end
    if (!u_model.r_interleaved) begin
      fail("R beats of different IDs were never interleaved");
    end
  endtask

  task automatic test_refusal();
    err_permille = 10;
    any_slot = 1;
    for (int phase = 0; phase < 6; phase++) begin
      if (phase < 2) begin
        set_owners(phase[0]);
      end else begin
        set_random_owners();
      end
      if (bfp_run) begin
        draw_formats(phase);
      end
      random_knobs();
      foreach (max_inflight[i]) begin
        max_inflight[i] = rand_range(2, 8);
      end
      set_traffic(rand_range(1, 5), rand_range(5, 30), rand_range(5, 30), rand_range(5, 30),
                  rand_range(2, 20));
      $display("[%0d] phase %0d", cycle, phase);
      run_phase(cycles / 6);
    end
    if (refusal_times.num() == 0) begin
      fail("no request was refused");
    end
    if (refusal_pulses != longint'(refusal_times.num())) begin
      fail($sformatf("%0d refusal events, expected %0d", refusal_pulses, refusal_times.num()));
    end
    $display("[%0d] refusals: %0d cycles with a refused request, %0d events", cycle,
             refusal_times.num(), refusal_pulses);
  endtask

  task automatic test_reset();
    int stop;
    err_permille = 20;
    any_slot = 0;
    stop = cycles;
    for (int phase = 0; phase < 4; phase++) begin
      // The last phase also sends requests that are refused
      any_slot = (phase == 3);
      set_owners(phase[0]);
      if (bfp_run) begin
        draw_formats(phase);
      end
      random_knobs();
      foreach (max_inflight[i]) begin
        max_inflight[i] = rand_range(2, 10);
      end
      set_traffic(rand_range(1, 5), rand_range(10, 40), rand_range(10, 40), rand_range(10, 40),
                  rand_range(5, 30));
      $display("[%0d] phase %0d", cycle, phase);
      @(negedge clk);
      traffic_on = 1;
      for (int n = 0; n < cycles / 4 / 400; n++) begin
        int kind;
        repeat (rand_range(100, 500)) @(posedge clk);
        kind = rand_range(0, 9);
        if (kind < 7) begin
          aimed_reset();
        end else begin
          pulse_reset((kind == 9) ? 2 : 1, rand_range(1, 4));
        end
      end
      quiesce();
    end
    $display("[%0d] resets: %0d block, %0d port, %0d both; %0d drains", cycle, resets_block,
             resets_axi, resets_both, u_model.drains);
    $display("[%0d] at block reset: %0d AR held, %0d AW held, %0d W held, %0d cut bursts", cycle,
             u_model.held_ar_seen, u_model.held_aw_seen, u_model.held_w_seen,
             u_model.cut_burst_seen);
    $display("[%0d] filler beats after block resets: %0d", cycle, u_model.fill_beats);
    $display("[%0d] requests taken in the first cycle after a reset: %0d", cycle,
             first_cycle_accepts);
    if (resets_axi == 0 || resets_both == 0 || u_model.held_ar_seen == 0
        || u_model.held_aw_seen == 0 || u_model.held_w_seen == 0 || u_model.cut_burst_seen == 0
        || u_model.fill_beats == 0 || first_cycle_accepts == 0) begin
      fail("a reset case was not reached");
    end
  endtask

  // Cube signatures of both slots, with clears of a slot while the other one
  // is written, and with refused and failed writes
  task automatic test_signature();
    err_permille  = 30;
    sig_clear_pct = 10;
    for (int phase = 0; phase < 6; phase++) begin
      any_slot = (phase >= 3);
      if (phase < 3) begin
        set_owners(phase[0]);
      end else begin
        set_random_owners();
      end
      if (bfp_run) begin
        draw_formats(phase);
      end
      random_knobs();
      foreach (max_inflight[i]) begin
        max_inflight[i] = rand_range(2, 8);
      end
      set_traffic(rand_range(1, 5), rand_range(5, 30), rand_range(10, 40), rand_range(10, 40),
                  rand_range(2, 20));
      $display("[%0d] phase %0d: %0s", cycle, phase, any_slot ? "both slots" : "owned slot only");
      run_phase(cycles / 6);
      check_signatures();
    end
    sig_clear_pct = 0;
    $display("[%0d] clears: RC %0d and %0d, DC %0d and %0d, %0d and %0d beside a busy slot",
             cycle, sig_clears[ID_RC_WRITE][0], sig_clears[ID_RC_WRITE][1],
             sig_clears[ID_DC_WRITE][0], sig_clears[ID_DC_WRITE][1],
             sig_interleaved[ID_RC_WRITE], sig_interleaved[ID_DC_WRITE]);
    foreach (sig_clears[i, s]) begin
      if ((i == ID_RC_WRITE || i == ID_DC_WRITE) && sig_clears[i][s] == 0) begin
        fail($sformatf("ID %0d: signature of slot %0d never cleared", i, s));
      end
    end
    if (sig_interleaved[ID_RC_WRITE] == 0 || sig_interleaved[ID_DC_WRITE] == 0) begin
      fail("no clear met traffic on the other slot");
    end
    if (refused_xfers[ID_RC_WRITE] == 0 || refused_xfers[ID_DC_WRITE] == 0) begin
      fail("no cube write was refused");
    end
    if (error_xfers[ID_RC_WRITE] == 0 || error_xfers[ID_DC_WRITE] == 0) begin
      fail("no cube write failed");
    end
  endtask

  // Random traffic in both formats: both slots BFP, one of each either way
  // round, a flood of short transfers, contexts changed in flight, and readers
  // that own both slots
  task automatic test_bfp_traffic();
    err_permille = 50;
    any_slot = 0;
    for (int phase = 0; phase < 6; phase++) begin
      draw_formats(phase);
      random_knobs();
      foreach (max_inflight[i]) begin
        max_inflight[i] = rand_range(2, 12);
      end
      lat_min = 80;
      lat_max = 120;
      case (phase)
        2: begin
          set_owners(0);
          set_flood();
        end
        4: begin
          set_owners(0);
          churn_gap = 400;
          fork
            churn_contexts();
          join_none
          set_traffic(rand_range(1, 5), rand_range(5, 40), rand_range(5, 40), rand_range(5, 40),
                      rand_range(2, 30));
        end
        5: begin
          set_reader_owners();
          set_traffic(rand_range(2, 6), rand_range(10, 40), 0, 0, rand_range(2, 30));
        end
        default: begin
          set_owners(phase[0]);
          set_traffic(rand_range(1, 5), rand_range(5, 40), rand_range(5, 40), rand_range(5, 40),
                      rand_range(2, 30));
        end
      endcase
      $display("[%0d] phase %0d", cycle, phase);
      run_phase(cycles / 6);
      churn_gap = 0;
    end
    if (u_model.max_reads != MAX_RD_OUTSTANDING || u_model.max_writes != MAX_WR_OUTSTANDING) begin
      fail($sformatf(
           "outstanding limits not reached: %0d reads, %0d writes",
           u_model.max_reads,
           u_model.max_writes
           ));
    end
    if (context_changes == 0) begin
      fail("no context changed while transfers were in flight");
    end
    check_bfp_reached(1);
  endtask

  // Draw a snapshot request whose BFP read does or does not cross a 4 KB boundary
  function automatic mrs_mreq_t snap_request(int slot, bit across);
    mrs_mreq_t req;
    int        beats;
    beats = bfp_snap_beats(int'(cfg.ctx[slot].n_tx));
    req   = '0;
    for (int n = 0; n < 1000; n++) begin
      longint addr;
      req.range   = 8'($urandom_range(N_RANGE_MAX - 1));
      req.doppler = 7'($urandom_range(N_DOPPLER - 1));
      addr        = bfp_snap_addr(slot, int'(req.range), int'(req.doppler));
      if (crosses_page(addr, beats) == across) begin
        break;
      end
    end
    req.slot = slot[0];
    req.tag  = 4'($urandom);
    return req;
  endfunction

  function automatic mrs_mreq_t tile_request(int slot, int pairs);
    mrs_mreq_t req;
    req       = '0;
    req.slot  = slot[0];
    req.block = 7'($urandom_range(N_BLOCK_MAX - 1));
    req.tx    = 4'($urandom_range(pairs - 1));
    req.tag   = 4'($urandom);
    return req;
  endfunction

  // Chosen tile and snapshot reads: every loop count at a burst edge and every
  // slot count, with snapshots on both sides of a 4 KB boundary, while the
  // other slot reads in the 16-bit format
  task automatic test_bfp_shapes();
    err_permille = 20;
    any_slot = 0;
    set_reader_owners();
    random_knobs();
    for (int bfp_slot = 0; bfp_slot < 2; bfp_slot++) begin
      int other;
      other = 1 - bfp_slot;
      draw_context(other, 0);
      foreach (LOOP_EDGES[k]) begin
        int slots;
        slots = rand_range(1, N_TX_MAX);
        set_context(bfp_slot, 1, LOOP_EDGES[k], slots);
        for (int n = 0; n < 3; n++) begin
          u_tile.push_req(tile_request(bfp_slot, ceil_div(slots, 2)));
          u_tile.push_req(tile_request(other, N_TX_MAX));
        end
        quiesce();
      end
      for (int slots = 1; slots <= N_TX_MAX; slots++) begin
        set_context(bfp_slot, 1, rand_range(1, N_LOOP_MAX), slots);
        for (int n = 0; n < 4; n++) begin
          u_snap.push_req(snap_request(bfp_slot, n[0] && bfp_snap_beats(slots) > 4));
          u_snap.push_req(snap_request(other, 0));
        end
        quiesce();
      end
    end
    foreach (LOOP_EDGES[k]) begin
      if (!bfp_tile_loops.exists(LOOP_EDGES[k])) begin
        fail($sformatf("no BFP tile read of N_l %0d", LOOP_EDGES[k]));
      end
    end
    for (int slots = 1; slots <= N_TX_MAX; slots++) begin
      if (!bfp_snap_slots.exists(slots)) begin
        fail($sformatf("no BFP snapshot of N_tx %0d", slots));
      end
      if (bfp_snap_beats(slots) > 4 && !bfp_snap_split.exists(slots)) begin
        fail($sformatf("no BFP snapshot of N_tx %0d across 4 KB", slots));
      end
    end
    if (mixed_client_cycles[ID_TILE_READ] == 0 || mixed_client_cycles[ID_SNAP_READ] == 0) begin
      fail("reads of both formats were never in flight together");
    end
  endtask

  // Every client moved BFP transfers, snapshots crossed 4 KB, and both formats
  // were in flight together, also within one read client when the test gives
  // readers both slots
  function automatic void check_bfp_reached(bit per_client);
    int splits;
    splits = 0;
    foreach (bfp_snap_split[n]) begin
      splits += bfp_snap_split[n];
    end
    foreach (bfp_done[i]) begin
      if (i != ID_RING_WRITE && i < 5 && bfp_done[i] == 0) begin
        fail($sformatf("ID %0d: no BFP transfer completed", i));
      end
    end
    if (splits == 0) begin
      fail("no BFP snapshot crossed 4 KB");
    end
    if (mixed_cycles == 0) begin
      fail("the two formats were never in flight together");
    end
    if (per_client && (mixed_client_cycles[ID_TILE_READ] == 0
                       || mixed_client_cycles[ID_SNAP_READ] == 0)) begin
      fail("reads of both formats were never in flight together");
    end
  endfunction

  task automatic test_bandwidth();
    longint r0;
    longint w0;
    longint t0;
    real    r_rate;
    real    w_rate;
    err_permille = 0;
    any_slot = 0;
    set_owners(0);
    arready_pct = 100;
    awready_pct = 100;
    wready_pct  = 100;
    rvalid_pct  = 100;
    bvalid_pct  = 100;
    foreach (data_pct[i]) data_pct[i] = 100;
    foreach (max_inflight[i]) max_inflight[i] = 64;
    set_traffic(100, 0, 0, 100, 0);
    @(negedge clk);
    traffic_on = 1;
    repeat (2000) @(posedge clk);
    r0 = u_model.r_beats;
    w0 = u_model.w_beats;
    t0 = u_model.cycle;
    repeat (cycles) @(posedge clk);
    r_rate = real'(u_model.r_beats - r0) / real'(u_model.cycle - t0);
    w_rate = real'(u_model.w_beats - w0) / real'(u_model.cycle - t0);
    quiesce();
    $display("[%0d] bandwidth over %0d cycles: %.3f R beats and %.3f W beats per cycle", cycle,
             cycles, r_rate, w_rate);
    if (r_rate < 0.95 || w_rate < 0.95) begin
      fail("sustained bandwidth below 0.95 beats per cycle");
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "traffic";
    end
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
    bfp_run = (test_name.len() > 4) && (test_name.substr(0, 3) == "bfp_");
    refusal_pulses = 0;
    resets_block = 0;
    resets_axi = 0;
    resets_both = 0;
    foreach (gen_pct[i]) begin
      gen_pct[i]      = 0;
      data_pct[i]     = 100;
      max_inflight[i] = 4;
    end
    // Snapshot cells with Doppler bins 10 and 21 cross 4 KB in BFP
    if (bfp_run) begin
      doppler_max = 32;
    end
    $display("[%0d] mem test %s, %0d cycles", cycle, test_name, cycles);
    check_crc_reference();

    rst_n_in  = 1'b0;
    axi_rst_n = 1'b0;
    setup_layout();
    for (int s = 0; s < 2; s++) begin
      cfg.rc_owner[s] = OWNER_FREE;
      cfg.dc_owner[s] = OWNER_FREE;
    end
    repeat (4) @(negedge clk);
    rst_n_in  = 1'b1;
    axi_rst_n = 1'b1;
    repeat (2) @(posedge clk);

    case (test_name)
      "traffic": test_traffic();
      "refusal": test_refusal();
      "reset": test_reset();
      "bandwidth": test_bandwidth();
      "signature", "bfp_signature": test_signature();
      "bfp_traffic": test_bfp_traffic();
      "bfp_shapes": test_bfp_shapes();
      "bfp_refusal": begin
        test_refusal();
        if (bfp_refused[ID_TILE_READ] == 0 || bfp_refused[ID_SNAP_READ] == 0) begin
          fail("no BFP read was refused");
        end
      end
      "bfp_reset": begin
        test_reset();
        check_bfp_reached(0);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    quiesce();
    check_signatures();
    check_memory();
    report();
    if (errors != 0) begin
      $fatal(1, "mem test %s: %0d errors", test_name, errors);
    end
    $display("mem %s: 1 passed, 0 failed", test_name);
    $finish;
  end

endmodule
