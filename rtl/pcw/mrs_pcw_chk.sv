// Writer frame checker

module mrs_pcw_chk
  import mrs_pkg::*;
(
  input logic                          clk,
  input logic                          rst_n,
  input logic                          idle,
  input logic                          records,
  input logic                          start,
  input logic                          done,
  input logic                          meta_ready,
  input logic                          bf_ready,
  input logic                          dml1_ready,
  input logic                          dml2_ready,
  input logic                          dmle_ready,
  input logic                          meta_valid,
  input logic                          meta_end,
  input logic                          meta_read_error,
  input logic                          meta_format_error,
  input logic          [DOPPLER_W-1:0] meta_doppler,
  input mrs_ddm_res_t                  meta_ddm,
  input logic                          frame_ddm,
  input logic          [          3:0] frame_n_tx,
  input logic                          frame_dmle,
  input mrs_dmle_res_t                 dmle_result
);

  localparam logic signed [DDM_EXP_W-1:0] EXP_MAX = 6;

  logic                             detection;
  logic signed [DOPPLER_FULL_W-1:0] folded;
  logic signed [DOPPLER_FULL_W-1:0] half_span;

  assign detection = records && meta_valid && !meta_end;
  assign folded    = {{(DOPPLER_FULL_W - DOPPLER_W) {meta_doppler[DOPPLER_W-1]}}, meta_doppler};
  assign half_span = signed'(DOPPLER_FULL_W'(frame_n_tx) * DOPPLER_FULL_W'(N_DOPPLER / 2));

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

endmodule
