// CFAR detection

module mrs_cfar
  import mrs_pkg::*;
#(
  localparam int unsigned REACH = 11,
  localparam int unsigned REACH_W = 4,
  localparam int unsigned ROLES = 2 * REACH + 1,
  localparam int unsigned TRAIN = 32,
  localparam int unsigned NEIGHBOURS = 8,
  localparam int unsigned COUNT_W = 6,
  localparam int unsigned SUM_W = 47,
  localparam int unsigned KEY_W = 24,
  localparam int unsigned INDEX_W = KEY_W - SNR_W,
  localparam int unsigned PASS_W = 3,
  localparam int unsigned SELECT_PASSES = 6,
  localparam int unsigned LEN_W = DET_IDX_W + 1,
  localparam int unsigned MAP_LATENCY = 2,
  localparam int unsigned ROWS_W = RANGE_W + 1,
  localparam int unsigned GUARD_W = 2,
  localparam int unsigned TRAIN_W = 4,
  localparam int unsigned RANK_W = 5,
  localparam int unsigned SCALE_W = 16,
  localparam int unsigned TRAIN_SIDE_MAX = 8
) (
  input logic                clk,
  input logic                rst_n,
        mrs_cfg_if.unit      cfg,
        mrs_stage_if.unit    stage,
        mrs_stage_if.monitor angle_stage,
        mrs_nci_if.cfar      nci,
        mrs_hs_if.source     det,
        mrs_evt_if.cfar      evt,
        mrs_vel_if.cfar      vel
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_FIRST,
    ST_SELECT,
    ST_WALK,
    ST_FINAL,
    ST_VEL,
    ST_DONE
  } state_e;

  // Settings of the frame
  logic     [     ROWS_W-1:0] n_range;
  logic                       os_mode;
  logic     [    GUARD_W-1:0] guard_range;
  logic     [    GUARD_W-1:0] guard_doppler;
  logic     [    TRAIN_W-1:0] train_range;
  logic     [    TRAIN_W-1:0] train_doppler;
  logic     [     RANK_W-1:0] os_rank;
  logic     [    SCALE_W-1:0] scale;
  logic     [    REACH_W-1:0] reach;
  logic                       tone_on;
  logic     [    RANGE_W-1:0] tone_range;
  logic     [  DOPPLER_W-1:0] tone_doppler;

  // Pass control
  state_e                     state;
  logic     [     PASS_W-1:0] pass;
  logic                       pass_start;
  logic                       select_restart;
  logic                       walk_start;
  logic                       walk_done;
  logic     [      KEY_W-1:0] threshold;
  logic     [  DET_CNT_W-1:0] found;
  logic     [      LEN_W-1:0] written;
  logic     [  DET_CNT_W-1:0] total;
  logic     [  DET_CNT_W-1:0] drops;
  logic     [      LEN_W-1:0] length;

  // Scan and window pipeline
  logic                       rd_valid;
  logic     [    RANGE_W-1:0] rd_row;
  logic     [  DOPPLER_W-1:0] rd_col;
  logic                       rd_eval;
  logic     [  DOPPLER_W-1:0] rd_eval_col;
  logic                       rd_last;
  logic     [MAP_LATENCY-1:0] tag_valid_q;
  logic     [MAP_LATENCY-1:0] tag_eval_q;
  logic     [MAP_LATENCY-1:0] tag_last_q;
  logic     [    RANGE_W-1:0] tag_row_q        [MAP_LATENCY];
  logic     [  DOPPLER_W-1:0] tag_col_q        [MAP_LATENCY];
  logic     [      NCI_W-1:0] role_data        [      ROLES];
  logic                       win_eval;
  logic                       win_last;
  logic     [    RANGE_W-1:0] win_row;
  logic     [  DOPPLER_W-1:0] win_col;
  logic     [      NCI_W-1:0] win_cell;
  logic     [      NCI_W-1:0] neighbour        [ NEIGHBOURS];
  logic     [ NEIGHBOURS-1:0] neighbour_used;
  logic     [ NEIGHBOURS-1:0] neighbour_strict;
  logic     [      NCI_W-1:0] train            [      TRAIN];
  logic     [      TRAIN-1:0] train_used;
  logic     [      SUM_W-1:0] train_sum;
  logic     [    COUNT_W-1:0] train_count;
  logic     [      NCI_W-1:0] order_stat;
  logic                       cell_last;
  logic                       cell_hit;
  mrs_det_t                   cell_det;
  logic     [      NCI_W-1:0] cell_entry;
  logic     [      KEY_W-1:0] cell_key;

  // List writes
  logic                       list_wr;
  logic     [  DET_IDX_W-1:0] list_addr;

  // Tone cell in the first pass and in the final list
  logic                       tone_cell;
  logic                       tone_seen;
  logic                       tone_listed;
  logic                       tone_dropped;

  // Velocity passes
  logic                       vel_enabled;
  logic                       vel_no_map;
  logic                       vel_start;
  logic                       vel_finished;

  // Latch the frame settings; training counts are clamped to 1 to 8
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      n_range       <= ROWS_W'(2);
      os_mode       <= 1'b0;
      guard_range   <= '0;
      guard_doppler <= '0;
      train_range   <= TRAIN_W'(1);
      train_doppler <= TRAIN_W'(1);
      os_rank       <= '0;
      scale         <= '0;
      tone_on       <= 1'b0;
      tone_range    <= '0;
      tone_doppler  <= '0;
    end else if (stage.start) begin
      n_range       <= cfg.ctx[stage.slot].n_range;
      os_mode       <= cfg.ctx[stage.slot].cfar_os;
      guard_range   <= cfg.ctx[stage.slot].cfar_guard_range;
      guard_doppler <= cfg.ctx[stage.slot].cfar_guard_doppler;
      train_range   <= clamp_train(cfg.ctx[stage.slot].cfar_train_range);
      train_doppler <= clamp_train(cfg.ctx[stage.slot].cfar_train_doppler);
      os_rank       <= cfg.ctx[stage.slot].cfar_os_k;
      scale         <= cfg.ctx[stage.slot].cfar_scale;
      tone_on       <= cfg.ctx[stage.slot].tone_add || cfg.ctx[stage.slot].generated;
      tone_range    <= cfg.ctx[stage.slot].check_range;
      tone_doppler  <= cfg.ctx[stage.slot].check_doppler;
    end
  end

  assign reach = REACH_W'(guard_doppler) + train_doppler;

  // Pass sequence: first, then on overflow the selection passes and a final pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      pass  <= '0;
      total <= '0;
      drops <= '0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (stage.start) begin
            total <= '0;
            drops <= '0;
            state <= stage.aborted ? ST_DONE : ST_FIRST;
          end
        end
        ST_FIRST: begin
          if (cell_last) begin
            total <= found + DET_CNT_W'(cell_hit);
            if ((found + DET_CNT_W'(cell_hit)) > DET_CNT_W'(DET_MAX)) begin
              drops <= found + DET_CNT_W'(cell_hit) - DET_CNT_W'(DET_MAX);
              pass  <= '0;
              state <= ST_SELECT;
            end else begin
              state <= vel_enabled ? ST_VEL : ST_DONE;
            end
          end
        end
        ST_SELECT: begin
          if (cell_last) begin
            state <= ST_WALK;
          end
        end
        ST_WALK: begin
          if (walk_done) begin
            pass  <= pass + 1'b1;
            state <= (pass == PASS_W'(SELECT_PASSES - 1)) ? ST_FINAL : ST_SELECT;
          end
        end
        ST_FINAL: begin
          if (cell_last) begin
            state <= vel_enabled ? ST_VEL : ST_DONE;
          end
        end
        ST_VEL: begin
          if (vel_finished) begin
            state <= ST_DONE;
          end
        end
        ST_DONE: begin
          state <= ST_IDLE;
        end
        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

  // Scan starts: entering a pass state from another state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_start     <= 1'b0;
      select_restart <= 1'b0;
      walk_start     <= 1'b0;
    end else begin
      pass_start     <= ((state == ST_IDLE) && stage.start && !stage.aborted)
                     || ((state == ST_FIRST) && cell_last
                         && ((found + DET_CNT_W'(cell_hit)) > DET_CNT_W'(DET_MAX)))
                     || ((state == ST_WALK) && walk_done);
      select_restart <= (state == ST_IDLE) && stage.start;
      walk_start <= (state == ST_SELECT) && cell_last;
    end
  end

  // Stage done and overflow event
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage.done        <= 1'b0;
      evt.list_overflow <= 1'b0;
    end else begin
      stage.done <= (state == ST_DONE);
      evt.list_overflow <= (state == ST_FIRST) && cell_last
                        && ((found + DET_CNT_W'(cell_hit)) > DET_CNT_W'(DET_MAX));
    end
  end

  // Velocity passes once the list is final
  logic                         vel_rd;
  logic         [DET_IDX_W-1:0] vel_rd_addr;
  mrs_vel_req_t                 vel_req;
  logic                         res_wr;
  logic         [DET_IDX_W-1:0] res_wr_addr;
  mrs_vel_res_t                 res_wr_data;
  logic                         dilate_start;
  logic                         dilate_rd;
  logic                         dilate_last;

  assign vel_start = vel_enabled && cell_last
                  && (((state == ST_FIRST) && ((found + DET_CNT_W'(cell_hit)) <= DET_CNT_W'(DET_MAX)))
                      || (state == ST_FINAL));

  mrs_cfar_vel u_vel (
    .clk            (clk),
    .rst_n          (rst_n),
    .stage_start    (stage.start),
    .stage_vel      (cfg.ctx[stage.slot].vel),
    .stage_aborted  (stage.aborted),
    .stage_generated(cfg.ctx[stage.slot].generated),
    .enabled        (vel_enabled),
    .no_map         (vel_no_map),
    .start          (vel_start),
    .length         (length),
    .finished       (vel_finished),
    .list_rd        (vel_rd),
    .list_rd_addr   (vel_rd_addr),
    .list_req       (vel_req),
    .res_wr         (res_wr),
    .res_wr_addr    (res_wr_addr),
    .res_wr_data    (res_wr_data),
    .scan_start     (dilate_start),
    .scan_rd        (dilate_rd),
    .scan_last      (dilate_last),
    .scan_row       (rd_row),
    .scan_col       (rd_col),
    .map_entry      (role_data[REACH]),
    .vel            (vel)
  );

  // Map scan
  mrs_cfar_scan u_scan (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (pass_start || dilate_start),
    .dilate     (dilate_start),
    .n_range    (n_range),
    .reach      (reach),
    .rd_valid   (rd_valid),
    .rd_row     (rd_row),
    .rd_col     (rd_col),
    .eval       (rd_eval),
    .eval_col   (rd_eval_col),
    .last       (rd_last),
    .dilate_rd  (dilate_rd),
    .dilate_last(dilate_last)
  );

  mrs_cfar_map u_map (
    .clk      (clk),
    .rst_n    (rst_n),
    .wr       (nci.wr),
    .wr_addr  (nci.addr),
    .wr_data  (nci.data),
    .rd_valid (rd_valid),
    .rd_row   (rd_row),
    .rd_col   (rd_col),
    .n_range  (n_range),
    .role_data(role_data)
  );

  // Tags beside the map read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid_q <= '0;
      tag_eval_q  <= '0;
      tag_last_q  <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[MAP_LATENCY-2:0], rd_valid};
      tag_eval_q  <= {tag_eval_q[MAP_LATENCY-2:0], rd_eval};
      tag_last_q  <= {tag_last_q[MAP_LATENCY-2:0], rd_last};
    end
  end

  always_ff @(posedge clk) begin
    tag_row_q[0] <= rd_row;
    tag_col_q[0] <= rd_eval_col;
    for (int i = 1; i < MAP_LATENCY; i++) begin
      tag_row_q[i] <= tag_row_q[i-1];
      tag_col_q[i] <= tag_col_q[i-1];
    end
  end

  mrs_cfar_window u_window (
    .clk             (clk),
    .rst_n           (rst_n),
    .n_range         (n_range),
    .guard_range     (guard_range),
    .guard_doppler   (guard_doppler),
    .train_range     (train_range),
    .train_doppler   (train_doppler),
    .in_valid        (tag_valid_q[MAP_LATENCY-1]),
    .in_eval         (tag_eval_q[MAP_LATENCY-1]),
    .in_last         (tag_last_q[MAP_LATENCY-1]),
    .in_row          (tag_row_q[MAP_LATENCY-1]),
    .in_col          (tag_col_q[MAP_LATENCY-1]),
    .role_data       (role_data),
    .out_eval        (win_eval),
    .out_last        (win_last),
    .out_row         (win_row),
    .out_col         (win_col),
    .cell_entry      (win_cell),
    .neighbour       (neighbour),
    .neighbour_used  (neighbour_used),
    .neighbour_strict(neighbour_strict),
    .train           (train),
    .train_used      (train_used)
  );

  // Noise estimates
  mrs_cfar_ca u_ca (
    .clk       (clk),
    .train     (train),
    .train_used(train_used),
    .sum       (train_sum),
    .count     (train_count)
  );

  mrs_cfar_os u_os (
    .clk       (clk),
    .rank      (os_rank),
    .train     (train),
    .train_used(train_used),
    .order_stat(order_stat)
  );

  // Threshold, peak test and SNR
  mrs_cfar_detect u_detect (
    .clk             (clk),
    .rst_n           (rst_n),
    .os_mode         (os_mode),
    .scale           (scale),
    .in_eval         (win_eval),
    .in_last         (win_last),
    .in_row          (win_row),
    .in_col          (win_col),
    .cell_entry      (win_cell),
    .neighbour       (neighbour),
    .neighbour_used  (neighbour_used),
    .neighbour_strict(neighbour_strict),
    .train_sum       (train_sum),
    .train_count     (train_count),
    .order_stat      (order_stat),
    .out_last        (cell_last),
    .out_hit         (cell_hit),
    .out_det         (cell_det),
    .out_entry       (cell_entry)
  );

  // Detections of the pass in scan order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      found   <= '0;
      written <= '0;
    end else if (pass_start) begin
      found   <= '0;
      written <= '0;
    end else begin
      if (cell_hit) begin
        found <= found + 1'b1;
      end
      if (list_wr) begin
        written <= written + 1'b1;
      end
    end
  end

  // Key: SNR above the inverted detection number
  assign cell_key = {cell_det.snr, ~found[INDEX_W-1:0]};

  mrs_cfar_select u_select (
    .clk       (clk),
    .rst_n     (rst_n),
    .restart   (select_restart),
    .pass_start(pass_start),
    .counting  (state == ST_SELECT),
    .pass      (pass),
    .hit       (cell_hit),
    .key       (cell_key),
    .walk_start(walk_start),
    .walk_done (walk_done),
    .threshold (threshold)
  );

  // First pass keeps the first entries, the final pass those at or above the threshold
  always_comb begin
    list_wr   = 1'b0;
    list_addr = written[DET_IDX_W-1:0];
    if (cell_hit) begin
      if (state == ST_FIRST) begin
        list_wr = (found < DET_CNT_W'(DET_MAX));
      end else if (state == ST_FINAL) begin
        list_wr = (cell_key >= threshold);
      end
    end
  end

  // Note the tone cell found by the first pass and kept by the final one.
  // Both passes find the same detections, so a miss in the final list is a drop.
  assign tone_cell = tone_on && cell_hit && (cell_det.range == tone_range)
                  && (cell_det.doppler == tone_doppler);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tone_seen   <= 1'b0;
      tone_listed <= 1'b0;
    end else if (stage.start) begin
      tone_seen   <= 1'b0;
      tone_listed <= 1'b0;
    end else begin
      if (tone_cell && (state == ST_FIRST)) begin
        tone_seen <= 1'b1;
      end
      if (tone_cell && list_wr && (state == ST_FINAL)) begin
        tone_listed <= 1'b1;
      end
    end
  end

  assign tone_dropped = tone_seen && !tone_listed && (total > DET_CNT_W'(DET_MAX));

  // List and its stream
  assign length = (total > DET_CNT_W'(DET_MAX)) ? LEN_W'(DET_MAX) : LEN_W'(total);

  mrs_cfar_list u_list (
    .clk         (clk),
    .rst_n       (rst_n),
    .wr          (list_wr),
    .wr_addr     (list_addr),
    .wr_data     (cell_det),
    .wr_entry    (cell_entry),
    .pass_rd     (vel_rd),
    .pass_rd_addr(vel_rd_addr),
    .pass_req    (vel_req),
    .res_wr      (res_wr),
    .res_wr_addr (res_wr_addr),
    .res_wr_data (res_wr_data),
    .send        (angle_stage.start),
    .length      (length),
    .total       (total),
    .drops       (drops),
    .vel_on      (vel_enabled),
    .vel_no_map  (vel_no_map),
    .tone_dropped(tone_dropped),
    .det         (det)
  );

  function automatic logic [TRAIN_W-1:0] clamp_train(logic [TRAIN_W-1:0] value);
    if (value == '0) begin
      return TRAIN_W'(1);
    end else if (value > TRAIN_W'(TRAIN_SIDE_MAX)) begin
      return TRAIN_W'(TRAIN_SIDE_MAX);
    end
    return value;
  endfunction

endmodule
