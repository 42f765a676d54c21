// Writer frame checker

module mrs_pcw_chk
  import mrs_pkg::*;
(
  input logic                               clk,
  input logic                               rst_n,
  input logic                               idle,
  input logic                               records,
  input logic                               start,
  input logic                               done,
  input logic                               meta_ready,
  input logic                               bf_ready,
  input logic                               dml1_ready,
  input logic                               dml2_ready,
  input logic                               dmle_ready,
  input logic                               meta_valid,
  input logic                               meta_end,
  input logic                               meta_read_error,
  input logic                               meta_format_error,
  input logic          [     DOPPLER_W-1:0] meta_doppler,
  input mrs_ddm_res_t                       meta_ddm,
  input logic                               frame_ddm,
  input logic          [               3:0] frame_n_tx,
  input logic                               frame_dmle,
  input mrs_dmle_res_t                      dmle_result,
  input mrs_vel_res_t                       meta_vel,
  input logic                               meta_vel_no_map,
  input logic                               frame_vel,
  input logic          [       VEL_K_W-1:0] frame_vel_k,
  input logic                               frame_aborted,
  input logic                               record_taken,
  input logic signed   [DOPPLER_FULL_W-1:0] record_full,
  input logic                               record_resolved,
  input logic                               record_weak,
  input logic                               summary_taken,
  input logic          [         SEQ_W-1:0] summary_records,
  input logic                               summary_vel,
  input logic                               summary_no_map,
  input logic          [         SEQ_W-1:0] summary_resolved,

  // Self-test
  input logic                               frame_tone,
  input logic                               frame_generated,
  input logic                               rec_clear,
  input logic                               record_issue,
  input logic                               cell_valid,
  input logic                               issued_generated,
  input logic                               record_generated,
  input logic                               summary_tone,
  input logic                               summary_generated,
  input logic                               summary_failed,
  input logic          [     SIG_OUT_W-1:0] summary_sig_rc,
  input logic          [     SIG_OUT_W-1:0] summary_sig_dc,
  input logic          [     SIG_OUT_W-1:0] summary_sig_rec,
  input logic          [    CELL_OUT_W-1:0] summary_cell,
  input logic                               stt_valid
);

  localparam logic signed [DDM_EXP_W-1:0] EXP_MAX = 6;
  localparam int VEL_FULL_MIN = -1984;
  localparam int VEL_FULL_MAX = 1983;

  logic                             summary_seen_q;
  logic                             summary_tone_q;
  logic                             detection;
  logic                             end_marker;
  logic                             vel_seen_q;
  logic signed [DOPPLER_FULL_W-1:0] folded;
  logic signed [DOPPLER_FULL_W-1:0] half_span;

  assign detection  = records && meta_valid && !meta_end;
  assign end_marker = records && meta_valid && meta_end;
  assign folded     = {{(DOPPLER_FULL_W - DOPPLER_W) {meta_doppler[DOPPLER_W-1]}}, meta_doppler};
  assign half_span  = signed'(DOPPLER_FULL_W'(frame_n_tx) * DOPPLER_FULL_W'(N_DOPPLER / 2));

  // One frame at a time
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> idle);
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  // Results are taken only inside a frame, together with their detection
  a_take_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) meta_ready |-> records);
  a_take_together :
  assert property (@(posedge clk) disable iff (!rst_n)
    bf_ready |-> meta_ready && dml1_ready && dmle_ready);
  a_dmle_together :
  assert property (@(posedge clk) disable iff (!rst_n) dmle_ready |-> bf_ready);
  a_dml2_with_dml1 :
  assert property (@(posedge clk) disable iff (!rst_n) dml2_ready |-> dml1_ready);

  // A snapshot format error is also a read error, and an end marker carries neither
  a_format_read_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    meta_valid && meta_format_error |-> meta_read_error && !meta_end);

  // A TDM detection has no demultiplexer result
  a_tdm_no_ddm :
  assert property (@(posedge clk) disable iff (!rst_n) detection && !frame_ddm |-> meta_ddm == '0);

  // A DDM detection has a rotation below M and a full index that folds onto its bin
  a_ddm_rotation :
  assert property (@(posedge clk) disable iff (!rst_n)
    detection && frame_ddm |-> meta_ddm.rotation < frame_n_tx);
  a_ddm_full_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    detection && frame_ddm |-> (meta_ddm.doppler_full >= -half_span) &&
                               (meta_ddm.doppler_full < half_span) &&
                               (meta_ddm.doppler_full[DOPPLER_W-1:0] == meta_doppler));
  a_ddm_exp_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    detection && frame_ddm |-> meta_ddm.exp <= EXP_MAX);

  // A failed DDM snapshot keeps only the signed folded bin
  a_ddm_failed :
  assert property (@(posedge clk) disable iff (!rst_n)
    detection && frame_ddm && meta_read_error |-> !meta_ddm.weak_rotation &&
                                                  (meta_ddm.rotation == '0) &&
                                                  (meta_ddm.exp == '0) &&
                                                  (meta_ddm.doppler_full == folded));

  // A detection that elevation DML skips has a zero result, and a computed one
  // has one or two targets
  a_dmle_skipped :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmle_ready && (!frame_dmle || meta_read_error) |-> dmle_result == '0);
  a_dmle_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmle_ready && frame_dmle && !meta_read_error |-> dmle_result.count inside {2'd1, 2'd2});

  // Velocity disambiguation is a TDM feature and gives nothing with the feature off
  a_vel_tdm :
  assert property (@(posedge clk) disable iff (!rst_n) records && frame_vel |-> !frame_ddm);
  a_vel_off :
  assert property (@(posedge clk) disable iff (!rst_n) detection && !frame_vel |-> meta_vel == '0);
  a_vel_end_off :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_marker && !frame_vel |-> !meta_vel_no_map);

  // Only a resolved detection has a wrap count, within -K to K, and a weak one is
  // unresolved. The tone cell of a frame with the tone on takes its programmed
  // wrap count, which may lie outside -K to K
  a_vel_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    detection && frame_vel |-> (meta_vel.resolved || (meta_vel.k == '0)) &&
                               !(meta_vel.resolved && meta_vel.weak_rival) &&
                               (frame_tone || ((int'(meta_vel.k) <= int'(frame_vel_k)) &&
                                               (int'(meta_vel.k) >= -int'(frame_vel_k)))));

  // An aborted frame never has a usable kept map, and a frame without one resolves
  // nothing but the tone cell of a frame with the tone on
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      vel_seen_q <= 1'b0;
    end else if (detection && meta_ready && (meta_vel.resolved || meta_vel.weak_rival)) begin
      vel_seen_q <= 1'b1;
    end
  end

  a_vel_aborted_no_map :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_marker && frame_vel && frame_aborted |-> meta_vel_no_map);
  a_vel_no_map_unresolved :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_marker && frame_vel && meta_vel_no_map && !frame_tone |-> !vel_seen_q);

  // Records of a frame with the feature off carry the fields of release 1.3
  a_vel_record_off :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_taken && !frame_vel |-> !record_resolved && !record_weak &&
                                   (record_full == meta_ddm.doppler_full));

  // With the feature on, the unwrapped index folds onto the bin and is d_s when unresolved
  a_vel_record_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_taken && frame_vel |-> (record_full[DOPPLER_W-1:0] == meta_doppler) &&
                                  (int'(record_full) >= VEL_FULL_MIN) &&
                                  (int'(record_full) <= VEL_FULL_MAX) &&
                                  (record_resolved || (record_full == folded)) &&
                                  (record_resolved == meta_vel.resolved) &&
                                  (record_weak == meta_vel.weak_rival));

  // Summary fields of the feature
  a_vel_summary_off :
  assert property (@(posedge clk) disable iff (!rst_n)
    summary_taken && !frame_vel |-> !summary_vel && !summary_no_map &&
                                    (summary_resolved == '0));
  a_vel_summary_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    summary_taken |-> (summary_resolved <= summary_records) &&
                      (!summary_no_map || (summary_resolved <= SEQ_W'(frame_tone))));

  // The records signature restarts at every frame start and is read once per
  // frame, after the last record has gone through it
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      summary_seen_q <= 1'b0;
    end else if (summary_taken) begin
      summary_seen_q <= 1'b1;
    end
  end

  a_rec_sig_restart :
  assert property (@(posedge clk) disable iff (!rst_n) rec_clear == (idle && start));
  a_rec_sig_once :
  assert property (@(posedge clk) disable iff (!rst_n) summary_taken |-> !summary_seen_q);
  a_rec_sig_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    summary_taken |-> !$past(record_issue) && !$past(record_issue, 2));

  // The tone-cell check judges issued records only
  a_cell_issued :
  assert property (@(posedge clk) disable iff (!rst_n) cell_valid |-> $past(record_issue));

  // Every record of a generated frame carries the flag, and no other record does
  a_generated_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_taken |-> record_generated == frame_generated);
  a_generated_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_issue |-> issued_generated == frame_generated);

  // A frame with the tone off has no self-test fields, and flag 15 follows the outcomes
  a_tone_off_summary :
  assert property (@(posedge clk) disable iff (!rst_n)
    summary_taken && !frame_tone |-> !summary_tone && !summary_generated && !summary_failed &&
                                     (summary_sig_rc == '0) && (summary_sig_dc == '0) &&
                                     (summary_sig_rec == '0) && (summary_cell == '0));
  a_summary_failed :
  assert property (@(posedge clk) disable iff (!rst_n)
    summary_taken |-> summary_failed == ((summary_cell == CELL_FAILED) ||
                                         (summary_sig_rc == SIG_FAILED) ||
                                         (summary_sig_dc == SIG_FAILED) ||
                                         (summary_sig_rec == SIG_FAILED)));

  // The self-test event comes with the frame-done pulse of every frame with
  // the tone on, and with no other
  always_ff @(posedge clk) begin
    if (summary_taken) begin
      summary_tone_q <= frame_tone;
    end
  end

  a_stt_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) stt_valid |-> done);
  a_stt_tone :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> stt_valid == summary_tone_q);

endmodule
