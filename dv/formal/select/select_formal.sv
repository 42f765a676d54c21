// CFAR overflow selection proof harness

module select_formal
  import mrs_pkg::*;
#(
  localparam int unsigned CELLS = 6,
  localparam int unsigned CELL_W = 3,
  localparam int unsigned KEY_W = 24,
  localparam int unsigned INDEX_W = KEY_W - SNR_W,
  localparam int unsigned DIGIT_W = 4,
  localparam int unsigned DIGITS = 1 << DIGIT_W,
  localparam int unsigned PASSES = 6,
  localparam int unsigned PASS_W = 3,
  localparam int unsigned NEED_W = DET_IDX_W + 1
) (
  input logic                   clk,
  input logic                   reset,
  input logic                   start_choice,
  input logic                   cell_choice,
  input logic [      CELLS-1:0] hit_in,
  input logic [CELLS*SNR_W-1:0] snr_in
);

  typedef enum logic [2:0] {
    PHASE_IDLE,
    PHASE_START,
    PHASE_COUNT,
    PHASE_WALK_START,
    PHASE_WALK
  } phase_e;

  logic init_q = 1'b1;
  logic rst_n;

  // Reset in the first cycle, and later whenever the solver asks
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q && !reset;

  logic              restart;
  logic              pass_start;
  logic              counting;
  logic [PASS_W-1:0] pass_q;
  logic              hit;
  logic [ KEY_W-1:0] key;
  logic              walk_start;
  logic              walk_done;
  logic [ KEY_W-1:0] threshold;

  mrs_cfar_select u_select (
    .clk       (clk),
    .rst_n     (rst_n),
    .restart   (restart),
    .pass_start(pass_start),
    .counting  (counting),
    .pass      (pass_q),
    .hit       (hit),
    .key       (key),
    .walk_start(walk_start),
    .walk_done (walk_done),
    .threshold (threshold)
  );

  //--------------------------------------------------------------------------
  // Passes over one fixed map with more hits than the list holds, as the CFAR
  // unit runs them, the cells of a pass one at a time and then the digit walk

  phase_e             phase_q;
  logic [CELLS-1:0]   hit_q;
  logic [CELLS*SNR_W-1:0] snr_q;
  logic [CELL_W-1:0]  cell_q;
  logic [KEY_W-1:0]   keys[CELLS];
  logic [31:0]        offered;
  logic               present;

  always_comb begin
    offered = '0;
    for (int c = 0; c < CELLS; c++) begin
      offered = offered + 32'(hit_in[c]);
      keys[c] = {snr_q[c*SNR_W+:SNR_W], ~INDEX_W'(c)};
    end
  end

  assign restart    = rst_n && (phase_q == PHASE_IDLE) && start_choice && (offered > DET_MAX);
  assign pass_start = (phase_q == PHASE_START);
  assign counting   = (phase_q == PHASE_COUNT);
  assign present    = counting && cell_choice;
  assign hit        = present && hit_q[cell_q];
  assign key        = keys[cell_q];
  assign walk_start = (phase_q == PHASE_WALK_START);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= PHASE_IDLE;
      pass_q  <= '0;
      cell_q  <= '0;
    end else begin
      case (phase_q)
        PHASE_IDLE: begin
          if (restart) begin
            phase_q <= PHASE_START;
            pass_q  <= '0;
          end
        end
        PHASE_START: begin
          phase_q <= PHASE_COUNT;
          cell_q  <= '0;
        end
        PHASE_COUNT: begin
          if (present) begin
            cell_q <= cell_q + 1'b1;
            if (cell_q == CELL_W'(CELLS - 1)) begin
              phase_q <= PHASE_WALK_START;
            end
          end
        end
        PHASE_WALK_START: begin
          phase_q <= PHASE_WALK;
        end
        default: begin
          if (walk_done && (pass_q == PASS_W'(PASSES - 1))) begin
            pass_q  <= '0;
            phase_q <= PHASE_IDLE;
          end else if (walk_done) begin
            pass_q  <= pass_q + 1'b1;
            phase_q <= PHASE_START;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (restart) begin
      hit_q <= hit_in;
      snr_q <= snr_in;
    end
  end

  //--------------------------------------------------------------------------
  // Key counts of the fixed map for the current pass

  logic [KEY_W-1:0] mask;
  logic [KEY_W-1:0] next_mask;
  logic [31:0]      expected[DIGITS];
  logic [31:0]      above_prefix;
  logic [31:0]      on_prefix;
  logic [31:0]      next_above;
  logic [31:0]      next_on;
  logic [31:0]      at_threshold;
  logic [31:0]      cumulative[DIGITS + 1];

  assign mask      = ~({KEY_W{1'b1}} >> (DIGIT_W * 32'(pass_q)));
  assign next_mask = ~({KEY_W{1'b1}} >> (DIGIT_W * (32'(pass_q) + 1)));

  always_comb begin
    above_prefix = '0;
    on_prefix    = '0;
    next_above   = '0;
    next_on      = '0;
    at_threshold = '0;
    for (int d = 0; d < DIGITS; d++) begin
      expected[d] = '0;
    end
    for (int c = 0; c < CELLS; c++) begin
      if (hit_q[c]) begin
        above_prefix = above_prefix + 32'((keys[c] & mask) > u_select.prefix);
        on_prefix    = on_prefix + 32'((keys[c] & mask) == u_select.prefix);
        next_above   = next_above + 32'((keys[c] & next_mask) > u_select.prefix);
        next_on      = next_on + 32'((keys[c] & next_mask) == u_select.prefix);
        at_threshold = at_threshold + 32'(keys[c] >= threshold);
        if ((32'(c) < 32'(cell_q)) && ((keys[c] & mask) == u_select.prefix)) begin
          expected[DIGIT_W'(keys[c] >> (KEY_W - DIGIT_W - DIGIT_W * 32'(pass_q)))] += 1;
        end
      end
    end
    cumulative[DIGITS] = '0;
    for (int d = DIGITS - 1; d >= 0; d--) begin
      cumulative[d] = cumulative[d+1] + 32'(u_select.counter[d]);
    end
  end

  //--------------------------------------------------------------------------
  // Properties

  always @(posedge clk) begin
    if (rst_n) begin
      // After the last walk exactly the list size of hits lies at or above the threshold
      a_exact : assert (!(walk_done && (phase_q == PHASE_WALK) && (pass_q == PASS_W'(PASSES - 1)))
                        || (at_threshold == DET_MAX));
    end
  end

  // Invariants for the induction step. The hits above the fixed digits plus
  // those still needed make the list size, and the counters hold the digits
  // of the cells seen so far
  always @(posedge clk) begin
    if (rst_n) begin
      a_pass_range : assert (32'(pass_q) < PASSES);
      a_cell_range : assert ((phase_q != PHASE_COUNT) || (32'(cell_q) < CELLS));
      a_cell_done : assert (!((phase_q == PHASE_WALK_START) || (phase_q == PHASE_WALK))
                            || (32'(cell_q) == CELLS));
      a_overflow : assert ((phase_q == PHASE_IDLE) || (32'($countones(hit_q)) > DET_MAX));
      a_walk_idle : assert (((phase_q == PHASE_WALK) || u_select.u_walk.idle)
                            && (u_select.u_walk.idle || u_select.u_walk.run
                                || u_select.u_walk.done));
      a_prefix_low : assert ((phase_q == PHASE_IDLE) || ((u_select.prefix & ~mask) == '0)
                             || ((phase_q == PHASE_WALK) && walk_done));
      a_need_range : assert ((phase_q == PHASE_IDLE)
                             || ((u_select.need != '0) && (32'(u_select.need) <= DET_MAX)));
    end
  end

  always @(posedge clk) begin
    if (rst_n && (phase_q != PHASE_IDLE) && !walk_done) begin
      a_above : assert (above_prefix + 32'(u_select.need) == DET_MAX);
      a_on : assert (on_prefix >= 32'(u_select.need));
    end
    if (rst_n && (phase_q == PHASE_WALK) && walk_done) begin
      a_walk_above : assert (next_above + 32'(u_select.need) == DET_MAX);
      a_walk_on : assert (next_on >= 32'(u_select.need));
    end
    if (rst_n && (phase_q == PHASE_WALK) && u_select.u_walk.run) begin
      a_walk_sum : assert ((32'(u_select.above) == cumulative[32'(u_select.digit) + 1])
                           && (32'(u_select.above) < 32'(u_select.need)));
    end
  end

  for (genvar d = 0; d < DIGITS; d++) begin : g_digit
    always @(posedge clk) begin
      if (rst_n && ((phase_q == PHASE_COUNT) || (phase_q == PHASE_WALK_START)
                    || ((phase_q == PHASE_WALK) && !walk_done))) begin
        a_counter : assert (32'(u_select.counter[d]) == expected[d]);
      end
    end
  end

endmodule

// Walk state flags seen from inside the block, where the state names are visible
module select_formal_walk (
  input logic idle,
  input logic run,
  input logic done
);
endmodule

bind mrs_cfar_select select_formal_walk u_walk (
  .idle(state == WALK_IDLE),
  .run (state == WALK_RUN),
  .done(state == WALK_DONE)
);
