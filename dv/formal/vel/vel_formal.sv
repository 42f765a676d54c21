// Velocity disambiguation proof harness

module vel_formal
  import mrs_pkg::*;
  import mrs_vel_pkg::*;
#(
  localparam int unsigned RESULT_LATENCY = 14,
  localparam int unsigned SPAN_MAX = 31,
  localparam int unsigned SPAN_W = 6,
  localparam int unsigned DUE_W = RESULT_LATENCY + SPAN_MAX,
  localparam int unsigned DONE_AT = 133,
  localparam int unsigned WAIT_W = 8,
  localparam int unsigned ROW_W = 3
) (
  input logic clk,
  input logic reset,

  // Stage starts and the settings of the frame
  input logic               start_choice,
  input logic               next_choice,
  input logic [FRAME_W-1:0] frame_choice,
  input logic               slot_choice,
  input logic               aborted_choice,
  input logic               enable_choice,
  input logic [VEL_K_W-1:0] k_choice,
  input logic               tall_choice,
  input logic [FRAME_W-1:0] number_choice,
  input logic               generated_choice,

  // Tone cell and its wrap count
  input logic                        tone_choice,
  input logic        [  RANGE_W-1:0] tone_range_choice,
  input logic        [DOPPLER_W-1:0] tone_doppler_choice,
  input logic signed [ VEL_KS_W-1:0] tone_k_choice,

  // Requests, the end of the list and the map cells
  input logic                     req_choice,
  input mrs_vel_req_t             req_data_choice,
  input logic                     end_choice,
  input logic         [NCI_W-1:0] value_choice,

  // RAM words and products of the stand-ins
  input logic        [GROUPS-1:0][KEPT_WORD_W-1:0] group_word_choice,
  input logic                    [    2*NCI_W-1:0] lines_word_choice,
  input logic signed [ RHO_S_W+DOPPLER_FULL_W-1:0] rho_product_choice,
  input logic signed [VEL_MU_W+DOPPLER_FULL_W-1:0] mu_product_choice
);

  typedef enum logic [2:0] {
    PHASE_IDLE,
    PHASE_LIST,
    PHASE_LISTED,
    PHASE_CELLS,
    PHASE_WAIT
  } phase_e;

  logic init_q = 1'b1;
  logic rst_n;

  // Reset in the first cycle, and later whenever the solver asks
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q && !reset;

  mrs_cfg_if cfg ();
  mrs_stage_if stage ();
  mrs_vel_if vel ();

  mrs_vel u_vel (
    .clk  (clk),
    .rst_n(rst_n),
    .cfg  (cfg),
    .stage(stage),
    .vel  (vel)
  );

  //--------------------------------------------------------------------------
  // Detection stage as CFAR runs it

  logic   [VEL_K_W-1:0] k_in;
  logic   [ ROWS_W-1:0] rows_in;
  logic   [FRAME_W-1:0] frame_in;
  logic                 start;
  logic                 passes;
  phase_e               phase_q;
  logic   [FRAME_W-1:0] frame_q;
  logic   [VEL_K_W-1:0] k_q;
  logic   [ ROWS_W-1:0] rows_q;
  logic                 usable_q;
  logic                 ref_valid_q;
  logic   [FRAME_W-1:0] ref_frame_q;
  logic                 ref_usable;
  logic                 generated_q;
  logic                 tone_q;
  logic   [RANGE_W-1:0] tone_range_q;
  logic [DOPPLER_W-1:0] tone_doppler_q;
  logic signed [VEL_KS_W-1:0] tone_k_q;

  // K of 1 to 15, and 2 or 4 range rows
  assign k_in     = (k_choice == '0) ? VEL_K_W'(1) : k_choice;
  assign rows_in  = tall_choice ? ROWS_W'(4) : ROWS_W'(2);
  assign frame_in = next_choice ? frame_q + FRAME_W'(1) : frame_choice;
  assign passes   = enable_choice && !aborted_choice;

  // Only the feature, K, the rows, the stream count, the generated flag and the
  // tone cell reach the control of the unit. The frame number is free, since
  // the unit follows the stream count.
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      cfg.ctx[s]               = '0;
      cfg.ctx[s].vel           = enable_choice;
      cfg.ctx[s].vel_k         = k_in;
      cfg.ctx[s].n_range       = rows_in;
      cfg.ctx[s].stream_count  = frame_in;
      cfg.ctx[s].generated     = generated_choice;
      cfg.ctx[s].tone_add      = tone_choice;
      cfg.ctx[s].check_range   = tone_range_choice;
      cfg.ctx[s].check_doppler = tone_doppler_choice;
      cfg.ctx[s].check_k       = tone_k_choice;
    end
  end

  // Start only between detection stages
  assign start         = rst_n && (phase_q == PHASE_IDLE) && start_choice;
  assign stage.start   = start;
  assign stage.frame   = number_choice;
  assign stage.slot    = slot_choice;
  assign stage.aborted = aborted_choice;
  assign stage.done    = 1'b0;

  // The tag that the map should carry, from the stream frames as they ran
  assign ref_usable    = passes && !generated_choice && ref_valid_q
                      && (ref_frame_q + FRAME_W'(1) == frame_in);

  // Requests in list order, each held until taken
  logic         offer_q;
  mrs_vel_req_t offer_data_q;
  logic         accept;
  logic         accept_tone;
  logic         offer_new;
  logic         list_end;

  assign offer_new = (phase_q == PHASE_LIST) && req_choice && !end_choice && (!offer_q || accept);
  assign list_end = (phase_q == PHASE_LIST) && end_choice && !offer_q;
  assign vel.req_valid = offer_q;
  assign vel.req = offer_data_q;
  assign accept = offer_q && vel.req_ready;
  assign accept_tone = tone_q && (offer_data_q.range == tone_range_q)
                    && (offer_data_q.doppler == tone_doppler_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
    end else if (offer_new) begin
      offer_q <= 1'b1;
    end else if (accept) begin
      offer_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (offer_new) begin
      offer_data_q <= req_data_choice;
    end
  end

  // Map cells in scan order once every result is in
  logic [    ROW_W-1:0] cell_row_q;
  logic [DOPPLER_W-1:0] cell_col_q;
  logic                 first_cell;
  logic                 last_cell;
  logic [   WAIT_W-1:0] wait_q;
  logic [   SPAN_W-1:0] span;
  logic [    DUE_W-1:0] due_q;

  assign vel.cell_valid = (phase_q == PHASE_CELLS);
  assign vel.cell_data.range = RANGE_W'(cell_row_q);
  assign vel.cell_data.doppler = cell_col_q;
  assign vel.cell_data.value = value_choice;
  assign vel.cell_data.last = last_cell;
  assign first_cell = vel.cell_valid && (cell_row_q == '0) && (cell_col_q == '0);
  assign last_cell = vel.cell_valid && (ROWS_W'(cell_row_q) == rows_q - ROWS_W'(1))
                   && (cell_col_q == '1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= PHASE_IDLE;
    end else begin
      case (phase_q)
        PHASE_IDLE: begin
          if (start && passes) begin
            phase_q <= PHASE_LIST;
          end
        end
        PHASE_LIST: begin
          if (list_end) begin
            phase_q <= PHASE_LISTED;
          end
        end
        PHASE_LISTED: begin
          if (due_q == '0) begin
            phase_q <= generated_q ? PHASE_IDLE : PHASE_CELLS;
          end
        end
        PHASE_CELLS: begin
          if (last_cell) begin
            phase_q <= PHASE_WAIT;
          end
        end
        default: begin
          if (vel.dilate_done) begin
            phase_q <= PHASE_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q != PHASE_CELLS) begin
      cell_row_q <= '0;
      cell_col_q <= '0;
    end else begin
      cell_col_q <= cell_col_q + DOPPLER_W'(1);
      if (cell_col_q == '1) begin
        cell_row_q <= cell_row_q + ROW_W'(1);
      end
    end
    if (phase_q != PHASE_WAIT) begin
      wait_q <= '0;
    end else begin
      wait_q <= wait_q + WAIT_W'(1);
    end
  end

  // Settings and the reference tag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      k_q         <= '0;
      rows_q      <= '0;
      usable_q    <= 1'b0;
      ref_valid_q <= 1'b0;
    end else begin
      if (start) begin
        frame_q  <= frame_in;
        k_q      <= k_in;
        rows_q   <= rows_in;
        usable_q <= ref_usable;
      end
      if (start && !passes && !generated_choice) begin
        ref_valid_q <= 1'b0;
      end else if (first_cell) begin
        ref_valid_q <= 1'b0;
      end else if (vel.dilate_done) begin
        ref_valid_q <= 1'b1;
        ref_frame_q <= frame_q;
      end
    end
  end

  // Generated flag and tone cell of the frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      generated_q <= 1'b0;
      tone_q      <= 1'b0;
    end else if (start) begin
      generated_q <= generated_choice;
      tone_q      <= tone_choice || generated_choice;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      tone_range_q   <= tone_range_choice;
      tone_doppler_q <= tone_doppler_choice;
      tone_k_q       <= tone_k_choice;
    end
  end

  //--------------------------------------------------------------------------
  // Result timeline: bit d is set when a result is due d cycles from now, and
  // the tone bit when that result is the tone cell's, which takes one step

  logic [DUE_W-1:0] due_tone_q;
  logic [DUE_W-1:0] due_new;

  assign span    = (usable_q && !accept_tone) ? SPAN_W'(2 * k_q + 1) : SPAN_W'(1);
  assign due_new = accept ? (DUE_W'(1) << (span + SPAN_W'(RESULT_LATENCY - 1))) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_q      <= '0;
      due_tone_q <= '0;
    end else begin
      due_q      <= (due_q >> 1) | due_new;
      due_tone_q <= (due_tone_q >> 1) | (accept_tone ? due_new : '0);
    end
  end

  //--------------------------------------------------------------------------
  // Properties

  logic dilation;

  assign dilation = (phase_q == PHASE_CELLS) || (phase_q == PHASE_WAIT);

  always @(posedge clk) begin
    a_no_ready_in_reset : assert (rst_n || !vel.req_ready);
    if (rst_n) begin
      a_result_due : assert (vel.res_valid == due_q[0]);
      a_no_ready_in_dilation : assert (!(vel.req_ready && dilation));
      a_read_outside_dilation : assert (!(u_vel.rd_en && dilation));
      a_write_in_dilation : assert (!u_vel.wr_en || dilation);
      a_done_on_time :
      assert (vel.dilate_done == ((phase_q == PHASE_WAIT) && (wait_q == WAIT_W'(DONE_AT))));
      a_no_map : assert (vel.no_map == !usable_q);
      a_tag_valid : assert (u_vel.tag_valid == (ref_valid_q || vel.dilate_done));
      a_tag_frame : assert (!ref_valid_q || (u_vel.tag_frame == ref_frame_q));
      a_tag_done :
      assert (!vel.dilate_done || ((u_vel.tag_frame == frame_q) && (u_vel.tag_rows == rows_q)));
      a_tone_result :
      assert (!(vel.res_valid && due_tone_q[0]) ||
              (vel.res.resolved && !vel.res.weak_rival && (vel.res.k == tone_k_q)));
      a_generated_kept : assert (!generated_q || !u_vel.wr_en);
    end
  end

  //--------------------------------------------------------------------------
  // Invariants for the induction step

  // Last hypotheses in the pipeline, by the cycles left to their result
  logic [RESULT_LATENCY-1:0] last_at;
  logic [RESULT_LATENCY-1:0] valid_at;
  logic [RESULT_LATENCY-1:0] tone_at;
  logic [SPAN_W-1:0] busy_span;
  logic signed [VEL_KS_W-1:0] seq_k;
  logic [SPAN_W-1:0] seq_step;
  logic signed [VEL_KS_W-1:0] k_bound;

  assign last_at[0]   = vel.res_valid;
  assign valid_at[0]  = vel.res_valid;
  assign last_at[1]   = u_vel.u_score.gap_valid_q;
  assign valid_at[1]  = u_vel.u_score.gap_valid_q;
  assign last_at[2]   = u_vel.u_score.closed_q;
  assign valid_at[2]  = u_vel.u_score.closed_q;
  assign valid_at[3]  = u_vel.u_score.score_valid_q;
  assign last_at[3]   = valid_at[3] && u_vel.u_score.score_mark_q.last;
  assign valid_at[4]  = u_vel.u_score.diff_valid_q;
  assign last_at[4]   = valid_at[4] && u_vel.u_score.diff_mark_q.last;
  assign valid_at[5]  = u_vel.u_score.wait_valid_q[2];
  assign last_at[5]   = valid_at[5] && u_vel.u_score.wait_q[2].last;
  assign valid_at[6]  = u_vel.u_score.wait_valid_q[1];
  assign last_at[6]   = valid_at[6] && u_vel.u_score.wait_q[1].last;
  assign valid_at[7]  = u_vel.u_score.wait_valid_q[0];
  assign last_at[7]   = valid_at[7] && u_vel.u_score.wait_q[0].last;
  assign valid_at[8]  = u_vel.u_hyp.hyp_valid;
  assign last_at[8]   = valid_at[8] && u_vel.u_hyp.hyp.last;
  assign valid_at[9]  = u_vel.u_hyp.side_q[4].valid;
  assign last_at[9]   = valid_at[9] && u_vel.u_hyp.side_q[4].hyp.last;
  assign valid_at[10] = u_vel.u_hyp.side_q[3].valid;
  assign last_at[10]  = valid_at[10] && u_vel.u_hyp.side_q[3].hyp.last;
  assign valid_at[11] = u_vel.u_hyp.side_q[2].valid;
  assign last_at[11]  = valid_at[11] && u_vel.u_hyp.side_q[2].hyp.last;
  assign valid_at[12] = u_vel.u_hyp.side_q[1].valid;
  assign last_at[12]  = valid_at[12] && u_vel.u_hyp.side_q[1].hyp.last;
  assign valid_at[13] = u_vel.u_hyp.side_q[0].valid;
  assign last_at[13]  = valid_at[13] && u_vel.u_hyp.side_q[0].hyp.last;

  assign tone_at[0]   = 1'b0;
  assign tone_at[1]   = u_vel.u_score.gap_tone_q;
  assign tone_at[2]   = u_vel.u_score.closed_tone_q;
  assign tone_at[3]   = u_vel.u_score.score_mark_q.tone;
  assign tone_at[4]   = u_vel.u_score.diff_mark_q.tone;
  assign tone_at[5]   = u_vel.u_score.wait_q[2].tone;
  assign tone_at[6]   = u_vel.u_score.wait_q[1].tone;
  assign tone_at[7]   = u_vel.u_score.wait_q[0].tone;
  assign tone_at[8]   = u_vel.u_hyp.hyp.tone;
  assign tone_at[9]   = u_vel.u_hyp.side_q[4].hyp.tone;
  assign tone_at[10]  = u_vel.u_hyp.side_q[3].hyp.tone;
  assign tone_at[11]  = u_vel.u_hyp.side_q[2].hyp.tone;
  assign tone_at[12]  = u_vel.u_hyp.side_q[1].hyp.tone;
  assign tone_at[13]  = u_vel.u_hyp.side_q[0].hyp.tone;

  // Step of the sequencer in the order 0, -1, +1, -2, +2
  assign seq_k    = u_vel.u_hyp.k;
  assign seq_step = (seq_k < 0) ? SPAN_W'(-2 * int'(seq_k) - 1) : SPAN_W'(2 * int'(seq_k));
  assign k_bound  = usable_q ? VEL_KS_W'(k_q) : '0;
  assign busy_span = (usable_q && !u_vel.u_hyp.tone) ? SPAN_W'(2 * k_q + 1) : SPAN_W'(1);

  always @(posedge clk) begin
    if (rst_n) begin
      a_due_idle : assert ((phase_q == PHASE_LIST) || (phase_q == PHASE_LISTED) || (due_q == '0));
      a_due_stages : assert (due_q[RESULT_LATENCY-1:0] == last_at);
      a_settings :
      assert ((phase_q == PHASE_IDLE) ||
              ((u_vel.setting.k_max == k_q) && (u_vel.setting.rows == rows_q) &&
               (u_vel.setting.stream == frame_q) &&
               (u_vel.setting.tone == tone_q) && (u_vel.setting.tone_range == tone_range_q) &&
               (u_vel.setting.tone_doppler == tone_doppler_q) &&
               (u_vel.setting.tone_k == tone_k_q)));
      a_due_tone_stages :
      assert (due_tone_q[RESULT_LATENCY-1:1] ==
              (last_at[RESULT_LATENCY-1:1] & tone_at[RESULT_LATENCY-1:1]));
      a_due_tone_in_due : assert ((due_tone_q & ~due_q) == '0);
      a_hyp_tone :
      assert (!u_vel.u_hyp.busy ||
              (u_vel.u_hyp.tone == (tone_q && (u_vel.u_hyp.det.range == tone_range_q) &&
                                    (u_vel.u_hyp.det.doppler == tone_doppler_q))));
      a_generated_no_cells : assert (!generated_q || !dilation);
      a_generated_unusable : assert (!generated_q || !usable_q);
      a_offer : assert (!offer_q || (phase_q == PHASE_LIST));
      a_setting_values :
      assert ((phase_q == PHASE_IDLE) ||
              (((rows_q == ROWS_W'(2)) || (rows_q == ROWS_W'(4))) && (k_q != '0)));
      a_seq_range : assert (!u_vel.u_hyp.busy || ((seq_k <= k_bound) && (seq_k >= -k_bound)));
      a_chain_seq : assert (!valid_at[13] || last_at[13] || u_vel.u_hyp.busy);
      a_read_valid : assert (!u_vel.rd_en || valid_at[8]);
      a_hold :
      assert (u_vel.u_hyp.hold == (u_vel.dilate_busy || vel.cell_valid || vel.dilate_done));
    end
  end

  for (genvar d = RESULT_LATENCY; d < DUE_W; d++) begin : g_due_seq
    always @(posedge clk) begin
      if (rst_n) begin
        a_due_seq :
        assert (due_q[d] ==
                (u_vel.u_hyp.busy &&
                 (SPAN_W'(d) == busy_span + SPAN_W'(RESULT_LATENCY - 1) - seq_step)));
        a_due_tone_seq :
        assert (due_tone_q[d] == (due_q[d] && u_vel.u_hyp.tone));
      end
    end
  end

  for (genvar d = 4; d < RESULT_LATENCY; d++) begin : g_chain
    always @(posedge clk) begin
      if (rst_n) begin
        a_chain : assert (!valid_at[d-1] || last_at[d-1] || valid_at[d]);
      end
    end
  end

  // Dilation pass, by cell and by the cycles since the last cell
  logic [ROW_W+DOPPLER_W-1:0] cell_index;
  logic                       waiting;

  assign cell_index = {cell_row_q, cell_col_q};
  assign waiting    = (phase_q == PHASE_WAIT);

  always @(posedge clk) begin
    if (rst_n) begin
      a_pass_idle :
      assert (dilation ||
              !(u_vel.u_dilate.flush_on || u_vel.u_dilate.in_valid_q ||
                u_vel.u_dilate.vert_valid_q || u_vel.u_dilate.col_valid_q ||
                u_vel.u_dilate.pend_q || u_vel.wr_en || u_vel.u_dilate.busy ||
                vel.dilate_done));
      a_pass_busy :
      assert (u_vel.u_dilate.busy ==
              (((phase_q == PHASE_CELLS) && (cell_index != '0)) ||
               (waiting && (wait_q <= WAIT_W'(DONE_AT - 1)))));
      a_cells_in :
      assert ((phase_q != PHASE_CELLS) ||
              ((u_vel.u_dilate.in_valid_q == (cell_index >= 1)) &&
               (!u_vel.u_dilate.in_valid_q || (u_vel.u_dilate.in_q.top == (cell_index <= 128)))));
      a_cells_vert :
      assert ((phase_q != PHASE_CELLS) ||
              ((u_vel.u_dilate.vert_valid_q == (cell_index >= 2)) &&
               (!u_vel.u_dilate.vert_valid_q || (u_vel.u_dilate.vert_q.top == (cell_index <= 129)))));
      a_cells_col :
      assert ((phase_q != PHASE_CELLS) || (u_vel.u_dilate.col_valid_q == (cell_index >= 131)));
      a_wait_valid :
      assert (!waiting ||
              ((u_vel.u_dilate.in_valid_q == (wait_q <= WAIT_W'(N_DOPPLER))) &&
               (u_vel.u_dilate.vert_valid_q == (wait_q <= WAIT_W'(N_DOPPLER + 1))) &&
               (u_vel.u_dilate.col_valid_q == (wait_q <= WAIT_W'(N_DOPPLER + 2))) &&
               (!u_vel.u_dilate.in_valid_q || !u_vel.u_dilate.in_q.top) &&
               (!u_vel.u_dilate.vert_valid_q || !u_vel.u_dilate.vert_q.top)));
      a_wait_pend :
      assert (!waiting || !u_vel.u_dilate.pend_q || (wait_q <= WAIT_W'(3)) ||
              (wait_q == WAIT_W'(DONE_AT - 2)));
      a_pass_tag : assert (!u_vel.u_dilate.busy || !ref_valid_q);
      a_pass_rows : assert ((phase_q != PHASE_CELLS) || (ROWS_W'(cell_row_q) < rows_q));
      a_flush_on : assert (u_vel.u_dilate.flush_on == (waiting && (wait_q < WAIT_W'(N_DOPPLER))));
      a_flush_col :
      assert (!u_vel.u_dilate.flush_on ||
              ((WAIT_W'(u_vel.u_dilate.flush_col) == wait_q) &&
               (ROWS_W'(u_vel.u_dilate.flush_row) == rows_q - ROWS_W'(1))));
      a_flush_in :
      assert ((u_vel.u_dilate.in_valid_q && u_vel.u_dilate.in_q.flush) ==
              (waiting && (wait_q >= WAIT_W'(1)) && (wait_q <= WAIT_W'(N_DOPPLER))));
      a_flush_in_col :
      assert (!(u_vel.u_dilate.in_valid_q && u_vel.u_dilate.in_q.flush) ||
              ((WAIT_W'(u_vel.u_dilate.in_q.col) == wait_q - WAIT_W'(1)) &&
               !u_vel.u_dilate.in_q.top));
      a_flush_vert :
      assert ((u_vel.u_dilate.vert_valid_q && u_vel.u_dilate.vert_q.flush) ==
              (waiting && (wait_q >= WAIT_W'(2)) && (wait_q <= WAIT_W'(N_DOPPLER + 1))));
      a_flush_vert_col :
      assert (!(u_vel.u_dilate.vert_valid_q && u_vel.u_dilate.vert_q.flush) ||
              ((WAIT_W'(u_vel.u_dilate.vert_q.col) == wait_q - WAIT_W'(2)) &&
               !u_vel.u_dilate.vert_q.top));
      a_flush_col_stage :
      assert ((u_vel.u_dilate.col_valid_q && u_vel.u_dilate.col_final_q) ==
              (waiting && (wait_q >= WAIT_W'(3)) && (wait_q <= WAIT_W'(N_DOPPLER + 2))));
      a_flush_col_stage_col :
      assert (!(u_vel.u_dilate.col_valid_q && u_vel.u_dilate.col_final_q) ||
              (WAIT_W'(u_vel.u_dilate.col_q) == wait_q - WAIT_W'(3)));
      a_pend_final :
      assert (u_vel.u_dilate.pend_final_q == (waiting && (wait_q == WAIT_W'(DONE_AT - 2))));
      a_pend_final_held : assert (!u_vel.u_dilate.pend_final_q || u_vel.u_dilate.pend_q);
      a_write_final :
      assert (u_vel.u_dilate.wr_final_q == (waiting && (wait_q == WAIT_W'(DONE_AT - 1))));
      a_write_final_en : assert (!u_vel.u_dilate.wr_final_q || u_vel.wr_en);
    end
  end

endmodule
