// DDM demultiplexer

module mrs_snap_ddm
  import mrs_pkg::*;
#(
  parameter int unsigned SLOTS = 16,
  localparam int unsigned SLOT_W = $clog2(SLOTS),
  localparam int unsigned ROW_W = TX_W,
  localparam int unsigned ROW_CYCLES_MIN = 5,
  localparam int unsigned GROUP_LANES = 4,
  localparam int unsigned GROUPS = N_RX / GROUP_LANES,
  localparam int unsigned GROUP_W = $clog2(GROUPS),
  localparam int unsigned LANE_W = $clog2(GROUP_LANES),
  localparam int unsigned ADDR_W = 1 + ROW_W + GROUP_W,
  localparam int unsigned BUFFER_DEPTH = 2 ** ADDR_W,
  localparam int unsigned WORD_W = GROUP_LANES * $bits(mrs_cplx16_t),
  localparam int unsigned SHIFT_W = DDM_EXP_W,
  localparam int unsigned EXP_BIAS = 16,
  localparam int unsigned STAGES = 4,
  localparam int unsigned STAGE_LOAD = 0,
  localparam int unsigned STAGE_ACCUMULATE = 2,
  localparam int unsigned STAGE_RESULT = 3
) (
  input logic clk,
  input logic rst_n,

  // Frame settings, held through the angle stage
  input logic                  frame_start,
  input logic [    SLOT_W-1:0] first_slot,
  input logic                  enable,
  input logic [     ROW_W-1:0] rows,
  input logic [     ROW_W-1:0] n_ddm,
  input logic [DDM_WEAK_W-1:0] weak_factor,

  // Landed slots, and the Doppler bin of the next slot to transform
  input  logic [    SLOTS-1:0] slot_landed,
  output logic [   SLOT_W-1:0] next_slot,
  input  logic [DOPPLER_W-1:0] next_doppler,

  // Both halves of a slot's block p, in the next cycle
  output logic                     pair_read,
  output logic        [SLOT_W-1:0] pair_slot,
  output logic        [ ROW_W-1:0] pair_index,
  input  mrs_cplx16_t [  N_RX-1:0] pair_data,

  // Calibration reads a demultiplexed channel, rounded, two cycles later
  input  logic                   cal_read,
  input  logic                   cal_half,
  input  logic        [CH_W-1:0] cal_channel,
  input  logic                   cal_zero,
  output mrs_cplx16_t            cal_sample,

  // Result of the detection at the head of the readout
  output logic         head_ready,
  output logic         head_half,
  output mrs_ddm_res_t head_result,
  input  logic         head_taken,
  input  logic         release_valid,
  input  logic         release_half
);

  // Control of the lane pipeline, one entry per stage
  typedef struct packed {
    logic             first;
    logic             last;
    logic [ROW_W-1:0] row;
    logic             half;
  } lane_ctl_t;

  // Halves of the result buffer: taken by the lanes, summed, measured, read out
  logic         [               1:0] busy_q;
  logic         [               1:0] summed_q;
  logic         [               1:0] ready_q;
  logic         [       SHIFT_W-1:0] shift_q        [     2];
  logic         [       SHIFT_W-1:0] row_shift_q    [     2] [N_TX_MAX];
  logic         [     DOPPLER_W-1:0] doppler_q      [     2];
  mrs_ddm_res_t                      result_q       [     2];

  // Lane sequencer
  logic                              lanes_q;
  logic         [        SLOT_W-1:0] lane_slot_q;
  logic                              lane_half_q;
  logic         [         ROW_W-1:0] row_q;
  logic         [         ROW_W-1:0] step_q;
  logic         [         ROW_W-1:0] twiddle_q;
  logic         [         ROW_W-1:0] row_cycles;
  logic         [           ROW_W:0] twiddle_next;
  logic                              twiddle_wrap;
  logic                              lanes_start;
  logic                              row_done;
  lane_ctl_t                         issue_ctl;
  logic         [        STAGES-1:0] stage_valid_q;
  lane_ctl_t                         ctl_q          [STAGES];
  logic                              row_valid_q;
  logic         [         ROW_W-1:0] row_index_q;
  logic                              row_half_q;
  logic         [         ROW_W-1:0] tw_index_q;
  logic signed  [      DDM_TW_W-1:0] rom_i;
  logic signed  [      DDM_TW_W-1:0] rom_q;
  (* keep *) logic signed  [      DDM_TW_W-1:0] tw_re_q        [GROUPS];
  (* keep *) logic signed  [      DDM_TW_W-1:0] tw_diff_q      [GROUPS];
  (* keep *) logic signed  [      DDM_TW_W-1:0] tw_sum_q       [GROUPS];
  logic signed  [     DDM_SUM_W-1:0] sum_i          [  N_RX];
  logic signed  [     DDM_SUM_W-1:0] sum_q          [  N_RX];

  // Result buffer
  logic                              ram_we;
  logic         [        ADDR_W-1:0] ram_waddr;
  logic         [        WORD_W-1:0] ram_wdata;
  logic                              ram_re;
  logic         [        ADDR_W-1:0] ram_raddr;
  logic         [        WORD_W-1:0] ram_rdata;
  logic                              row_we;
  logic                              row_we_half;
  logic         [         ROW_W-1:0] row_we_index;
  logic         [       SHIFT_W-1:0] row_shift;
  logic                              summed;
  logic                              summed_half;
  logic         [       SHIFT_W-1:0] summed_shift;

  // Band power and rotation
  logic                              measure_q;
  logic                              measure_half_q;
  logic                              measure_start;
  logic                              power_re;
  logic         [        ADDR_W-1:0] power_raddr;
  logic                              power_valid;
  logic         [         ROW_W-1:0] power_row;
  logic                              power_last;
  logic         [   DDM_POWER_W-1:0] power_value;
  logic                              pick_done;
  logic         [         ROW_W-1:0] rotation;
  logic                              weak_rotation;
  logic signed  [DOPPLER_FULL_W-1:0] folded;
  logic signed  [DOPPLER_FULL_W-1:0] unfolded;
  logic signed  [DOPPLER_FULL_W-1:0] doppler_limit;
  logic signed  [DOPPLER_FULL_W-1:0] doppler_span;
  logic signed  [DOPPLER_FULL_W-1:0] doppler_full;
  logic                              head_q;

  // Calibration reads
  logic         [         ROW_W-1:0] cal_band;
  logic         [           ROW_W:0] cal_sum;
  logic         [           ROW_W:0] cal_wrapped;
  logic                              cal_used;
  logic         [         ROW_W-1:0] cal_row;
  logic         [       SHIFT_W-1:0] cal_row_shift;
  logic         [        ADDR_W-1:0] cal_raddr;
  logic                              cal_used_q;
  logic         [        LANE_W-1:0] cal_lane_q;
  logic         [       SHIFT_W-1:0] cal_shift_q;
  mrs_cplx16_t  [   GROUP_LANES-1:0] cal_word;
  mrs_cplx16_t                       cal_rounded;

  // Take the next landed slot once its half of the buffer is free
  assign next_slot = lane_slot_q;
  assign lanes_start = enable && !lanes_q && slot_landed[lane_slot_q] && !busy_q[lane_half_q];

  // Each row of M slot products takes at least five cycles, so that the row
  // stage can write a row's four words before the next row ends
  assign row_cycles = (rows < ROW_W'(ROW_CYCLES_MIN)) ? ROW_W'(ROW_CYCLES_MIN) : rows;
  assign row_done = (step_q == row_cycles - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lanes_q     <= 1'b0;
      lane_slot_q <= '0;
      lane_half_q <= 1'b0;
    end else if (frame_start) begin
      lanes_q     <= 1'b0;
      lane_slot_q <= first_slot;
      lane_half_q <= 1'b0;
    end else if (lanes_start) begin
      lanes_q <= 1'b1;
    end else if (lanes_q && row_done && (row_q == rows - 1'b1)) begin
      lanes_q     <= 1'b0;
      lane_slot_q <= lane_slot_q + 1'b1;
      lane_half_q <= !lane_half_q;
    end
  end

  // Step the slot, the row and the twiddle index (p q) mod M
  assign twiddle_next = (ROW_W + 1)'(twiddle_q) + (ROW_W + 1)'(row_q);
  assign twiddle_wrap = (twiddle_next >= (ROW_W + 1)'(rows));

  always_ff @(posedge clk) begin
    if (!rst_n || lanes_start) begin
      row_q     <= '0;
      step_q    <= '0;
      twiddle_q <= '0;
    end else if (lanes_q) begin
      if (row_done) begin
        row_q     <= row_q + 1'b1;
        step_q    <= '0;
        twiddle_q <= '0;
      end else begin
        step_q <= step_q + 1'b1;
        twiddle_q <= ROW_W'(twiddle_wrap ? twiddle_next - rows : twiddle_next);
      end
    end
  end

  // Read both halves of the slot's block
  assign pair_read = lanes_q && (step_q < rows);
  assign pair_slot = lane_slot_q;
  assign pair_index = step_q;

  // Lane pipeline: load, multiply, accumulate, result. The multiply stage
  // needs no enable of its own.
  assign issue_ctl.first = (step_q == '0);
  assign issue_ctl.last = (step_q == rows - 1'b1);
  assign issue_ctl.row = row_q;
  assign issue_ctl.half = lane_half_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      row_valid_q   <= 1'b0;
    end else begin
      stage_valid_q <= {stage_valid_q[STAGES-2:0], pair_read};
      row_valid_q   <= stage_valid_q[STAGE_RESULT] && ctl_q[STAGE_RESULT].last;
    end
  end

  always_ff @(posedge clk) begin
    ctl_q[0] <= issue_ctl;
    for (int s = 1; s < STAGES; s++) begin
      ctl_q[s] <= ctl_q[s-1];
    end
  end

  // Hand the finished row to the row stage in the cycle after its result
  always_ff @(posedge clk) begin
    if (stage_valid_q[STAGE_RESULT] && ctl_q[STAGE_RESULT].last) begin
      row_index_q <= ctl_q[STAGE_RESULT].row;
      row_half_q  <= ctl_q[STAGE_RESULT].half;
    end
  end

  // Twiddle of the slot product, ready at the multiply stage
  always_ff @(posedge clk) begin
    if (pair_read) begin
      tw_index_q <= twiddle_q;
    end
  end

  mrs_snap_ddm_twiddle u_twiddle (
    .m  (rows),
    .k  (tw_index_q),
    .w_i(rom_i),
    .w_q(rom_q)
  );

  // c, d - c and c + d of the twiddle c + jd, which fit 18 bits because
  // |cos| + |sin| is at most the square root of two. Each group of lanes
  // takes its own copy, which cuts the fan-out of the twiddle registers to
  // meet timing. The copies are kept, because synthesis joins equal registers.
  always_ff @(posedge clk) begin
    if (stage_valid_q[STAGE_LOAD]) begin
      for (int g = 0; g < GROUPS; g++) begin
        tw_re_q[g]   <= rom_i;
        tw_diff_q[g] <= rom_q - rom_i;
        tw_sum_q[g]  <= rom_i + rom_q;
      end
    end
  end

  for (genvar r = 0; r < N_RX; r++) begin : g_lane
    mrs_snap_ddm_lane u_lane (
      .clk       (clk),
      .load      (stage_valid_q[STAGE_LOAD]),
      .accumulate(stage_valid_q[STAGE_ACCUMULATE]),
      .first     (ctl_q[STAGE_ACCUMULATE].first),
      .result    (stage_valid_q[STAGE_RESULT] && ctl_q[STAGE_RESULT].last),
      .sample    (pair_data[r]),
      .tw_re     (tw_re_q[r/GROUP_LANES]),
      .tw_diff   (tw_diff_q[r/GROUP_LANES]),
      .tw_sum    (tw_sum_q[r/GROUP_LANES]),
      .sum_i     (sum_i[r]),
      .sum_q     (sum_q[r])
    );
  end

  // Row exponent and mantissas into the result buffer
  mrs_snap_ddm_row u_row (
    .clk         (clk),
    .rst_n       (rst_n),
    .row_valid   (row_valid_q),
    .row_half    (row_half_q),
    .row_index   (row_index_q),
    .row_first   (row_index_q == '0),
    .row_last    (row_index_q == rows - 1'b1),
    .sum_i       (sum_i),
    .sum_q       (sum_q),
    .ram_we      (ram_we),
    .ram_waddr   (ram_waddr),
    .ram_wdata   (ram_wdata),
    .row_we      (row_we),
    .row_we_half (row_we_half),
    .row_we_index(row_we_index),
    .row_shift   (row_shift),
    .done        (summed),
    .done_half   (summed_half),
    .done_shift  (summed_shift)
  );

  always_ff @(posedge clk) begin
    if (row_we && (row_we_index < ROW_W'(N_TX_MAX))) begin
      row_shift_q[row_we_half][row_we_index] <= row_shift;
    end
    if (summed) begin
      shift_q[summed_half] <= summed_shift;
    end
    if (lanes_start) begin
      doppler_q[lane_half_q] <= next_doppler;
    end
  end

  // Calibration reads take the port first, and the power reads the cycles left
  assign ram_re = cal_read || power_re;
  assign cal_raddr = {cal_half, cal_row, cal_channel[LANE_W+GROUP_W-1:LANE_W]};
  assign ram_raddr = cal_read ? cal_raddr : power_raddr;

  mrs_ram_1r1w #(
    .DEPTH(BUFFER_DEPTH),
    .WIDTH(WORD_W)
  ) u_buffer (
    .clk  (clk),
    .we   (ram_we),
    .waddr(ram_waddr),
    .wdata(ram_wdata),
    .re   (ram_re),
    .raddr(ram_raddr),
    .rdata(ram_rdata)
  );

  // Measure the band power of a summed half, then pick its rotation
  assign measure_start = enable && !measure_q && summed_q[measure_half_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      measure_q      <= 1'b0;
      measure_half_q <= 1'b0;
    end else if (frame_start) begin
      measure_q      <= 1'b0;
      measure_half_q <= 1'b0;
    end else if (measure_start) begin
      measure_q <= 1'b1;
    end else if (pick_done) begin
      measure_q      <= 1'b0;
      measure_half_q <= !measure_half_q;
    end
  end

  mrs_snap_ddm_power u_power (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (measure_start),
    .start_half (measure_half_q),
    .rows       (rows),
    .shift      (shift_q[measure_half_q]),
    .row_shift  (row_shift_q[measure_half_q]),
    .grant      (!cal_read),
    .ram_re     (power_re),
    .ram_raddr  (power_raddr),
    .ram_rdata  (ram_rdata),
    .power_valid(power_valid),
    .power_row  (power_row),
    .power_last (power_last),
    .power_value(power_value)
  );

  mrs_snap_ddm_pick u_pick (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (measure_start),
    .rows         (rows),
    .n_ddm        (n_ddm),
    .weak_factor  (weak_factor),
    .power_valid  (power_valid),
    .power_row    (power_row),
    .power_last   (power_last),
    .power_value  (power_value),
    .done         (pick_done),
    .rotation     (rotation),
    .weak_rotation(weak_rotation)
  );

  // Unfold the Doppler bin: d_s + 128 q0, less 128 M from 64 M up
  assign folded        = DOPPLER_FULL_W'($signed(doppler_q[measure_half_q]));
  assign unfolded      = DOPPLER_FULL_W'({rotation, DOPPLER_W'(0)}) + folded;
  assign doppler_limit = DOPPLER_FULL_W'({rows, (DOPPLER_W - 1)'(0)});
  assign doppler_span  = DOPPLER_FULL_W'({rows, DOPPLER_W'(0)});
  assign doppler_full  = (unfolded >= doppler_limit) ? unfolded - doppler_span : unfolded;

  always_ff @(posedge clk) begin
    if (pick_done) begin
      result_q[measure_half_q].weak_rotation <= weak_rotation;
      result_q[measure_half_q].rotation <= rotation;
      result_q[measure_half_q].exp <= DDM_EXP_W'(shift_q[measure_half_q] - SHIFT_W'(EXP_BIAS));
      result_q[measure_half_q].doppler_full <= doppler_full;
    end
  end

  // Half states
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q   <= '0;
      summed_q <= '0;
      ready_q  <= '0;
      head_q   <= 1'b0;
    end else begin
      if (frame_start) begin
        head_q <= 1'b0;
      end else if (head_taken) begin
        head_q <= !head_q;
      end
      if (lanes_start) begin
        busy_q[lane_half_q] <= 1'b1;
      end
      if (summed) begin
        summed_q[summed_half] <= 1'b1;
      end
      if (measure_start) begin
        summed_q[measure_half_q] <= 1'b0;
      end
      if (pick_done) begin
        ready_q[measure_half_q] <= 1'b1;
      end
      if (release_valid) begin
        busy_q[release_half]  <= 1'b0;
        ready_q[release_half] <= 1'b0;
      end
    end
  end

  assign head_ready = ready_q[head_q];
  assign head_half = head_q;
  assign head_result = result_q[head_q];

  // Channel 16 t + r of the readout is receiver r of band (q0 + t) mod M, and
  // zero from transmitter n_ddm up
  assign cal_band = result_q[cal_half].rotation;
  assign cal_sum = (ROW_W + 1)'(cal_band) + (ROW_W + 1)'(cal_channel[CH_W-1:RX_W]);
  assign cal_wrapped = (cal_sum >= (ROW_W + 1)'(rows)) ? cal_sum - (ROW_W + 1)'(rows) : cal_sum;
  assign cal_used    = !cal_zero && (cal_channel[CH_W-1:RX_W] < n_ddm)
                    && (cal_wrapped < (ROW_W + 1)'(rows));
  assign cal_row = cal_used ? ROW_W'(cal_wrapped) : '0;
  assign cal_row_shift = (cal_row < ROW_W'(N_TX_MAX)) ? row_shift_q[cal_half][cal_row] : '0;

  always_ff @(posedge clk) begin
    if (cal_read) begin
      cal_used_q  <= cal_used;
      cal_lane_q  <= cal_channel[LANE_W-1:0];
      cal_shift_q <= shift_q[cal_half] - cal_row_shift;
    end
  end

  // Pick the receiver of the word and round it
  assign cal_word = ram_rdata;

  mrs_snap_ddm_round u_round_i (
    .mantissa(cal_word[cal_lane_q].i),
    .shift   (cal_shift_q),
    .value   (cal_rounded.i)
  );

  mrs_snap_ddm_round u_round_q (
    .mantissa(cal_word[cal_lane_q].q),
    .shift   (cal_shift_q),
    .value   (cal_rounded.q)
  );

  always_ff @(posedge clk) begin
    cal_sample <= cal_used_q ? cal_rounded : '0;
  end

endmodule
