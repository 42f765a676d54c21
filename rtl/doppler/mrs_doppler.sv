// Doppler FFT, TDM phase correction, Doppler-cube writes and NCI

module mrs_doppler
  import mrs_pkg::*;
  import mrs_doppler_pkg::*;
(
  input logic              clk,
  input logic              rst_n,
        mrs_cfg_if.unit    cfg,
        mrs_tbl_if.unit    tbl,
        mrs_stage_if.unit  stage,
        mrs_rd_if.client   tile_rd,
        mrs_wr_if.client   dc_wr,
        mrs_nci_if.doppler nci,
        mrs_evt_if.doppler evt
);

  localparam int unsigned EARLY = 9;
  localparam int unsigned CREDIT_W = 2;
  localparam int unsigned PENDING_W = 3;
  localparam int unsigned TX_COUNT_W = TX_W + 1;

  typedef enum logic [1:0] {
    FRAME_IDLE,
    FRAME_RUN,
    FRAME_DONE
  } frame_state_e;

  frame_state_e                      frame_state;
  logic                              frame_slot;
  logic                              start_work;
  logic                              run;
  logic                              bfp;
  logic           [      PAIR_W-1:0] pair_count;
  logic           [      PAIR_W-1:0] group_count;
  logic                              unused_busy;
  logic           [ BLOCK_CNT_W-1:0] blocks;
  logic           [      PAIR_W-1:0] pairs;
  logic                              odd_tx;
  logic           [GROUP_SLOT_W-1:0] last_slot;
  logic           [             7:0] n_loop;
  logic           [  FFT_STAGES-1:0] shift;
  logic                              table_set;
  logic                              unused_room;

  logic           [ TILE_SLOT_W-1:0] tile_space;
  logic           [ TILE_SLOT_W-1:0] tile_credit;
  logic           [    CREDIT_W-1:0] out_space;
  logic           [    CREDIT_W-1:0] out_credit;
  logic           [    CREDIT_W-1:0] drain_owed;
  logic           [    CREDIT_W-1:0] stage_space;
  logic           [    CREDIT_W-1:0] stage_credit;
  logic           [   BIN_CNT_W-1:0] bins_ready;
  logic                              tile_held;
  logic                              read_defer;

  logic           [             1:0] tile_reserve;
  logic           [             1:0] tile_loaded;
  logic           [  TILE_SLOTS-1:0] tile_zero;
  logic                              read_error;
  logic                              format_error;
  logic                              tile_wr_valid;
  logic           [   TILE_ID_W-1:0] tile_wr_slot;
  logic           [      LOOP_W-1:0] tile_wr_loop;
  logic           [             1:0] tile_wr_group;
  logic           [  AXI_DATA_W-1:0] tile_wr_data;

  logic                              feed_pass_start;
  logic                              feed_pass_end;
  logic                              feed_group_start;
  logic           [             1:0] feed_tile_take;
  logic           [             1:0] feed_tile_release;
  logic                              tile_rd_en;
  logic           [   TILE_ID_W-1:0] tile_rd_slot;
  logic           [       TAU_W-1:0] tile_rd_tau;
  logic           [      QUAD_W-1:0] tile_rd_quad;
  logic           [             1:0] tile_rd_group;
  logic           [ TILE_WORD_W-1:0] tile_rd_word        [    RAILS];
  logic                              window_en;
  logic           [       TAU_W-1:0] window_tau;
  logic           [    WINDOW_W-1:0] window              [    RAILS];
  logic                              step_en;
  logic           [        TX_W-1:0] step_slot;
  logic           [     PHASE_W-1:0] step;
  logic                              desc_push;
  mrs_xform_t                        desc;
  logic                              desc_room;
  logic                              fft_in_valid;
  logic           [       TAU_W-1:0] fft_in_tau;
  mrs_dlane_t                        fft_in_data;

  logic                              fft_early_valid;
  logic                              fft_out_valid;
  logic           [       TAU_W-1:0] fft_out_tau;
  mrs_dlane_t                        fft_out_data;

  logic                              out_wr_valid;
  logic                              out_wr_half;
  logic           [     XFORM_W-1:0] out_wr_channel;
  logic           [       TAU_W-1:0] out_wr_tau;
  mrs_cplx16_t                       out_wr_data         [    LANES] [RAILS];
  logic                              post_pass_done;
  logic           [       LANES-1:0] overflow;

  logic                              drain_pass_start;
  logic                              drain_pass_done;
  logic                              drain_finished;
  logic                              drain_idle;
  logic                              out_rd_en;
  logic                              out_rd_half;
  logic           [      CELL_W-1:0] out_rd_cell;
  logic           [             1:0] out_rd_group;
  mrs_cplx16_t                       out_rd_data         [OUT_BANKS];
  logic                              beat_valid;
  mrs_cplx16_t                       beat_data           [OUT_BANKS];
  logic           [     RANGE_W-1:0] beat_range;
  logic           [   DOPPLER_W-1:0] beat_doppler;
  logic                              beat_cell_last;
  logic                              beat_first_pair;
  logic                              beat_last_pair;
  logic                              write_error;
  logic                              nci_busy;

  logic                              group_take;
  logic                              group_release;
  logic                              stage_rd_en;
  logic                              stage_rd_buffer;
  logic                              stage_rd_beat;
  logic           [   DOPPLER_W-1:0] stage_rd_doppler;
  mrs_cplx16_t                       stage_rd_data       [ENC_LANES];
  logic           [     REGIONS-1:0] region_busy;
  logic           [     REGIONS-1:0] region_free;
  logic                              block_wr_en;
  logic           [    REGION_W-1:0] block_wr_region;
  logic           [   DOPPLER_W-1:0] block_wr_doppler;
  mrs_bfp_block_t                    block_wr_data;
  logic                              block_rd_en;
  logic           [    REGION_W-1:0] block_rd_region;
  logic           [   DOPPLER_W-1:0] block_rd_doppler;
  mrs_bfp_block_t                    block_rd_data;
  logic                              bin_done;
  logic                              enc_beat_valid;
  mrs_cplx16_t                       enc_beat_data       [OUT_BANKS];
  logic           [     RANGE_W-1:0] enc_beat_range;
  logic           [   DOPPLER_W-1:0] enc_beat_doppler;
  logic                              enc_beat_cell_last;
  logic                              enc_beat_first_slot;
  logic                              enc_beat_last_slot;
  logic                              nci_valid;
  mrs_cplx16_t                       nci_data            [OUT_BANKS];
  logic           [     RANGE_W-1:0] nci_range;
  logic           [   DOPPLER_W-1:0] nci_doppler;
  logic                              nci_cell_last;
  logic                              nci_first;
  logic                              nci_last;

  logic           [   PENDING_W-1:0] overflow_pending;
  logic                              overflow_pulse;

  // Frame start, done and the frame's settings
  assign start_work = stage.start && !stage.aborted;
  assign run        = (frame_state == FRAME_RUN);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_state <= FRAME_IDLE;
      stage.done  <= 1'b0;
    end else begin
      stage.done <= 1'b0;
      unique case (frame_state)
        FRAME_IDLE: begin
          if (stage.start) begin
            if (stage.aborted) begin
              stage.done <= 1'b1;
            end else begin
              frame_state <= FRAME_RUN;
            end
          end
        end
        FRAME_RUN: begin
          if (drain_finished && drain_idle && !nci_busy && (overflow_pending == '0)) begin
            frame_state <= FRAME_DONE;
          end
        end
        default: begin
          stage.done  <= 1'b1;
          frame_state <= FRAME_IDLE;
        end
      endcase
    end
  end

  // A pass takes a slot pair in the 16-bit format and a group of two pairs in the BFP
  // format; a pair or group past N_tx is neither read nor run
  assign pair_count  = PAIR_W'((TX_COUNT_W'(cfg.ctx[stage.slot].n_tx) + TX_COUNT_W'(1)) >> 1);
  assign group_count = PAIR_W'((TX_COUNT_W'(cfg.ctx[stage.slot].n_tx) + TX_COUNT_W'(3)) >> 2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_slot <= 1'b0;
      bfp        <= 1'b0;
      blocks     <= '0;
      pairs      <= '0;
      odd_tx     <= 1'b0;
      last_slot  <= '0;
      n_loop     <= '0;
      shift      <= '0;
      table_set  <= 1'b0;
    end else if (start_work && (frame_state == FRAME_IDLE)) begin
      frame_slot <= stage.slot;
      bfp        <= cfg.ctx[stage.slot].cube_bfp;
      blocks     <= BLOCK_CNT_W'(cfg.ctx[stage.slot].n_range >> 1);
      if (cfg.ctx[stage.slot].cube_bfp) begin
        pairs  <= group_count;
        odd_tx <= pair_count[0];
      end else begin
        pairs  <= pair_count;
        odd_tx <= cfg.ctx[stage.slot].n_tx[0];
      end
      last_slot <= GROUP_SLOT_W'(cfg.ctx[stage.slot].n_tx - 4'd1);
      n_loop    <= cfg.ctx[stage.slot].n_loop;
      shift     <= cfg.ctx[stage.slot].doppler_shift;
      table_set <= cfg.ctx[stage.slot].table_set;
    end
  end

  // Tile slot and output half credits between reader, feed and drain. In the BFP
  // format the feed takes a staging buffer per group, the encoder returns it, and the
  // drain takes the bins that the encoder has finished.
  always_ff @(posedge clk) begin
    if (!rst_n || start_work) begin
      tile_space   <= TILE_SLOT_W'(TILE_SLOTS);
      tile_credit  <= '0;
      out_space    <= CREDIT_W'(2);
      out_credit   <= '0;
      drain_owed   <= '0;
      tile_held    <= 1'b0;
      stage_space  <= CREDIT_W'(STAGE_BUFFERS);
      stage_credit <= '0;
      bins_ready   <= '0;
    end else begin
      tile_space  <= tile_space - TILE_SLOT_W'(tile_reserve) + TILE_SLOT_W'(feed_tile_release);
      tile_credit <= tile_credit + TILE_SLOT_W'(tile_loaded) - TILE_SLOT_W'(feed_tile_take);
      tile_held   <= (feed_tile_take != '0) || (tile_held && (feed_tile_release == '0));
      if (!bfp) begin
        out_space  <= out_space - CREDIT_W'(feed_pass_start) + CREDIT_W'(drain_pass_done);
        out_credit <= out_credit + CREDIT_W'(post_pass_done) - CREDIT_W'(drain_pass_start);
        drain_owed <= drain_owed + CREDIT_W'(feed_pass_end) - CREDIT_W'(drain_pass_done);
      end else begin
        stage_space  <= stage_space - CREDIT_W'(feed_group_start) + CREDIT_W'(group_release);
        stage_credit <= stage_credit + CREDIT_W'(post_pass_done) - CREDIT_W'(group_take);
        bins_ready   <= bins_ready + BIN_CNT_W'(bin_done) - BIN_CNT_W'(drain_pass_start);
      end
    end
  end

  // Defer tile requests while a fed pass still waits for its cube writes, as long as
  // the next pass has both its tiles requested. Reads and writes can share one beat
  // per cycle at the memory, and a fair split there would leave the drain too slow to
  // free its half before the feed needs it again. The BFP drain has regions to spare
  // and never defers reads.
  assign read_defer = !bfp && (drain_owed != '0)
                    && (tile_space + TILE_SLOT_W'(tile_held)
                        <= TILE_SLOT_W'(TILE_SLOTS - PAIR_SLOTS));

  // Tile reads
  mrs_doppler_rd u_rd (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (start_work),
    .run         (run),
    .bfp         (bfp),
    .slot        (frame_slot),
    .blocks      (blocks),
    .pairs       (pairs),
    .odd_tx      (odd_tx),
    .defer       (read_defer),
    .tile_space  (tile_space),
    .reserve     (tile_reserve),
    .loaded      (tile_loaded),
    .tile_zero   (tile_zero),
    .tile_rd     (tile_rd),
    .wr_valid    (tile_wr_valid),
    .wr_slot     (tile_wr_slot),
    .wr_loop     (tile_wr_loop),
    .wr_group    (tile_wr_group),
    .wr_data     (tile_wr_data),
    .read_error  (read_error),
    .format_error(format_error)
  );

  mrs_doppler_tilebuf u_tilebuf (
    .clk     (clk),
    .wr_valid(tile_wr_valid),
    .wr_slot (tile_wr_slot),
    .wr_loop (tile_wr_loop),
    .wr_group(tile_wr_group),
    .wr_data (tile_wr_data),
    .rd_en   (tile_rd_en),
    .rd_slot (tile_rd_slot),
    .rd_tau  (tile_rd_tau),
    .rd_quad (tile_rd_quad),
    .rd_group(tile_rd_group),
    .rd_word (tile_rd_word)
  );

  mrs_doppler_tbl u_tbl (
    .clk       (clk),
    .tbl       (tbl),
    .window_en (window_en),
    .window_set(table_set),
    .window_tau(window_tau),
    .window    (window),
    .step_en   (step_en),
    .step_set  (table_set),
    .step_slot (step_slot),
    .step      (step)
  );

  // Transforms
  mrs_doppler_feed u_feed (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (start_work),
    .run         (run),
    .bfp         (bfp),
    .blocks      (blocks),
    .pairs       (pairs),
    .last_slot   (last_slot),
    .n_loop      (n_loop),
    .tile_credit (tile_credit),
    .out_free    (out_space != '0),
    .stage_free  (stage_space != '0),
    .tile_zero   (tile_zero),
    .pass_start  (feed_pass_start),
    .pass_end    (feed_pass_end),
    .group_start (feed_group_start),
    .tile_take   (feed_tile_take),
    .tile_release(feed_tile_release),
    .rd_en       (tile_rd_en),
    .rd_slot     (tile_rd_slot),
    .rd_tau      (tile_rd_tau),
    .rd_quad     (tile_rd_quad),
    .rd_group    (tile_rd_group),
    .rd_word     (tile_rd_word),
    .window_en   (window_en),
    .window_tau  (window_tau),
    .window      (window),
    .step_en     (step_en),
    .step_slot   (step_slot),
    .step        (step),
    .desc_push   (desc_push),
    .desc        (desc),
    .fft_valid   (fft_in_valid),
    .fft_tau     (fft_in_tau),
    .fft_data    (fft_in_data)
  );

  mrs_doppler_fft #(
    .EARLY(EARLY)
  ) u_fft (
    .clk        (clk),
    .rst_n      (rst_n),
    .shift      (shift),
    .in_valid   (fft_in_valid),
    .in_tau     (fft_in_tau),
    .in_data    (fft_in_data),
    .early_valid(fft_early_valid),
    .out_valid  (fft_out_valid),
    .out_tau    (fft_out_tau),
    .out_data   (fft_out_data)
  );

  mrs_doppler_post #(
    .EARLY(EARLY)
  ) u_post (
    .clk        (clk),
    .rst_n      (rst_n),
    .desc_push  (desc_push),
    .desc_in    (desc),
    .desc_room  (desc_room),
    .early_valid(fft_early_valid),
    .in_valid   (fft_out_valid),
    .in_tau     (fft_out_tau),
    .in_data    (fft_out_data),
    .wr_valid   (out_wr_valid),
    .wr_half    (out_wr_half),
    .wr_channel (out_wr_channel),
    .wr_tau     (out_wr_tau),
    .wr_data    (out_wr_data),
    .pass_done  (post_pass_done),
    .overflow   (overflow)
  );

  // Corner turn, BFP staging and blocks, and cube writes
  mrs_doppler_outbuf u_outbuf (
    .clk             (clk),
    .bfp             (bfp),
    .wr_valid        (out_wr_valid),
    .wr_half         (out_wr_half),
    .wr_channel      (out_wr_channel),
    .wr_tau          (out_wr_tau),
    .wr_data         (out_wr_data),
    .rd_en           (out_rd_en),
    .rd_half         (out_rd_half),
    .rd_cell         (out_rd_cell),
    .rd_group        (out_rd_group),
    .rd_data         (out_rd_data),
    .stage_rd_en     (stage_rd_en),
    .stage_rd_buffer (stage_rd_buffer),
    .stage_rd_beat   (stage_rd_beat),
    .stage_rd_doppler(stage_rd_doppler),
    .stage_rd_data   (stage_rd_data),
    .block_wr_en     (block_wr_en),
    .block_wr_region (block_wr_region),
    .block_wr_doppler(block_wr_doppler),
    .block_wr_data   (block_wr_data),
    .block_rd_en     (block_rd_en),
    .block_rd_region (block_rd_region),
    .block_rd_doppler(block_rd_doppler),
    .block_rd_data   (block_rd_data)
  );

  mrs_doppler_encode u_encode (
    .clk             (clk),
    .rst_n           (rst_n),
    .clear           (start_work),
    .run             (run && bfp),
    .blocks          (blocks),
    .pairs           (pairs),
    .last_slot       (last_slot),
    .group_ready     (stage_credit != '0),
    .group_take      (group_take),
    .group_release   (group_release),
    .stage_rd_en     (stage_rd_en),
    .stage_rd_buffer (stage_rd_buffer),
    .stage_rd_beat   (stage_rd_beat),
    .stage_rd_doppler(stage_rd_doppler),
    .stage_rd_data   (stage_rd_data),
    .region_free     (region_free),
    .region_busy     (region_busy),
    .block_wr_en     (block_wr_en),
    .block_wr_region (block_wr_region),
    .block_wr_doppler(block_wr_doppler),
    .block_wr_data   (block_wr_data),
    .bin_done        (bin_done),
    .beat_valid      (enc_beat_valid),
    .beat_data       (enc_beat_data),
    .beat_range      (enc_beat_range),
    .beat_doppler    (enc_beat_doppler),
    .beat_cell_last  (enc_beat_cell_last),
    .beat_first_pair (enc_beat_first_slot),
    .beat_last_pair  (enc_beat_last_slot)
  );

  mrs_doppler_drain u_drain (
    .clk             (clk),
    .rst_n           (rst_n),
    .clear           (start_work),
    .run             (run),
    .bfp             (bfp),
    .slot            (frame_slot),
    .blocks          (blocks),
    .pairs           (pairs),
    .last_slot       (last_slot),
    .pass_ready      (bfp ? (bins_ready != '0) : (out_credit != '0)),
    .pass_start      (drain_pass_start),
    .pass_done       (drain_pass_done),
    .finished        (drain_finished),
    .idle            (drain_idle),
    .block_rd_en     (block_rd_en),
    .block_rd_region (block_rd_region),
    .block_rd_doppler(block_rd_doppler),
    .block_rd_data   (block_rd_data),
    .block_wr_en     (block_wr_en),
    .block_wr_row    (block_wr_region[REGION_W-1:1]),
    .region_free     (region_free),
    .rd_en           (out_rd_en),
    .rd_half         (out_rd_half),
    .rd_cell         (out_rd_cell),
    .rd_group        (out_rd_group),
    .rd_data         (out_rd_data),
    .beat_valid      (beat_valid),
    .beat_data       (beat_data),
    .beat_range      (beat_range),
    .beat_doppler    (beat_doppler),
    .beat_cell_last  (beat_cell_last),
    .beat_first_pair (beat_first_pair),
    .beat_last_pair  (beat_last_pair),
    .dc_wr           (dc_wr),
    .write_error     (write_error)
  );

  // Power of the cube beats, or of the encoder's input in the BFP format
  assign nci_valid     = bfp ? enc_beat_valid : beat_valid;
  assign nci_data      = bfp ? enc_beat_data : beat_data;
  assign nci_range     = bfp ? enc_beat_range : beat_range;
  assign nci_doppler   = bfp ? enc_beat_doppler : beat_doppler;
  assign nci_cell_last = bfp ? enc_beat_cell_last : beat_cell_last;
  assign nci_first     = bfp ? enc_beat_first_slot : beat_first_pair;
  assign nci_last      = bfp ? enc_beat_last_slot : beat_last_pair;

  mrs_doppler_nci u_nci (
    .clk            (clk),
    .rst_n          (rst_n),
    .beat_valid     (nci_valid),
    .beat_data      (nci_data),
    .beat_range     (nci_range),
    .beat_doppler   (nci_doppler),
    .beat_cell_last (nci_cell_last),
    .beat_first_pair(nci_first),
    .beat_last_pair (nci_last),
    .nci            (nci),
    .busy           (nci_busy)
  );

  // Descriptor room is guaranteed by the FFT latency and watched by the checker
  assign unused_room = desc_room;

  // Regions in use, watched by the checker only
  assign unused_busy = ^region_busy;

  // Saturation events, one pulse per transform
  assign overflow_pulse = (overflow_pending != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow_pending <= '0;
    end else begin
      overflow_pending <= overflow_pending + PENDING_W'(overflow[0]) + PENDING_W'(overflow[1])
                        - PENDING_W'(overflow_pulse);
    end
  end

  assign evt.doppler_overflow       = overflow_pulse;
  assign evt.doppler_overflow_slot  = frame_slot;
  assign evt.tile_read_error        = read_error;
  assign evt.tile_read_error_slot   = frame_slot;
  assign evt.dc_write_error         = write_error;
  assign evt.dc_write_error_slot    = frame_slot;
  assign evt.tile_format_error      = format_error;
  assign evt.tile_format_error_slot = frame_slot;

endmodule
