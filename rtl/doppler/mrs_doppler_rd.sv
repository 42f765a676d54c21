// Doppler tile reader

module mrs_doppler_rd
  import mrs_pkg::*;
  import mrs_doppler_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Frame; a pass takes a slot pair, or a group of two pairs in the BFP format
  input logic                   clear,
  input logic                   run,
  input logic                   bfp,
  input logic                   slot,
  input logic [BLOCK_CNT_W-1:0] blocks,
  input logic [     PAIR_W-1:0] pairs,
  input logic                   odd_tx,

  // Tile slots
  input  logic                   defer,
  input  logic [TILE_SLOT_W-1:0] tile_space,
  output logic [            1:0] reserve,
  output logic [            1:0] loaded,
  output logic [ TILE_SLOTS-1:0] tile_zero,

  // Memory
  mrs_rd_if.client tile_rd,

  // Tile buffer writes
  output logic                  wr_valid,
  output logic [ TILE_ID_W-1:0] wr_slot,
  output logic [    LOOP_W-1:0] wr_loop,
  output logic [           1:0] wr_group,
  output logic [AXI_DATA_W-1:0] wr_data,

  output logic read_error,
  output logic format_error
);

  localparam int unsigned BEAT_W = $clog2(TILE_BEATS);
  localparam int unsigned EXPECT_DEPTH = 4;
  localparam int unsigned EXPECT_CNT_W = $clog2(EXPECT_DEPTH + 1);

  typedef struct packed {
    logic [TILE_ID_W-1:0] slot;
    logic                 both;
  } expect_t;

  typedef struct packed {
    logic                 last;
    logic [TILE_ID_W-1:0] slot;
    logic                 both;
    logic                 error;
  } check_t;

  logic           [        BLOCK_W-1:0] block;
  logic           [         PAIR_W-1:0] pair;
  logic                                 half;
  logic                                 last_pair;
  logic                                 finished;
  logic                                 req_sel;
  logic                                 req_open;
  logic                                 req_stalled;
  logic           [      TILE_ID_W-1:0] next_slot;
  logic           [      TILE_ID_W-1:0] upper_slot;
  logic                                 has_upper;
  logic           [                1:0] need;
  logic                                 req_fire;
  logic                                 advance;
  logic                                 expect_room;
  logic                                 expect_valid;
  logic                                 expect_pop;
  expect_t                              expect_in;
  logic           [$bits(expect_t)-1:0] expect_bits;
  expect_t                              expect_head;
  logic           [   EXPECT_CNT_W-1:0] expect_count;
  logic           [         BEAT_W-1:0] beat;
  logic                                 beat_error;
  logic                                 unused_expect;
  mrs_bfp_block_t                       beat_block;
  mrs_bfp_quad_t  [     TILE_QUADS-1:0] beat_quads;
  mrs_bfp_block_t                       check_block;
  check_t                               check_in;
  logic                                 check_ready;
  logic                                 check_valid;
  logic                                 check_format;
  logic           [ $bits(check_t)-1:0] check_bits;
  check_t                               check_out;
  mrs_cplx16_t    [           N_RX-1:0] check_sample;
  logic                                 check_bad;
  logic                                 check_error_seen;
  logic                                 check_format_seen;
  logic                                 tile_done;
  logic                                 tile_both;
  logic                                 unused_check;
  logic                                 unused_reserved;

  mrs_doppler_pass_cnt u_pass (
    .clk     (clk),
    .rst_n   (rst_n),
    .clear   (clear),
    .advance (advance),
    .blocks  (blocks),
    .pairs   (pairs),
    .block   (block),
    .pair    (pair),
    .half    (half),
    .finished(finished)
  );

  assign last_pair = (pair == pairs - PAIR_W'(1));

  // Request each tile once its buffer slot is free. Without an upper slot the lower
  // request also takes the slot of the missing tile, which the feed reads as zero.
  assign has_upper = !(last_pair && odd_tx);
  assign need = has_upper ? 2'd1 : 2'd2;

  assign req_open = run && !finished && expect_room && (tile_space >= TILE_SLOT_W'(need));
  assign tile_rd.req_valid = req_open && (!defer || req_stalled);
  assign tile_rd.req.slot = slot;
  assign tile_rd.req.block = block;
  assign tile_rd.req.tx = TX_W'({pair, req_sel});
  assign tile_rd.req.loop = '0;
  assign tile_rd.req.range = '0;
  assign tile_rd.req.doppler = '0;
  assign tile_rd.req.group = '0;
  assign tile_rd.req.entry = '0;
  assign tile_rd.req.tag = 4'({half, next_slot});

  assign req_fire = tile_rd.req_valid && tile_rd.req_ready;
  assign advance = req_fire && (req_sel || !has_upper);
  assign reserve = req_fire ? need : 2'd0;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      req_sel <= 1'b0;
    end else if (req_fire) begin
      req_sel <= !req_sel && has_upper;
    end
  end

  // Keep a request up once shown, even when a deferral arrives
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      req_stalled <= 1'b0;
    end else begin
      req_stalled <= tile_rd.req_valid && !tile_rd.req_ready;
    end
  end

  // Slots are used in a fixed rotation that the feed follows
  assign upper_slot = (next_slot == TILE_ID_W'(TILE_SLOTS - 1)) ? '0 : next_slot + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      next_slot <= '0;
    end else if (req_fire) begin
      if (has_upper) begin
        next_slot <= upper_slot;
      end else begin
        next_slot <= (upper_slot == TILE_ID_W'(TILE_SLOTS - 1)) ? '0 : upper_slot + 1'b1;
      end
    end
  end

  // Tiles in flight, in request order
  assign expect_in.slot = next_slot;
  assign expect_in.both = !has_upper;

  mrs_fifo #(
    .WIDTH($bits(expect_t)),
    .DEPTH(EXPECT_DEPTH)
  ) u_expect (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (req_fire),
    .in_ready (expect_room),
    .in_data  (expect_in),
    .out_valid(expect_valid),
    .out_ready(expect_pop),
    .out_data (expect_bits),
    .count    (expect_count)
  );

  assign expect_head = expect_t'(expect_bits);

  // Fill level watched by the checker only
  assign unused_expect = ^expect_count;
  assign expect_pop = tile_rd.data_valid && tile_rd.data_last && expect_valid;

  // Count beats of the tile at the head
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat       <= '0;
      beat_error <= 1'b0;
    end else if (tile_rd.data_valid) begin
      beat       <= tile_rd.data_last ? '0 : beat + 1'b1;
      beat_error <= tile_rd.data_last ? 1'b0 : beat_error | tile_rd.data_error;
    end
  end

  // Check the scale of every BFP beat with the shared decoder. Only its format flag
  // is used, so the mantissas are left out and synthesis drops the sample logic.
  assign beat_block     = mrs_bfp_block_t'(tile_rd.data);
  assign check_block    = '{mant: '0, reserved: '0, frac: beat_block.frac, exp: beat_block.exp};
  assign check_in.last  = tile_rd.data_last;
  assign check_in.slot  = expect_head.slot;
  assign check_in.both  = expect_head.both;
  assign check_in.error = tile_rd.data_error;

  mrs_bfp_dec #(
    .TAG_W($bits(check_t))
  ) u_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (tile_rd.data_valid && bfp),
    .in_ready        (check_ready),
    .in_block        (check_block),
    .in_tag          (check_in),
    .out_valid       (check_valid),
    .out_ready       (1'b1),
    .out_sample      (check_sample),
    .out_format_error(check_format),
    .out_tag         (check_bits)
  );

  assign check_out    = check_t'(check_bits);

  // Reserved bits are ignored on read
  assign unused_reserved = ^beat_block.reserved;

  // Ready and samples watched by the checker only
  assign unused_check = check_ready ^ (^check_sample);

  // A beat answered with an error is not checked for its format
  assign check_bad    = check_valid && (check_out.error || check_format);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_error_seen  <= 1'b0;
      check_format_seen <= 1'b0;
    end else if (check_valid) begin
      check_error_seen <= !check_out.last && (check_error_seen || check_bad);
      check_format_seen <= !check_out.last
                         && (check_format_seen || (check_format && !check_out.error));
    end
  end

  // A tile is loaded after its last beat, or in the BFP format after that beat's check
  assign tile_done = bfp ? (check_valid && check_out.last) : expect_pop;
  assign tile_both = bfp ? check_out.both : expect_head.both;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_valid     <= 1'b0;
      loaded       <= 2'd0;
      read_error   <= 1'b0;
      format_error <= 1'b0;
    end else begin
      wr_valid <= tile_rd.data_valid;
      loaded   <= !tile_done ? 2'd0 : (tile_both ? 2'd2 : 2'd1);
      if (bfp) begin
        read_error   <= tile_done && (check_error_seen || check_bad);
        format_error <= tile_done && (check_format_seen || (check_format && !check_out.error));
      end else begin
        read_error   <= expect_pop && (beat_error || tile_rd.data_error);
        format_error <= 1'b0;
      end
    end
  end

  // Write each beat one cycle later; a BFP block is split into four words of four
  // receivers, each with the block's scale
  always_comb begin
    for (int quad = 0; quad < TILE_QUADS; quad++) begin
      beat_quads[quad].spare = 1'b0;
      beat_quads[quad].frac  = beat_block.frac;
      beat_quads[quad].exp   = beat_block.exp;
      beat_quads[quad].mant  = beat_block.mant[quad*QUAD_RX+:QUAD_RX];
    end
  end

  always_ff @(posedge clk) begin
    wr_slot  <= expect_head.slot;
    wr_loop  <= beat[BEAT_W-1:2];
    wr_group <= beat[1:0];
    wr_data  <= bfp ? AXI_DATA_W'(beat_quads) : tile_rd.data;
  end

  // Tiles used as zero: a read error, a format error or the missing slot of an odd count
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tile_zero <= '0;
    end else begin
      if (req_fire) begin
        tile_zero[next_slot] <= 1'b0;
        if (!has_upper) begin
          tile_zero[upper_slot] <= 1'b1;
        end
      end
      if (!bfp && tile_rd.data_valid && tile_rd.data_error) begin
        tile_zero[expect_head.slot] <= 1'b1;
      end
      if (check_bad) begin
        tile_zero[check_out.slot] <= 1'b1;
      end
    end
  end

endmodule
