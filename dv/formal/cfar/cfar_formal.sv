// CFAR list proof harness

module cfar_formal
  import mrs_pkg::*;
#(
  localparam int unsigned CELLS = 6,
  localparam int unsigned LEN_W = DET_IDX_W + 1,
  localparam int unsigned KEY_W = 24,
  localparam int unsigned INDEX_W = KEY_W - SNR_W
) (
  input logic                   clk,
  input logic                   reset,
  input logic                   start_choice,
  input logic                   start_aborted,
  input logic                   start_slot,
  input logic                   angle_choice,
  input logic                   det_ready,
  input logic [      CELLS-1:0] hit_in,
  input logic [CELLS*SNR_W-1:0] snr_in
);

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_DETECT,
    PHASE_LISTED,
    PHASE_ANGLE
  } phase_e;

  logic init_q = 1'b1;
  logic rst_n;

  // Reset in the first cycle, and later whenever the solver asks
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q && !reset;

  mrs_cfg_if cfg ();
  mrs_stage_if stage ();
  mrs_stage_if angle_stage ();
  mrs_nci_if nci ();
  mrs_evt_if evt ();
  mrs_vel_if vel ();
  mrs_hs_if #(.W($bits(mrs_det_msg_t))) det (.clk(clk), .rst_n(rst_n));

  mrs_cfar u_cfar (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg        (cfg),
    .stage      (stage),
    .angle_stage(angle_stage),
    .nci        (nci),
    .det        (det),
    .evt        (evt),
    .vel        (vel)
  );

  // Settings, which the stand-in datapath ignores
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      cfg.ctx[s] = '0;
    end
  end

  assign nci.wr    = 1'b0;
  assign nci.addr  = '0;
  assign nci.data  = '0;
  assign det.ready = det_ready;

  // Velocity disambiguation is off in every context, so its link stays idle
  assign vel.req_ready   = 1'b1;
  assign vel.res_valid   = 1'b0;
  assign vel.res         = '0;
  assign vel.dilate_done = 1'b0;
  assign vel.no_map      = 1'b0;

  //--------------------------------------------------------------------------
  // Detection, then the angle stage that streams the list

  phase_e               phase_q;
  logic [CELLS-1:0]     hit_q;
  logic [CELLS*SNR_W-1:0] snr_q;
  mrs_det_msg_t         det_out;
  logic                 det_pop;
  logic                 end_pop;
  logic                 angle_done_q;

  assign det_out = det.data;
  assign det_pop = det.valid && det.ready;
  assign end_pop = det_pop && det_out.is_end;

  assign stage.start         = rst_n && (phase_q == PHASE_IDLE) && start_choice;
  assign stage.slot          = start_slot;
  assign stage.aborted       = start_aborted;
  assign stage.frame         = '0;
  assign angle_stage.start   = rst_n && (phase_q == PHASE_LISTED) && angle_choice;
  assign angle_stage.slot    = start_slot;
  assign angle_stage.aborted = 1'b0;
  assign angle_stage.frame   = '0;
  assign angle_stage.done    = angle_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q      <= PHASE_IDLE;
      angle_done_q <= 1'b0;
    end else begin
      angle_done_q <= end_pop;
      case (phase_q)
        PHASE_IDLE:   if (stage.start) phase_q <= PHASE_DETECT;
        PHASE_DETECT: if (stage.done) phase_q <= PHASE_LISTED;
        PHASE_LISTED: if (angle_stage.start) phase_q <= PHASE_ANGLE;
        default:      if (angle_done_q) phase_q <= PHASE_IDLE;
      endcase
    end
  end

  // The map holds still from the stage start until the next start
  always_ff @(posedge clk) begin
    if (phase_q == PHASE_IDLE) begin
      hit_q <= hit_in;
      snr_q <= snr_in;
    end
  end

  assign u_cfar.u_detect.hit_table = hit_q;
  assign u_cfar.u_detect.snr_table = snr_q;

  //--------------------------------------------------------------------------
  // Expected outcome, with every hit counted and the highest keys kept

  logic [KEY_W-1:0] key[CELLS];
  logic [     31:0] rank[CELLS];
  logic [CELLS-1:0] keep;
  logic [     31:0] hits;
  logic [     31:0] kept;

  always_comb begin
    hits = '0;
    for (int c = 0; c < CELLS; c++) begin
      key[c] = {snr_q[c*SNR_W+:SNR_W], ~INDEX_W'(hits)};
      hits   = hits + 32'(hit_q[c]);
    end
    for (int c = 0; c < CELLS; c++) begin
      rank[c] = '0;
      for (int other = 0; other < CELLS; other++) begin
        rank[c] = rank[c] + 32'(hit_q[other] && (key[other] > key[c]));
      end
      keep[c] = hit_q[c] && (rank[c] < DET_MAX);
    end
    kept = (hits > DET_MAX) ? DET_MAX : hits;
  end

  // Shadow copy of the list as written
  mrs_det_t shadow_q[DET_MAX];
  logic [LEN_W-1:0] sent_q;
  logic [LEN_W-1:0] cell_row;
  logic             aborted_q;

  assign cell_row = LEN_W'(u_cfar.cell_det.range);

  always_ff @(posedge clk) begin
    if (u_cfar.list_wr) begin
      shadow_q[u_cfar.list_addr] <= u_cfar.cell_det;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_q    <= '0;
      aborted_q <= 1'b0;
    end else begin
      if (stage.start) begin
        aborted_q <= start_aborted;
      end
      if (angle_stage.start) begin
        sent_q <= '0;
      end else if (det_pop && !det_out.is_end) begin
        sent_q <= sent_q + 1'b1;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Properties

  always @(posedge clk) begin
    if (rst_n) begin
      // Never more than the list size kept
      a_list_bound : assert (!u_cfar.list_wr || (32'(u_cfar.written) < DET_MAX));
      a_length_bound : assert (32'(u_cfar.length) <= DET_MAX);

      // First pass keeps the first hits, the final pass the highest keys
      a_first_keep : assert (!(u_cfar.cell_hit && u_cfar.u_pass.first_pass)
                             || (u_cfar.list_wr == (32'(u_cfar.found) < DET_MAX)));
      a_final_keep : assert (!(u_cfar.cell_hit && u_cfar.u_pass.final_pass)
                             || (u_cfar.list_wr == keep[cell_row]));

      // End of the stage with the total counted, the kept entries written and the rest dropped
      a_done_total : assert (!stage.done || aborted_q || (32'(u_cfar.total) == hits));
      a_done_kept : assert (!stage.done || aborted_q
                            || ((32'(u_cfar.written) == kept) && (32'(u_cfar.length) == kept)));
      a_done_drops : assert (!stage.done
                             || (u_cfar.drops == u_cfar.total - DET_CNT_W'(u_cfar.length)));
      a_done_aborted : assert (!stage.done || !aborted_q
                               || ((u_cfar.total == '0) && (u_cfar.length == '0)));

      // Written entries streamed in list order, then one end marker with the counts
      a_stream_entry : assert (!det_pop || det_out.is_end
                               || ((sent_q < u_cfar.length) && (det_out.det == shadow_q[sent_q[DET_IDX_W-1:0]])));
      a_stream_end : assert (!end_pop || ((sent_q == u_cfar.length)
                                          && (det_out.total == u_cfar.total)
                                          && (det_out.drops == u_cfar.drops)));
    end
  end

  // Reachability of an overflowing stage
  always @(posedge clk) begin
    if (rst_n) begin
      c_overflow_done : cover (stage.done && !aborted_q && (hits > DET_MAX));
      c_overflow_streamed : cover (end_pop && (u_cfar.drops != '0));
    end
  end

endmodule

// Pass flags seen from inside the unit, where its state names are visible
module cfar_formal_pass (
  input logic first_pass,
  input logic final_pass
);
endmodule

bind mrs_cfar cfar_formal_pass u_pass (
  .first_pass(state == ST_FIRST),
  .final_pass(state == ST_FINAL)
);
