// Pending configuration set

module mrs_ctrl_pending
  import mrs_pkg::*;
  import mrs_ctrl_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Accepted write of the register file, merged with the read view
  input logic                 write,
  input mrs_reg_addr_t        addr,
  input logic          [31:0] merged,

  output logic     [31:0] read_view,
  output logic            set_ok,
  output mrs_cfg_t        pending
);

  // Reset view of the pending set
  function automatic mrs_cfg_t pending_reset();
    mrs_cfg_t value;
    value                    = '0;
    value.n_tx               = 4'(N_TX_MAX);
    value.n_loop             = 8'(N_LOOP_MAX);
    value.n_samp             = 9'(N_SAMP_MAX);
    value.n_range            = 9'(N_RANGE_MAX);
    value.recip_ns           = 16'd256;
    value.range_shift        = RANGE_SHIFT_RESET;
    value.doppler_shift      = DOPPLER_SHIFT_RESET;
    value.table_set          = 1'b0;
    value.cfar_os            = CFAR_CTRL_RESET[0];
    value.cfar_guard_range   = CFAR_CTRL_RESET[5:4];
    value.cfar_guard_doppler = CFAR_CTRL_RESET[9:8];
    value.cfar_train_range   = CFAR_CTRL_RESET[15:12];
    value.cfar_train_doppler = CFAR_CTRL_RESET[19:16];
    value.cfar_os_k          = CFAR_CTRL_RESET[28:24];
    value.cfar_scale         = CFAR_SCALE_RESET;
    value.dml_tau1           = DML_TAU1_RESET;
    value.dml_tau_noise      = DML_TAU_NOISE_RESET;
    value.dml_tau2           = DML_TAU2_RESET;
    value.dml_req_cap        = DML_REQ_CAP_RESET;
    value.intf_enable        = 1'b0;
    value.intf_threshold     = 32'hFFFF_FFFF;
    value.intf_taper         = 4'd0;
    value.ddm                = 1'b0;
    value.n_ddm              = N_DDM_RESET;
    value.ddm_weak           = DDM_WEAK_RESET;
    value.dmle               = 1'b0;
    value.dmle_len           = DMLE_LEN_RESET;
    value.dmle_tau1          = DMLE_TAU1_RESET;
    value.dmle_tau_noise     = DMLE_TAU_NOISE_RESET;
    value.dmle_tau2          = DMLE_TAU2_RESET;
    value.vel                = 1'b0;
    value.vel_k              = VEL_K_RESET;
    value.vel_rho_even       = VEL_RHO_RESET;
    value.vel_rho_odd        = VEL_RHO_RESET;
    value.vel_mu_even        = '0;
    value.vel_mu_odd         = '0;
    value.vel_cand           = VEL_CAND_RESET;
    value.vel_gain           = '0;
    value.vel_weak           = VEL_WEAK_RESET;
    return value;
  endfunction

  mrs_cfg_t pending_q;
  logic     geometry_ok;
  logic     ddm_ok;
  logic     dmle_ok;
  logic     vel_ok;
  logic     tone_ok;

  // Read view, zero outside the pending set
  always_comb begin
    read_view = '0;
    case (addr)
      REG_N_TX:           read_view[3:0] = pending_q.n_tx;
      REG_N_LOOP:         read_view[7:0] = pending_q.n_loop;
      REG_N_SAMP:         read_view[8:0] = pending_q.n_samp;
      REG_N_RANGE:        read_view[8:0] = pending_q.n_range;
      REG_RECIP_NS:       read_view[15:0] = pending_q.recip_ns;
      REG_RANGE_SHIFT:    read_view[7:0] = pending_q.range_shift;
      REG_DOPPLER_SHIFT:  read_view[6:0] = pending_q.doppler_shift;
      REG_TABLE_SET:      read_view[0] = pending_q.table_set;
      REG_CFAR_CTRL: begin
        read_view[0]     = pending_q.cfar_os;
        read_view[5:4]   = pending_q.cfar_guard_range;
        read_view[9:8]   = pending_q.cfar_guard_doppler;
        read_view[15:12] = pending_q.cfar_train_range;
        read_view[19:16] = pending_q.cfar_train_doppler;
        read_view[28:24] = pending_q.cfar_os_k;
      end
      REG_CFAR_SCALE:     read_view[15:0] = pending_q.cfar_scale;
      REG_DML_TAU1:       read_view[15:0] = pending_q.dml_tau1;
      REG_DML_TAU_NOISE:  read_view[15:0] = pending_q.dml_tau_noise;
      REG_DML_TAU2:       read_view[15:0] = pending_q.dml_tau2;
      REG_DML_REQ_CAP:    read_view[12:0] = pending_q.dml_req_cap;
      REG_INTF_CTRL: begin
        read_view[0]    = pending_q.intf_enable;
        read_view[11:8] = pending_q.intf_taper;
      end
      REG_INTF_THRESHOLD: read_view = pending_q.intf_threshold;
      REG_RC_BASE0_LO:    read_view[31:BASE_LSB] = pending_q.rc_base0[31:BASE_LSB];
      REG_RC_BASE0_HI:    read_view[AXI_ADDR_W-33:0] = pending_q.rc_base0[AXI_ADDR_W-1:32];
      REG_RC_BASE1_LO:    read_view[31:BASE_LSB] = pending_q.rc_base1[31:BASE_LSB];
      REG_RC_BASE1_HI:    read_view[AXI_ADDR_W-33:0] = pending_q.rc_base1[AXI_ADDR_W-1:32];
      REG_DC_BASE0_LO:    read_view[31:BASE_LSB] = pending_q.dc_base0[31:BASE_LSB];
      REG_DC_BASE0_HI:    read_view[AXI_ADDR_W-33:0] = pending_q.dc_base0[AXI_ADDR_W-1:32];
      REG_DC_BASE1_LO:    read_view[31:BASE_LSB] = pending_q.dc_base1[31:BASE_LSB];
      REG_DC_BASE1_HI:    read_view[AXI_ADDR_W-33:0] = pending_q.dc_base1[AXI_ADDR_W-1:32];
      REG_CUBE_FORMAT:    read_view[CUBE_FORMAT_BFP] = pending_q.cube_bfp;
      REG_MIMO_MODE:      read_view[MIMO_MODE_DDM] = pending_q.ddm;
      REG_N_DDM:          read_view[3:0] = pending_q.n_ddm;
      REG_DDM_WEAK:       read_view[DDM_WEAK_W-1:0] = pending_q.ddm_weak;
      REG_DMLE_CTRL: begin
        read_view[DMLE_CTRL_ENABLE]        = pending_q.dmle;
        read_view[DMLE_CTRL_LEN+:EL_LEN_W] = pending_q.dmle_len;
      end
      REG_DMLE_TAU1:      read_view[15:0] = pending_q.dmle_tau1;
      REG_DMLE_TAU_NOISE: read_view[15:0] = pending_q.dmle_tau_noise;
      REG_DMLE_TAU2:      read_view[15:0] = pending_q.dmle_tau2;
      REG_TONE_CTRL: begin
        read_view[TONE_CTRL_ADD]                 = pending_q.tone_add;
        read_view[TONE_CTRL_NOISE+:TONE_NOISE_W] = pending_q.tone_noise;
      end
      REG_TONE_ALPHA:     read_view[TONE_PHASE_W-1:0] = pending_q.tone_alpha;
      REG_TONE_BETA:      read_view[TONE_PHASE_W-1:0] = pending_q.tone_beta;
      REG_TONE_SEED:      read_view = pending_q.tone_seed;
      REG_CHECK_CELL: begin
        read_view[CHECK_CELL_RANGE+:RANGE_W]     = pending_q.check_range;
        read_view[CHECK_CELL_DOPPLER+:DOPPLER_W] = pending_q.check_doppler;
        read_view[CHECK_CELL_K+:VEL_KS_W]        = pending_q.check_k;
        read_view[CHECK_CELL_ENABLE]             = pending_q.check_cell;
      end
      REG_CHECK_ANGLE: begin
        read_view[CHECK_ANGLE_AZ+:STEER_W]  = pending_q.check_az;
        read_view[CHECK_ANGLE_TOL+:STEER_W] = pending_q.check_az_tol;
        read_view[CHECK_ANGLE_SNR+:SNR_W]   = pending_q.check_snr;
      end
      REG_SIG_CTRL:       read_view[SIG_NUM-1:0] = pending_q.sig_enable;
      REG_SIG_RC_EXPECT:  read_view = pending_q.sig_expected[SIG_RC];
      REG_SIG_DC_EXPECT:  read_view = pending_q.sig_expected[SIG_DC];
      REG_SIG_REC_EXPECT: read_view = pending_q.sig_expected[SIG_REC];
      REG_VEL_CTRL: begin
        read_view[VEL_CTRL_ENABLE]     = pending_q.vel;
        read_view[VEL_CTRL_K+:VEL_K_W] = pending_q.vel_k;
      end
      REG_VEL_RHO_EVEN:   read_view[VEL_RHO_W-1:0] = pending_q.vel_rho_even;
      REG_VEL_RHO_ODD:    read_view[VEL_RHO_W-1:0] = pending_q.vel_rho_odd;
      REG_VEL_MU_EVEN:    read_view[VEL_MU_W-1:0] = pending_q.vel_mu_even;
      REG_VEL_MU_ODD:     read_view[VEL_MU_W-1:0] = pending_q.vel_mu_odd;
      REG_VEL_CAND:       read_view[VEL_MARGIN_W-1:0] = pending_q.vel_cand;
      REG_VEL_GAIN:       read_view[VEL_MARGIN_W-1:0] = pending_q.vel_gain;
      REG_VEL_WEAK:       read_view[VEL_MARGIN_W-1:0] = pending_q.vel_weak;
      default:            ;
    endcase
  end

  // Commit checks
  assign geometry_ok = (pending_q.n_tx >= 4'(N_TX_MIN)) && (pending_q.n_tx <= 4'(N_TX_MAX)) &&
                       (pending_q.n_loop >= 8'(N_LOOP_MIN)) &&
                       (pending_q.n_loop <= 8'(N_LOOP_MAX)) &&
                       !pending_q.n_samp[0] && (pending_q.n_samp >= 9'(N_SAMP_MIN)) &&
                       (pending_q.n_samp <= 9'(N_SAMP_MAX)) &&
                       !pending_q.n_range[0] && (pending_q.n_range >= 9'(N_RANGE_MIN)) &&
                       (pending_q.n_range <= 9'(N_RANGE_MAX));

  // A DDM frame needs two sub-bands or more and at least one empty sub-band
  assign ddm_ok = !pending_q.ddm ||
                  ((pending_q.n_tx >= 4'(DDM_M_MIN)) && (pending_q.n_ddm >= 4'(N_DDM_MIN)) &&
                   (pending_q.n_ddm < pending_q.n_tx));

  // Check the elevation element count only with elevation DML on
  assign dmle_ok = !pending_q.dmle ||
                   ((pending_q.dmle_len >= EL_LEN_W'(DMLE_LEN_MIN)) &&
                    (pending_q.dmle_len <= EL_LEN_W'(DMLE_LEN_MAX)));

  // Check the velocity disambiguation limits only with the feature on, which DDM excludes
  assign vel_ok = !pending_q.vel ||
                  (!pending_q.ddm && (pending_q.vel_k != '0) &&
                   (pending_q.vel_rho_even >= VEL_RHO_MIN) &&
                   (pending_q.vel_rho_even <= VEL_RHO_MAX) &&
                   (pending_q.vel_rho_odd >= VEL_RHO_MIN) &&
                   (pending_q.vel_rho_odd <= VEL_RHO_MAX));

  // Tone cell inside the frame, its wrap count and the noise width within range
  assign tone_ok = (!pending_q.check_cell || ({1'b0, pending_q.check_range} < pending_q.n_range)) &&
                   (pending_q.check_k != CHECK_K_REFUSED) &&
                   (pending_q.tone_noise <= TONE_NOISE_W'(TONE_NOISE_MAX));

  assign set_ok = geometry_ok && ddm_ok && dmle_ok && vel_ok && tone_ok;

  // Pending set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= pending_reset();
    end else if (write) begin
      case (addr)
        REG_N_TX:           pending_q.n_tx <= merged[3:0];
        REG_N_LOOP:         pending_q.n_loop <= merged[7:0];
        REG_N_SAMP:         pending_q.n_samp <= merged[8:0];
        REG_N_RANGE:        pending_q.n_range <= merged[8:0];
        REG_RECIP_NS:       pending_q.recip_ns <= merged[15:0];
        REG_RANGE_SHIFT:    pending_q.range_shift <= merged[7:0];
        REG_DOPPLER_SHIFT:  pending_q.doppler_shift <= merged[6:0];
        REG_TABLE_SET:      pending_q.table_set <= merged[0];
        REG_CFAR_CTRL: begin
          pending_q.cfar_os            <= merged[0];
          pending_q.cfar_guard_range   <= merged[5:4];
          pending_q.cfar_guard_doppler <= merged[9:8];
          pending_q.cfar_train_range   <= merged[15:12];
          pending_q.cfar_train_doppler <= merged[19:16];
          pending_q.cfar_os_k          <= merged[28:24];
        end
        REG_CFAR_SCALE:     pending_q.cfar_scale <= merged[15:0];
        REG_DML_TAU1:       pending_q.dml_tau1 <= merged[15:0];
        REG_DML_TAU_NOISE:  pending_q.dml_tau_noise <= merged[15:0];
        REG_DML_TAU2:       pending_q.dml_tau2 <= merged[15:0];
        REG_DML_REQ_CAP:    pending_q.dml_req_cap <= merged[12:0];
        REG_INTF_CTRL: begin
          pending_q.intf_enable <= merged[0];
          pending_q.intf_taper  <= merged[11:8];
        end
        REG_INTF_THRESHOLD: pending_q.intf_threshold <= merged;
        REG_RC_BASE0_LO:    pending_q.rc_base0[31:BASE_LSB] <= merged[31:BASE_LSB];
        REG_RC_BASE0_HI:    pending_q.rc_base0[AXI_ADDR_W-1:32] <= merged[AXI_ADDR_W-33:0];
        REG_RC_BASE1_LO:    pending_q.rc_base1[31:BASE_LSB] <= merged[31:BASE_LSB];
        REG_RC_BASE1_HI:    pending_q.rc_base1[AXI_ADDR_W-1:32] <= merged[AXI_ADDR_W-33:0];
        REG_DC_BASE0_LO:    pending_q.dc_base0[31:BASE_LSB] <= merged[31:BASE_LSB];
        REG_DC_BASE0_HI:    pending_q.dc_base0[AXI_ADDR_W-1:32] <= merged[AXI_ADDR_W-33:0];
        REG_DC_BASE1_LO:    pending_q.dc_base1[31:BASE_LSB] <= merged[31:BASE_LSB];
        REG_DC_BASE1_HI:    pending_q.dc_base1[AXI_ADDR_W-1:32] <= merged[AXI_ADDR_W-33:0];
        REG_CUBE_FORMAT:    pending_q.cube_bfp <= merged[CUBE_FORMAT_BFP];
        REG_MIMO_MODE:      pending_q.ddm <= merged[MIMO_MODE_DDM];
        REG_N_DDM:          pending_q.n_ddm <= merged[3:0];
        REG_DDM_WEAK:       pending_q.ddm_weak <= merged[DDM_WEAK_W-1:0];
        REG_DMLE_CTRL: begin
          pending_q.dmle     <= merged[DMLE_CTRL_ENABLE];
          pending_q.dmle_len <= merged[DMLE_CTRL_LEN+:EL_LEN_W];
        end
        REG_DMLE_TAU1:      pending_q.dmle_tau1 <= merged[15:0];
        REG_DMLE_TAU_NOISE: pending_q.dmle_tau_noise <= merged[15:0];
        REG_DMLE_TAU2:      pending_q.dmle_tau2 <= merged[15:0];
        REG_TONE_CTRL: begin
          pending_q.tone_add   <= merged[TONE_CTRL_ADD];
          pending_q.tone_noise <= merged[TONE_CTRL_NOISE+:TONE_NOISE_W];
        end
        REG_TONE_ALPHA:     pending_q.tone_alpha <= merged[TONE_PHASE_W-1:0];
        REG_TONE_BETA:      pending_q.tone_beta <= merged[TONE_PHASE_W-1:0];
        REG_TONE_SEED:      pending_q.tone_seed <= merged;
        REG_CHECK_CELL: begin
          pending_q.check_range   <= merged[CHECK_CELL_RANGE+:RANGE_W];
          pending_q.check_doppler <= merged[CHECK_CELL_DOPPLER+:DOPPLER_W];
          pending_q.check_k       <= merged[CHECK_CELL_K+:VEL_KS_W];
          pending_q.check_cell    <= merged[CHECK_CELL_ENABLE];
        end
        REG_CHECK_ANGLE: begin
          pending_q.check_az     <= merged[CHECK_ANGLE_AZ+:STEER_W];
          pending_q.check_az_tol <= merged[CHECK_ANGLE_TOL+:STEER_W];
          pending_q.check_snr    <= merged[CHECK_ANGLE_SNR+:SNR_W];
        end
        REG_SIG_CTRL:       pending_q.sig_enable <= merged[SIG_NUM-1:0];
        REG_SIG_RC_EXPECT:  pending_q.sig_expected[SIG_RC] <= merged;
        REG_SIG_DC_EXPECT:  pending_q.sig_expected[SIG_DC] <= merged;
        REG_SIG_REC_EXPECT: pending_q.sig_expected[SIG_REC] <= merged;
        REG_VEL_CTRL: begin
          pending_q.vel   <= merged[VEL_CTRL_ENABLE];
          pending_q.vel_k <= merged[VEL_CTRL_K+:VEL_K_W];
        end
        REG_VEL_RHO_EVEN:   pending_q.vel_rho_even <= merged[VEL_RHO_W-1:0];
        REG_VEL_RHO_ODD:    pending_q.vel_rho_odd <= merged[VEL_RHO_W-1:0];
        REG_VEL_MU_EVEN:    pending_q.vel_mu_even <= merged[VEL_MU_W-1:0];
        REG_VEL_MU_ODD:     pending_q.vel_mu_odd <= merged[VEL_MU_W-1:0];
        REG_VEL_CAND:       pending_q.vel_cand <= merged[VEL_MARGIN_W-1:0];
        REG_VEL_GAIN:       pending_q.vel_gain <= merged[VEL_MARGIN_W-1:0];
        REG_VEL_WEAK:       pending_q.vel_weak <= merged[VEL_MARGIN_W-1:0];
        default:            ;
      endcase
    end
  end

  assign pending = pending_q;

endmodule
