// Reference model and cycle checks of the control unit

  logic       [31:0] m_reg                     [   N_WORDS];
  bit                m_armed;
  bit                m_configured;
  logic       [IRQ_BITS-1:0] m_irq;
  logic       [ERR_BITS-1:0] m_err;
  logic       [15:0] m_clip;
  logic       [31:0] m_cnt                     [N_COUNTERS];
  mrs_fstat_t        m_fstat                   [         2];
  int                m_frames;
  bit                m_hold_prev;
  longint            m_hold_zero_since;
  longint            m_configured_at;
  longint            m_req_since;

  // Self-test request, stream frame count and the last self-test result
  bit                m_gen_pending;
  int                m_stream_count;
  logic       [31:0] m_stt_status;
  logic       [31:0] m_stt_sig                 [         3];

  // Per-frame history in cycles, -1 until the event happens
  longint            f_adm                     [      MAXF];
  longint            f_acq                     [      MAXF];
  longint            f_start                   [         3] [MAXF];
  longint            f_done                    [         3] [MAXF];
  bit                f_abort                   [      MAXF];
  mrs_cfg_t          f_ctx                     [      MAXF];

  // Block reset as the specification gives it: from the cycle after either
  // reset input is sampled low to the cycle in which both are sampled high
  bit                m_in_reset = 1'b1;
  bit                m_known = 1'b0;

  // Registered APB response due in this cycle
  bit                m_pready;
  bit                m_pslverr;
  bit                m_rdata_valid;
  logic       [31:0] m_prdata;

  int                st_next                   [         3];
  bit                st_busy                   [         3];
  int                slot_frame                [         2];
  bit                ctx_valid                 [         2];

  // Expected table write one cycle after the decision
  bit                exp_tbl;
  logic       [TBL_ID_W-1:0] exp_tbl_id;
  logic              exp_tbl_set;
  logic       [15:0] exp_tbl_index;
  logic       [31:0] exp_tbl_data;

  // Coverage of the interesting cases
  int                cov_same_cycle_write = 0;
  int                cov_same_cycle_commit = 0;
  int                cov_w1c_vs_event = 0;
  int                cov_tbl_in_use = 0;
  int                cov_admit_stall = 0;
  int                cov_aborted_stages = 0;
  int                cov_el_table_writes = 0;
  int                cov_el_table_refused = 0;
  int                cov_gen_admissions = 0;
  int                cov_selftest_stream_cycle = 0;
  int                cov_selftest_gen_cycle = 0;
  int                cov_selftest_while_pending = 0;
  int                cov_stt_irq = 0;
  int                cov_tone_table_in_use = 0;

  function automatic void model_reset();
    for (int a = 0; a < N_WORDS; a++) begin
      m_reg[a] = reg_info(16'(a * 4)).reset;
    end
    m_armed = 0;
    m_configured = 0;
    m_irq = '0;
    m_err = '0;
    m_clip = '0;
    for (int c = 0; c < N_COUNTERS; c++) begin
      m_cnt[c] = '0;
    end
    m_fstat[0] = '0;
    m_fstat[1] = '0;
    m_frames = 0;
    m_hold_prev = 0;
    m_hold_zero_since = 0;
    m_configured_at = -1;
    m_req_since = -1;
    m_gen_pending = 0;
    m_stream_count = 0;
    m_stt_status = '0;
    m_stt_sig = '{'0, '0, '0};
    for (int n = 0; n < MAXF; n++) begin
      f_adm[n]   = -1;
      f_acq[n]   = -1;
      f_abort[n] = 0;
      for (int x = 0; x < 3; x++) begin
        f_start[x][n] = -1;
        f_done[x][n]  = -1;
      end
    end
    for (int x = 0; x < 3; x++) begin
      st_next[x] = 0;
      st_busy[x] = 0;
    end
    slot_frame = '{-1, -1};
    ctx_valid = '{0, 0};
    exp_tbl = 0;
    m_pready = 0;
    m_pslverr = 0;
    m_rdata_valid = 0;
    m_prdata = '0;
  endfunction

  function automatic logic [31:0] reg_value(input logic [15:0] a);
    return m_reg[a[15:2]];
  endfunction

  // Configuration set described by the pending registers
  function automatic mrs_cfg_t pending_cfg();
    mrs_cfg_t c;
    logic [31:0] cfar;
    c = '0;
    c.n_tx = reg_value(A_N_TX) [3:0];
    c.n_loop = reg_value(A_N_LOOP) [7:0];
    c.n_samp = reg_value(A_N_SAMP) [8:0];
    c.n_range = reg_value(A_N_RANGE) [8:0];
    c.recip_ns = reg_value(A_RECIP_NS) [15:0];
    c.range_shift = reg_value(A_RANGE_SHIFT) [7:0];
    c.doppler_shift = reg_value(A_DOPPLER_SHIFT) [6:0];
    c.table_set = reg_value(A_TABLE_SET) [0];
    cfar = reg_value(A_CFAR_CTRL);
    c.cfar_os = cfar[0];
    c.cfar_guard_range = cfar[5:4];
    c.cfar_guard_doppler = cfar[9:8];
    c.cfar_train_range = cfar[15:12];
    c.cfar_train_doppler = cfar[19:16];
    c.cfar_os_k = cfar[28:24];
    c.cfar_scale = reg_value(A_CFAR_SCALE) [15:0];
    c.dml_tau1 = reg_value(A_DML_TAU1) [15:0];
    c.dml_tau_noise = reg_value(A_DML_TAU_NOISE) [15:0];
    c.dml_tau2 = reg_value(A_DML_TAU2) [15:0];
    c.dml_req_cap = reg_value(A_DML_REQ_CAP) [12:0];
    c.intf_enable = reg_value(A_INTF_CTRL) [0];
    c.intf_taper = reg_value(A_INTF_CTRL) [11:8];
    c.intf_threshold = reg_value(A_INTF_THRESHOLD);
    c.rc_base0 = {reg_value(A_RC_BASE0_HI) [7:0], reg_value(A_RC_BASE0_LO) [31:12]};
    c.rc_base1 = {reg_value(A_RC_BASE1_HI) [7:0], reg_value(A_RC_BASE1_LO) [31:12]};
    c.dc_base0 = {reg_value(A_DC_BASE0_HI) [7:0], reg_value(A_DC_BASE0_LO) [31:12]};
    c.dc_base1 = {reg_value(A_DC_BASE1_HI) [7:0], reg_value(A_DC_BASE1_LO) [31:12]};
    c.cube_bfp = reg_value(A_CUBE_FORMAT) [0];
    c.ddm = reg_value(A_MIMO_MODE) [0];
    c.n_ddm = reg_value(A_N_DDM) [3:0];
    c.ddm_weak = reg_value(A_DDM_WEAK) [15:0];
    c.dmle = reg_value(A_DMLE_CTRL) [DMLE_ENABLE];
    c.dmle_len = reg_value(A_DMLE_CTRL) [DMLE_LEN_LSB+:EL_LEN_W];
    c.dmle_tau1 = reg_value(A_DMLE_TAU1) [15:0];
    c.dmle_tau_noise = reg_value(A_DMLE_TAU_NOISE) [15:0];
    c.dmle_tau2 = reg_value(A_DMLE_TAU2) [15:0];
    c.vel = reg_value(A_VEL_CTRL) [VEL_ENABLE];
    c.vel_k = reg_value(A_VEL_CTRL) [VEL_K_LSB+:VEL_K_W];
    c.vel_rho_even = reg_value(A_VEL_RHO_EVEN) [15:0];
    c.vel_rho_odd = reg_value(A_VEL_RHO_ODD) [15:0];
    c.vel_mu_even = reg_value(A_VEL_MU_EVEN) [15:0];
    c.vel_mu_odd = reg_value(A_VEL_MU_ODD) [15:0];
    c.vel_cand = reg_value(A_VEL_CAND) [15:0];
    c.vel_gain = reg_value(A_VEL_GAIN) [15:0];
    c.vel_weak = reg_value(A_VEL_WEAK) [15:0];
    c.tone_add = reg_value(A_TONE_CTRL) [0];
    c.tone_noise = reg_value(A_TONE_CTRL) [TONE_NOISE_LSB+:5];
    c.tone_alpha = reg_value(A_TONE_ALPHA) [23:0];
    c.tone_beta = reg_value(A_TONE_BETA) [23:0];
    c.tone_seed = reg_value(A_TONE_SEED);
    c.check_cell = reg_value(A_CHECK_CELL) [CELL_ENABLE_BIT];
    c.check_range = reg_value(A_CHECK_CELL) [CELL_RANGE_LSB+:8];
    c.check_doppler = reg_value(A_CHECK_CELL) [CELL_DOPPLER_LSB+:7];
    c.check_k = reg_value(A_CHECK_CELL) [CELL_K_LSB+:5];
    c.check_az = reg_value(A_CHECK_ANGLE) [7:0];
    c.check_az_tol = reg_value(A_CHECK_ANGLE) [ANGLE_TOL_LSB+:8];
    c.check_snr = reg_value(A_CHECK_ANGLE) [ANGLE_SNR_LSB+:9];
    c.sig_enable = reg_value(A_SIG_CTRL) [2:0];
    c.sig_expected[0] = reg_value(A_SIG_RC_EXPECT);
    c.sig_expected[1] = reg_value(A_SIG_DC_EXPECT);
    c.sig_expected[2] = reg_value(A_SIG_REC_EXPECT);
    return c;
  endfunction

  // Two frames' sets compared without the fields that each admission sets
  function automatic bit same_set(input mrs_cfg_t a, input mrs_cfg_t b);
    a.generated = 0;
    a.stream_count = '0;
    b.generated = 0;
    b.stream_count = '0;
    return a === b;
  endfunction

  // Geometry limits, and in DDM 2 to 12 sub-bands with 1 to M - 1 transmitters
  function automatic bit geometry_ok();
    int ntx = reg_value(A_N_TX);
    int nl = reg_value(A_N_LOOP);
    int ns = reg_value(A_N_SAMP);
    int nr = reg_value(A_N_RANGE);
    bit ddm = reg_value(A_MIMO_MODE) [0];
    int nddm = reg_value(A_N_DDM);
    bit ddm_ok = !ddm || (ntx >= 2 && ntx <= 12 && nddm >= 1 && nddm <= ntx - 1);
    return (ntx >= 1 && ntx <= 12) && (nl >= 1 && nl <= 128) &&
           (ns % 2 == 0 && ns >= 2 && ns <= 256) && (nr % 2 == 0 && nr >= 2 && nr <= 256) && ddm_ok;
  endfunction

  // Check the elevation element count, only with ENABLE set
  function automatic bit elevation_ok();
    bit enable = reg_value(A_DMLE_CTRL) [DMLE_ENABLE];
    int len = reg_value(A_DMLE_CTRL) [DMLE_LEN_LSB+:EL_LEN_W];
    return !enable || (len >= DMLE_LEN_MIN && len <= DMLE_LEN_MAX);
  endfunction

  // Check the velocity disambiguation limits, only with ENABLE set: TDM, K from
  // 1 to 15 and both rho values from 0x2000 to 0x7FFF
  function automatic bit velocity_ok();
    bit enable = reg_value(A_VEL_CTRL) [VEL_ENABLE];
    int k = reg_value(A_VEL_CTRL) [VEL_K_LSB+:4];
    int rho_even = reg_value(A_VEL_RHO_EVEN) [15:0];
    int rho_odd = reg_value(A_VEL_RHO_ODD) [15:0];
    bit ddm = reg_value(A_MIMO_MODE) [0];
    return !enable || (!ddm && k >= 1 && k <= VEL_K_MAX &&
                       rho_even >= VEL_RHO_MIN_EXP && rho_even <= VEL_RHO_MAX_EXP &&
                       rho_odd >= VEL_RHO_MIN_EXP && rho_odd <= VEL_RHO_MAX_EXP);
  endfunction

  // Check the self-test limits: a tone cell inside N_RANGE when the check is
  // on, a wrap count other than -16 and a noise width of 16 bits at most
  function automatic bit tone_ok();
    logic [31:0] check = reg_value(A_CHECK_CELL);
    int nr = reg_value(A_N_RANGE);
    int noise = reg_value(A_TONE_CTRL) [TONE_NOISE_LSB+:5];
    bit range_ok = !check[CELL_ENABLE_BIT] || int'(check[CELL_RANGE_LSB+:8]) < nr;
    return range_ok && check[CELL_K_LSB+:5] != 5'h10 && noise <= TONE_NOISE_MAX_EXP;
  endfunction

  // A frame is in flight from the cycle after its admission until its angle stage is done
  function automatic bit in_flight(input int n);
    return n >= 0 && f_adm[n] >= 0 && f_adm[n] < cycle && !(f_done[ANGLE][n] >= 0 && f_done[ANGLE][n] < cycle);
  endfunction

  function automatic bit happened(input longint at);
    return at >= 0 && at < cycle;
  endfunction

  // Stage busy as seen in this cycle: from the start pulse to the done pulse
  function automatic bit busy_view(input int x);
    return st_busy[x] || st_start[x];
  endfunction

  function automatic bit started_view(input int x, input int n);
    return happened(f_start[x][n]) || (st_start[x] && st_next[x] == n);
  endfunction

  function automatic logic [1:0] rc_owner_view(input int s);
    int n = slot_frame[s];
    if (!in_flight(n)) return 2'd0;
    if (happened(f_done[DOPPLER][n])) return 2'd0;
    if (started_view(DOPPLER, n)) return 2'd2;
    return 2'd1;
  endfunction

  function automatic logic [1:0] dc_owner_view(input int s);
    int n = slot_frame[s];
    if (!in_flight(n)) return 2'd0;
    if (started_view(ANGLE, n)) return 2'd3;
    if (started_view(DOPPLER, n)) return 2'd2;
    return 2'd0;
  endfunction

  function automatic bit set_in_use_view(input int set);
    for (int s = 0; s < 2; s++) begin
      if (in_flight(slot_frame[s]) && f_ctx[slot_frame[s]].table_set == 1'(set)) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic logic [31:0] status_view();
    logic [31:0] v = '0;
    bit acq_busy = 0;
    for (int s = 0; s < 2; s++) begin
      int n = slot_frame[s];
      if (in_flight(n) && !happened(f_acq[n])) acq_busy = 1;
    end
    v[0] = m_configured;
    v[1] = m_armed;
    v[2] = acq_busy;
    v[3] = busy_view(DOPPLER);
    v[4] = busy_view(DETECT);
    v[5] = busy_view(ANGLE);
    v[6] = evt.ring_full;
    v[7] = set_in_use_view(0);
    v[8] = set_in_use_view(1);
    v[17:16] = rc_owner_view(0);
    v[19:18] = rc_owner_view(1);
    v[21:20] = dc_owner_view(0);
    v[23:22] = dc_owner_view(1);
    return v;
  endfunction

  // Read view of any address
  function automatic logic [31:0] read_view(input logic [15:0] addr);
    logic [15:0] a = {addr[15:2], 2'b00};
    reg_info_t info = reg_info(a);
    if (!info.mapped) return '0;
    case (a)
      A_CTRL: return (reg_value(A_CTRL) & 32'h2) | (32'(m_gen_pending) << CTRL_SELFTEST_BIT);
      A_STT_STATUS: return m_stt_status;
      A_STT_SIG_RC: return m_stt_sig[0];
      A_STT_SIG_DC: return m_stt_sig[1];
      A_STT_SIG_REC: return m_stt_sig[2];
      A_STATUS: return status_view();
      A_IRQ_STATUS: return 32'(m_irq);
      A_ERR_STATUS: return 32'(m_err);
      A_FRAME_NEXT: return 32'(m_frames[15:0]);
      A_RING_HEAD: return evt.ring_head;
      A_TBL_DATA: return '0;
      A_CLIP_FLAGS: return 32'(m_clip);
      A_CNT_FORMAT_ERRORS: return m_cnt[C_FORMAT_ERRORS];
      default: begin
        if (a >= A_CNT_FIRST && a <= A_CNT_LAST) return m_cnt[(a-A_CNT_FIRST)/4];
        return reg_value(a);
      end
    endcase
  endfunction

  // Judge one write on the state before this edge
  function automatic bit write_refused(input logic [15:0] addr, input logic [31:0] merged);
    logic [15:0] a = {addr[15:2], 2'b00};
    reg_info_t info = reg_info(a);
    if (!info.mapped || info.read_only) return 1;
    if (info.pending && m_armed) return 1;
    if (a == A_CTRL && merged[0] && !m_armed &&
        !(geometry_ok() && elevation_ok() && velocity_ok() && tone_ok()))
      return 1;
    if ((a == A_RING_BASE_LO || a == A_RING_BASE_HI || a == A_RING_SIZE) && m_configured) return 1;
    if (a == A_RING_SIZE && (merged[4:0] < 4 || merged[4:0] > 16)) return 1;
    if (a == A_TBL_DATA) begin
      int id = reg_value(A_TBL_SEL) [TBL_ID_W-1:0];
      bit set = reg_value(A_TBL_SEL) [8];
      int index = reg_value(A_TBL_INDEX) [15:0];
      if (index >= table_words_exp(id)) return 1;
      if (small_table(id) && set_in_use_view(set)) begin
        cov_tbl_in_use++;
        if (id == TBL_TONE_WEIGHT_ID) cov_tone_table_in_use++;
        return 1;
      end
      if (large_table(id) && (!reg_value(A_CTRL) [1] || busy_view(ANGLE))) return 1;
    end
    return 0;
  endfunction

  // Stage-start rule of the specification, judged on dones before this cycle
  function automatic longint stage_ready_at(input int x, input int n);
    longint at;
    longint need  [$];
    bit     known;
    at = 0;
    known = (n < MAXF) && (f_adm[n] >= 0);
    if (known) begin
      case (x)
        DOPPLER: begin
          need.push_back(f_acq[n]);
          if (n >= 1) begin
            need.push_back(f_done[DOPPLER][n-1]);
            need.push_back(f_done[DETECT][n-1]);
          end
          if (n >= 2) need.push_back(f_done[ANGLE][n-2]);
        end
        DETECT: begin
          need.push_back(f_done[DOPPLER][n]);
          if (n >= 1) begin
            need.push_back(f_done[DETECT][n-1]);
            need.push_back(f_done[ANGLE][n-1]);
          end
        end
        default: begin
          need.push_back(f_done[DETECT][n]);
          if (n >= 1) need.push_back(f_done[ANGLE][n-1]);
          if (m_hold_prev) known = 0;
          if (m_hold_zero_since > at) at = m_hold_zero_since;
        end
      endcase
    end
    foreach (need[i]) begin
      if (need[i] < 0) known = 0;
      if (need[i] + 1 > at) at = need[i] + 1;
    end
    return known ? at : -1;
  endfunction

  always @(posedge clk) begin
    m_in_reset <= !(rst_n && axi_rst_n);
  end

  // Outputs that are registers, checked in every cycle, in reset too
  task automatic check_outputs();
    if (apb.pready !== m_pready) begin
      fail($sformatf("PREADY %0b, expected %0b", apb.pready, m_pready));
    end
    if (m_pready) begin
      if (apb.pslverr !== m_pslverr) begin
        fail($sformatf("PSLVERR %0b, expected %0b", apb.pslverr, m_pslverr));
      end
      if (m_rdata_valid && apb.prdata !== m_prdata) begin
        fail($sformatf("PRDATA 0x%08h, expected 0x%08h", apb.prdata, m_prdata));
      end
    end else if (apb.pslverr !== 1'b0) begin
      fail("PSLVERR without PREADY");
    end
    if (irq !== |(m_irq & reg_value(A_IRQ_ENABLE) [IRQ_BITS-1:0])) begin
      fail($sformatf(
           "irq %0b, status 0x%02h enable 0x%02h", irq, m_irq,
           reg_value(A_IRQ_ENABLE) [IRQ_BITS-1:0]));
    end
    if (acq.gen_pending !== m_gen_pending) begin
      fail($sformatf("acq.gen_pending %0b, expected %0b", acq.gen_pending, m_gen_pending));
    end

    // Table port
    if (exp_tbl) begin
      if (tbl.wr !== 1'b1 || tbl.id !== exp_tbl_id || tbl.index !== exp_tbl_index ||
          tbl.data !== exp_tbl_data || (small_table(exp_tbl_id) && tbl.set !== exp_tbl_set)) begin
        fail($sformatf(
             "table write %0b id %0d set %0b index %0d data 0x%08h, expected id %0d set %0b index %0d data 0x%08h",
             tbl.wr,
             tbl.id,
             tbl.set,
             tbl.index,
             tbl.data,
             exp_tbl_id,
             exp_tbl_set,
             exp_tbl_index,
             exp_tbl_data
             ));
      end
    end else if (tbl.wr !== 1'b0) begin
      fail("unexpected table write");
    end
    exp_tbl = 0;
  endtask

  // Every signal is sampled in the middle of its cycle, after the drivers at the
  // falling edge, and the state is advanced as the rising edge that follows will.
  // The first reset cycle still shows the outputs decided before the reset.
  always @(negedge clk) begin
    #2;
    if (m_in_reset) begin
      if (m_known) check_outputs();
      model_reset();
      m_known = 1'b1;
    end else begin
      logic      [15:0] a;
      reg_info_t        info;
      logic      [31:0] bm;
      logic      [31:0] merged;
      bit               wr_now;
      bit               hold_now;
      bit               armed_now;
      longint           ready;
      bit               wr_ok;
      bit               admit;
      bit               decide;
      bit               next_pslverr;
      bit               next_rdata_valid;
      logic      [31:0] next_prdata;
      int               n;
      bit               pending_now;
      bit               selftest_write;
      logic      [IRQ_BITS-1:0] irq_set;
      logic      [ERR_BITS-1:0] err_set;

      cycle++;
      hold_now  = reg_value(A_CTRL) [1];
      armed_now = m_armed;
      pending_now = m_gen_pending;

      // Port checks on the state before the edge
      check_outputs();
      if (cfg.configured !== m_configured) fail("cfg.configured");
      if (cfg.ring_base !== {reg_value(A_RING_BASE_HI) [7:0], reg_value(A_RING_BASE_LO) [31:5]})
        fail("cfg.ring_base");
      if (cfg.ring_size_log !== reg_value(A_RING_SIZE) [4:0]) fail("cfg.ring_size_log");
      if (cfg.ring_tail !== reg_value(A_RING_TAIL)) fail("cfg.ring_tail");
      if (cfg.coal_count !== reg_value(A_COAL_COUNT) [15:0]) fail("cfg.coal_count");
      if (cfg.coal_timeout !== reg_value(A_COAL_TIMEOUT) [23:0]) fail("cfg.coal_timeout");
      for (int s = 0; s < 2; s++) begin
        if (ctx_valid[s] && cfg.ctx[s] !== f_ctx[slot_frame[s]]) begin
          fail($sformatf("cfg.ctx[%0d] differs from the set of frame %0d", s, slot_frame[s]));
        end
        if (cfg.fstat[s] !== m_fstat[s]) begin
          fail($sformatf("cfg.fstat[%0d] 0x%h, expected 0x%h", s, cfg.fstat[s], m_fstat[s]));
        end
        if (cfg.rc_owner[s] !== rc_owner_view(s))
          fail($sformatf("cfg.rc_owner[%0d] %0d, expected %0d", s, cfg.rc_owner[s], rc_owner_view(s)
               ));
        if (cfg.dc_owner[s] !== dc_owner_view(s))
          fail($sformatf("cfg.dc_owner[%0d] %0d, expected %0d", s, cfg.dc_owner[s], dc_owner_view(s)
               ));
      end

      // APB transfer decided in this cycle, its first access cycle, and
      // answered in the next
      wr_now = 0;
      wr_ok = 0;
      a = {apb.paddr[15:2], 2'b00};
      info = reg_info(a);
      bm = strobe_mask(apb.pstrb);
      merged = '0;
      decide = apb.psel && apb.penable && !m_pready;
      next_pslverr = 0;
      next_rdata_valid = 0;
      next_prdata = '0;
      if (decide) begin
        merged = (read_view(a) & ~bm) | (apb.pwdata & bm);
        if (apb.pwrite) begin
          next_pslverr     = write_refused(a, merged);
          if (a == A_TBL_DATA && reg_value(A_TBL_SEL) [TBL_ID_W-1:0] inside {4'd7, 4'd8}) begin
            if (next_pslverr) cov_el_table_refused++;
            else cov_el_table_writes++;
          end
          next_rdata_valid = 1;
          wr_now           = 1;
          wr_ok            = !next_pslverr;
        end else begin
          next_pslverr     = !info.mapped;
          next_rdata_valid = info.mapped;
          next_prdata      = read_view(a);
        end
      end

      // Signature clears: the range cube at every admission, the Doppler cube at its stage start
      if (sig.rc_clear !== acq.grant || (acq.grant && sig.rc_clear_slot !== acq.slot))
        fail($sformatf("sig.rc_clear %0b slot %0b with grant %0b slot %0b", sig.rc_clear,
                       sig.rc_clear_slot, acq.grant, acq.slot));
      if (sig.dc_clear !== st_start[DOPPLER] ||
          (st_start[DOPPLER] && sig.dc_clear_slot !== 1'(st_next[DOPPLER] % 2)))
        fail($sformatf("sig.dc_clear %0b slot %0b with Doppler start %0b of frame %0d",
                       sig.dc_clear, sig.dc_clear_slot, st_start[DOPPLER], st_next[DOPPLER]));

      // Self-test request decided in this cycle
      selftest_write = wr_ok && a == A_CTRL && apb.pwdata[CTRL_SELFTEST_BIT] &&
                       bm[CTRL_SELFTEST_BIT];
      if (selftest_write && pending_now) cov_selftest_while_pending++;

      // Admission, judged on the state before the edge
      admit = acq.grant;
      if (acq.req && m_req_since < 0) m_req_since = cycle;
      if (!acq.req) m_req_since = -1;
      if (admit) begin
        n = m_frames;
        if (!acq.req) fail("grant without a request");
        if (!m_configured) fail("grant before the first commit");
        if (acq.frame !== 16'(n) || acq.slot !== 1'(n % 2)) begin
          fail($sformatf("grant for frame %0d slot %0d, expected frame %0d", acq.frame, acq.slot, n
               ));
        end
        if (n >= 2 && !happened(f_done[ANGLE][n-2]))
          fail($sformatf("frame %0d admitted before frame %0d is done", n, n - 2));
        if (wr_now && info.pending) cov_same_cycle_write++;
        if (wr_now && a == A_CTRL && merged[0]) cov_same_cycle_commit++;
        if (acq.req_generated && !pending_now) fail("generated frame admitted without a request");
        if (selftest_write) begin
          if (acq.req_generated) cov_selftest_gen_cycle++;
          else cov_selftest_stream_cycle++;
        end
        f_adm[n] = cycle;
        f_ctx[n] = m_armed ? pending_cfg() : f_ctx[n-1];
        f_ctx[n].generated = acq.req_generated;
        f_ctx[n].stream_count = 16'(m_stream_count);
        if (acq.req_generated) begin
          m_gen_pending = 0;
          cov_gen_admissions++;
        end else begin
          m_stream_count++;
        end
        m_armed = 0;
        slot_frame[n%2] = n;
        ctx_valid[n%2] = 1;
        m_frames++;
        m_req_since = -1;
      end else if (m_configured && m_req_since >= 0) begin
        n = m_frames;
        if (n < 2 || happened(f_done[ANGLE][n-2])) begin
          ready = m_req_since;
          if (n >= 2 && f_done[ANGLE][n-2] + 1 > ready) ready = f_done[ANGLE][n-2] + 1;
          if (m_configured_at + 1 > ready) ready = m_configured_at + 1;
          if (cycle > ready + 2)
            fail($sformatf("frame %0d not admitted although its slot is free", n));
        end else begin
          cov_admit_stall++;
        end
      end

      // End of acquisition
      if (acq.done) begin
        n = slot_frame[acq.done_slot];
        if (!in_flight(n) || f_acq[n] >= 0) begin
          fail("testbench: acquisition done for no frame");
        end else begin
          f_acq[n]   = cycle;
          f_abort[n] = acq.done_aborted;
        end
      end

      // Stage starts and dones
      for (int x = 0; x < 3; x++) begin
        n = st_next[x];
        if (st_start[x]) begin
          ready = stage_ready_at(x, n);
          if (st_busy[x]) fail($sformatf("stage %0d started while busy", x));
          if (ready < 0 || ready >= cycle) begin
            fail($sformatf("stage %0d started frame %0d before its conditions held", x, n));
          end
          if (st_frame[x] !== 16'(n) || st_slot[x] !== 1'(n % 2) || st_aborted[x] !== f_abort[n]) begin
            fail($sformatf(
                 "stage %0d start frame %0d slot %0d aborted %0b, expected %0d %0d %0b",
                 x,
                 st_frame[x],
                 st_slot[x],
                 st_aborted[x],
                 n,
                 n % 2,
                 f_abort[n]
                 ));
          end
          if (f_abort[n]) cov_aborted_stages++;
          f_start[x][n] = cycle;
          st_busy[x] = 1;
          st_next[x]++;
        end else if (!st_busy[x]) begin
          ready = stage_ready_at(x, n);
          if (ready >= 0 && cycle > ready + 2)
            fail($sformatf("stage %0d stalled on frame %0d ready %0d adm %0d", x, n, ready, f_adm[n]
                 ));
        end
        if (st_done[x] && st_busy[x]) begin
          f_done[x][st_next[x]-1] = cycle;
          st_busy[x] = 0;
        end
      end

      // Frame status, counters, error and interrupt status
      for (int s = 0; s < 2; s++) begin
        if (admit && (m_frames - 1) % 2 == s) m_fstat[s] = '0;
        if ((evt.line_abort && evt.line_abort_slot == 1'(s)) ||
            (acq.done && acq.done_aborted && acq.done_slot == 1'(s)))
          m_fstat[s].aborted = 1;
        if (evt.tile_read_error && evt.tile_read_error_slot == 1'(s))
          m_fstat[s].tile_read_error = 1;
        if (evt.tile_format_error && evt.tile_format_error_slot == 1'(s))
          m_fstat[s].format_error = 1;
        if ((evt.rc_write_error && evt.rc_write_error_slot == 1'(s)) ||
            (evt.dc_write_error && evt.dc_write_error_slot == 1'(s)))
          m_fstat[s].cube_write_error = 1;
        if (evt.range_overflow && evt.range_overflow_slot == 1'(s)) begin
          m_fstat[s].range_overflow = 1;
          if (m_fstat[s].range_overflow_count != 16'hFFFF) m_fstat[s].range_overflow_count++;
        end
        if (evt.doppler_overflow && evt.doppler_overflow_slot == 1'(s)) begin
          m_fstat[s].doppler_overflow = 1;
          if (m_fstat[s].doppler_overflow_count != 16'hFFFF) m_fstat[s].doppler_overflow_count++;
        end
      end

      m_cnt[C_FRAMES] += 32'(admit);
      m_cnt[C_ABORTS] += 32'(evt.line_abort);
      m_cnt[C_STALL] += 32'(evt.stall);
      m_cnt[C_DISCARD] += 32'(evt.discard);
      m_cnt[C_INTERFERENCE] += 32'(evt.interference);
      m_cnt[C_LINES] += 32'(evt.line_done);
      m_cnt[C_RANGE_SAT] += 32'(evt.range_overflow);
      m_cnt[C_DOPPLER_SAT] += 32'(evt.doppler_overflow);
      m_cnt[C_RING_ERRORS] += 32'(evt.ring_write_error);
      m_cnt[C_SNAP_ERRORS] += 32'(evt.snap_read_error);
      m_cnt[C_FRAMES_DONE] += 32'(evt.frame_done);
      m_cnt[C_FORMAT_ERRORS] += 32'(evt.tile_format_error) + 32'(evt.snap_format_error);

      err_set = {
        evt.tile_format_error || evt.snap_format_error,
        evt.list_overflow,
        evt.doppler_overflow,
        evt.range_overflow,
        evt.owner_refused,
        evt.snap_read_error,
        evt.ring_write_error,
        evt.rc_write_error || evt.dc_write_error,
        evt.tile_read_error,
        evt.line_abort
      };
      irq_set = {
        evt.stt_valid && evt.stt_status.failed,
        evt.ring_full,
        |(err_set & ~m_err),
        evt.line_abort,
        evt.frame_done,
        evt.records_irq
      };
      if (irq_set[I_SELFTEST]) cov_stt_irq++;

      // Self-test result with the reserved bits read as zero
      if (evt.stt_valid) begin
        m_stt_status = 32'(evt.stt_status) & 32'h1F3F_FFFF;
        for (int i = 0; i < 3; i++) m_stt_sig[i] = evt.stt_sig[i];
      end

      // Register writes
      if (wr_ok) begin
        case (a)
          A_IRQ_STATUS: begin
            if (|(apb.pwdata[IRQ_BITS-1:0] & bm[IRQ_BITS-1:0] & irq_set)) cov_w1c_vs_event++;
            m_irq &= ~(apb.pwdata[IRQ_BITS-1:0] & bm[IRQ_BITS-1:0]);
          end
          A_ERR_STATUS: begin
            if (|(apb.pwdata[ERR_BITS-1:0] & bm[ERR_BITS-1:0] & err_set)) cov_w1c_vs_event++;
            m_err &= ~(apb.pwdata[ERR_BITS-1:0] & bm[ERR_BITS-1:0]);
          end
          A_CLIP_FLAGS: m_clip &= ~(apb.pwdata[15:0] & bm[15:0]);
          A_CTRL: begin
            m_reg[a[15:2]] = merged & 32'h2;
            if (selftest_write && !pending_now) m_gen_pending = 1;
            if (merged[0] && !armed_now) begin
              m_armed = 1;
              if (!m_configured) m_configured_at = cycle;
              m_configured = 1;
            end
          end
          A_TBL_DATA: begin
            exp_tbl = 1;
            exp_tbl_id = reg_value(A_TBL_SEL) [TBL_ID_W-1:0];
            exp_tbl_set = reg_value(A_TBL_SEL) [8];
            exp_tbl_index = reg_value(A_TBL_INDEX) [15:0];
            exp_tbl_data = apb.pwdata & bm;
            m_reg[A_TBL_INDEX[15:2]] = 32'(16'(exp_tbl_index + 16'd1));
          end
          default: m_reg[a[15:2]] = merged & info.mask;
        endcase
      end

      m_irq  = m_irq | irq_set;
      m_err  = m_err | err_set;
      m_clip = m_clip | evt.clip;

      // Angle hold as seen by the start decision of this cycle
      if (hold_now) begin
        m_hold_zero_since = cycle + 1;
      end
      m_hold_prev = hold_now;

      // Response registers for the next cycle
      m_pready      = decide;
      m_pslverr     = next_pslverr;
      m_rdata_valid = next_rdata_valid;
      m_prdata      = next_prdata;
    end
  end
