// Velocity disambiguation unit

module mrs_vel
  import mrs_pkg::*;
  import mrs_vel_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
        mrs_cfg_if.unit      cfg,
        mrs_stage_if.monitor stage,
        mrs_vel_if.vel       vel
);

  // Settings of the frame, taken at the start of its detection stage
  typedef struct packed {
    logic [VEL_K_W-1:0]         k_max;
    logic [VEL_RHO_W-1:0]       rho;
    logic [VEL_MU_W-1:0]        mu;
    logic [VEL_MARGIN_W-1:0]    cand_margin;
    logic [VEL_MARGIN_W-1:0]    gain;
    logic [VEL_MARGIN_W-1:0]    weak_margin;
    logic [ROWS_W-1:0]          rows;
    logic [FRAME_W-1:0]         stream;
    logic                       tone;
    logic [RANGE_W-1:0]         tone_range;
    logic [DOPPLER_W-1:0]       tone_doppler;
    logic signed [VEL_KS_W-1:0] tone_k;
  } setting_t;

  setting_t           setting;
  logic               enable;
  logic               generated;
  logic [FRAME_W-1:0] stream;
  logic               odd;

  // Generated frames are not counted, so the stream count picks the pair
  assign enable    = cfg.ctx[stage.slot].vel;
  assign generated = cfg.ctx[stage.slot].generated;
  assign stream    = cfg.ctx[stage.slot].stream_count;
  assign odd       = stream[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setting <= '0;
    end else if (stage.start) begin
      setting <= '{
          k_max: cfg.ctx[stage.slot].vel_k,
          rho: odd ? cfg.ctx[stage.slot].vel_rho_odd : cfg.ctx[stage.slot].vel_rho_even,
          mu: odd ? cfg.ctx[stage.slot].vel_mu_odd : cfg.ctx[stage.slot].vel_mu_even,
          cand_margin: cfg.ctx[stage.slot].vel_cand,
          gain: cfg.ctx[stage.slot].vel_gain,
          weak_margin: cfg.ctx[stage.slot].vel_weak,
          rows: cfg.ctx[stage.slot].n_range,
          stream: stream,
          tone: cfg.ctx[stage.slot].tone_add || generated,
          tone_range: cfg.ctx[stage.slot].check_range,
          tone_doppler: cfg.ctx[stage.slot].check_doppler,
          tone_k: cfg.ctx[stage.slot].check_k
      };
    end
  end

  // Tag of the kept map, and whether this frame can use it
  logic               tag_valid;
  logic [FRAME_W-1:0] tag_frame;
  logic [ ROWS_W-1:0] tag_rows;
  logic               usable;
  logic               dilate_start;
  logic               dilate_busy;
  logic               dilate_finish;

  assign usable = enable && !stage.aborted && !generated && tag_valid
               && (tag_frame + FRAME_W'(1) == stream);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid  <= 1'b0;
      tag_frame  <= '0;
      tag_rows   <= '0;
      vel.no_map <= 1'b1;
    end else begin
      if (stage.start) begin
        vel.no_map <= !usable;
      end
      if (stage.start && !generated && (stage.aborted || !enable)) begin
        tag_valid <= 1'b0;
      end else if (dilate_start) begin
        tag_valid <= 1'b0;
      end else if (dilate_finish) begin
        tag_valid <= 1'b1;
        tag_frame <= setting.stream;
        tag_rows  <= setting.rows;
      end
    end
  end

  // Disambiguation pass
  logic                           rd_en;
  logic         [KEPT_ADDR_W-1:0] rd_addr;
  logic         [     LANE_W-1:0] rd_lane;
  logic         [      NCI_W-1:0] rd_data;
  logic                           hyp_valid;
  mrs_vel_hyp_t                   hyp;

  mrs_vel_hyp u_hyp (
    .clk         (clk),
    .rst_n       (rst_n),
    .usable      (!vel.no_map),
    .k_max       (setting.k_max),
    .rho         (setting.rho),
    .mu          (setting.mu),
    .cand_margin (setting.cand_margin),
    .gain        (setting.gain),
    .rows        (tag_rows),
    .tone_on     (setting.tone),
    .tone_range  (setting.tone_range),
    .tone_doppler(setting.tone_doppler),
    .hold        (dilate_busy || vel.cell_valid || vel.dilate_done),
    .req_valid   (vel.req_valid),
    .req_ready   (vel.req_ready),
    .req         (vel.req),
    .rd_en       (rd_en),
    .rd_addr     (rd_addr),
    .rd_lane     (rd_lane),
    .hyp_valid   (hyp_valid),
    .hyp         (hyp)
  );

  mrs_vel_score u_score (
    .clk        (clk),
    .rst_n      (rst_n),
    .weak_margin(setting.weak_margin),
    .tone_k     (setting.tone_k),
    .hyp_valid  (hyp_valid),
    .hyp        (hyp),
    .rd_data    (rd_data),
    .res_valid  (vel.res_valid),
    .res        (vel.res)
  );

  // Dilation pass
  logic                   wr_en;
  logic [KEPT_ADDR_W-1:0] wr_addr;
  logic [KEPT_WORD_W-1:0] wr_data;

  mrs_vel_dilate u_dilate (
    .clk       (clk),
    .rst_n     (rst_n),
    .cell_valid(vel.cell_valid),
    .cell_data (vel.cell_data),
    .wr_en     (wr_en),
    .wr_addr   (wr_addr),
    .wr_data   (wr_data),
    .start     (dilate_start),
    .busy      (dilate_busy),
    .finish    (dilate_finish),
    .done      (vel.dilate_done)
  );

  // Kept map
  mrs_vel_kept u_kept (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_lane(rd_lane),
    .rd_data(rd_data)
  );

endmodule
