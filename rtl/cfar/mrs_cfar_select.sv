// Overflow key selection

module mrs_cfar_select
  import mrs_pkg::*;
#(
  localparam int unsigned KEY_W   = 24,
  localparam int unsigned DIGIT_W = 4,
  localparam int unsigned DIGITS  = 1 << DIGIT_W,
  localparam int unsigned PASS_W  = 3,
  localparam int unsigned NEED_W  = DET_IDX_W + 1
) (
  input logic clk,
  input logic rst_n,

  // Pass control
  input logic              restart,
  input logic              pass_start,
  input logic              counting,
  input logic [PASS_W-1:0] pass,

  // Detections of the pass
  input logic             hit,
  input logic [KEY_W-1:0] key,

  // Digit walk after each pass
  input  logic             walk_start,
  output logic             walk_done,
  output logic [KEY_W-1:0] threshold
);

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_RUN,
    WALK_DONE
  } walk_e;

  walk_e                 state;
  logic  [DET_CNT_W-1:0] counter   [DIGITS];
  logic  [DET_CNT_W-1:0] above;
  logic  [  DET_CNT_W:0] reach;
  logic  [   NEED_W-1:0] need;
  logic  [  DIGIT_W-1:0] digit;
  logic  [    KEY_W-1:0] mask;
  logic  [  DIGIT_W-1:0] key_digit;
  logic  [    KEY_W-1:0] prefix;
  logic  [    KEY_W-1:0] place;

  // Bits already fixed and the digit of this pass
  assign mask      = ~({KEY_W{1'b1}} >> (DIGIT_W * pass));
  assign key_digit = DIGIT_W'(key >> (KEY_W - DIGIT_W - DIGIT_W * pass));
  assign place     = KEY_W'(digit) << (KEY_W - DIGIT_W - DIGIT_W * pass);
  assign reach     = {1'b0, above} + {1'b0, counter[digit]};

  // Count matching keys by digit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < DIGITS; i++) begin
        counter[i] <= '0;
      end
    end else if (pass_start) begin
      for (int i = 0; i < DIGITS; i++) begin
        counter[i] <= '0;
      end
    end else if (counting && hit && ((key & mask) == prefix)) begin
      counter[key_digit] <= counter[key_digit] + 1'b1;
    end
  end

  // Walk digits from the top until the rank is reached
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state  <= WALK_IDLE;
      above  <= '0;
      need   <= NEED_W'(DET_MAX);
      digit  <= '0;
      prefix <= '0;
    end else if (restart) begin
      state  <= WALK_IDLE;
      need   <= NEED_W'(DET_MAX);
      prefix <= '0;
    end else begin
      case (state)
        WALK_IDLE: begin
          if (walk_start) begin
            state <= WALK_RUN;
            above <= '0;
            digit <= '1;
          end
        end
        WALK_RUN: begin
          if (reach >= (DET_CNT_W + 1)'(need)) begin
            state  <= WALK_DONE;
            need   <= need - NEED_W'(above);
            prefix <= prefix | place;
          end else begin
            above <= reach[DET_CNT_W-1:0];
            digit <= digit - 1'b1;
          end
        end
        default: begin
          state <= WALK_IDLE;
        end
      endcase
    end
  end

  assign walk_done = (state == WALK_DONE);
  assign threshold = prefix;

endmodule
