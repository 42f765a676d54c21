// Range FFT BFP unit packer

module mrs_range_fft_pack
  import mrs_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Chirp buffer reads; their data follows one cycle later
  input  logic issue,
  input  logic issue_first,
  output logic issue_room,
  output logic busy,

  // Receiver x of bins 2b and 2b + 1
  input logic                      in_valid,
  input mrs_cplx16_t               in_even,
  input mrs_cplx16_t               in_odd,
  input logic                      in_slot,
  input logic        [BLOCK_W-1:0] in_block,
  input logic        [   TX_W-1:0] in_pair,
  input logic        [ LOOP_W-1:0] in_loop,
  input logic                      in_hold,
  input logic                      in_alone,

  // Beats and requests into the shared write queues
  input  logic                       beat_room,
  input  logic                       unit_room,
  output logic                       beat_push,
  output logic      [AXI_DATA_W-1:0] beat_data,
  output logic                       beat_last,
  output logic                       unit_push,
  output mrs_mreq_t                  unit_req
);

  localparam int unsigned SKID_DEPTH = 4;
  localparam int unsigned SKID_CNT_W = $clog2(SKID_DEPTH + 1);
  localparam int unsigned ROOM_W = SKID_CNT_W + 1;
  localparam int unsigned OPEN_W = 4;
  localparam int unsigned BLOCK_BITS = $bits(mrs_bfp_block_t);
  localparam int unsigned BEAT_W = $clog2(RC_UNIT_BEATS);

  typedef struct packed {
    logic               hold;
    logic               alone;
    logic               slot;
    logic [BLOCK_W-1:0] block;
    logic [TX_W-1:0]    pair;
    logic [LOOP_W-1:0]  loop;
  } tag_t;

  typedef struct packed {
    tag_t        tag;
    mrs_cplx16_t odd;
    mrs_cplx16_t even;
  } entry_t;

  // Skid queue
  entry_t                              in_entry;
  entry_t                              head;
  logic           [$bits(entry_t)-1:0] head_bits;
  logic                                head_valid;
  logic                                head_pop;
  logic                                skid_in_ready;
  logic           [    SKID_CNT_W-1:0] skid_count;

  // Encoders, even and odd bin
  logic           [               1:0] enc_in_valid;
  logic           [               1:0] enc_in_ready;
  logic           [               1:0] enc_out_valid;
  logic           [               1:0] enc_out_ready;
  mrs_bfp_block_t                      enc_block     [2];
  tag_t                                enc_tag;
  logic                                enc_parity;

  // Assembler
  logic                                both_valid;
  logic                                hold_take;
  logic                                fetch;
  logic                                fetched;
  logic                                unit_ready;
  logic                                unit_done;
  logic                                out_take;
  logic           [        BEAT_W-1:0] beat;
  logic           [  2*BLOCK_BITS-1:0] stored;
  logic           [        OPEN_W-1:0] open_blocks;
  logic                                unused_status;

  // Queue a receiver of the bin pair with its unit fields
  always_comb begin
    in_entry           = '0;
    in_entry.even      = in_even;
    in_entry.odd       = in_odd;
    in_entry.tag.hold  = in_hold;
    in_entry.tag.alone = in_alone;
    in_entry.tag.slot  = in_slot;
    in_entry.tag.block = in_block;
    in_entry.tag.pair  = in_pair;
    in_entry.tag.loop  = in_loop;
  end

  mrs_fifo #(
    .WIDTH($bits(entry_t)),
    .DEPTH(SKID_DEPTH)
  ) u_skid_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (skid_in_ready),
    .in_data  (in_entry),
    .out_valid(head_valid),
    .out_ready(head_pop),
    .out_data (head_bits),
    .count    (skid_count)
  );

  assign head            = entry_t'(head_bits);
  assign unused_status   = ^{skid_in_ready, enc_parity};

  // Allow a read only with room for its data, counting the read in flight
  assign issue_room      = (ROOM_W'(skid_count) + ROOM_W'(in_valid)) < ROOM_W'(SKID_DEPTH);

  // Feed both encoders in lock step
  assign enc_in_valid[0] = head_valid && enc_in_ready[1];
  assign enc_in_valid[1] = head_valid && enc_in_ready[0];
  assign head_pop        = head_valid && enc_in_ready[0] && enc_in_ready[1];

  mrs_bfp_enc #(
    .LANES(1),
    .TAG_W($bits(tag_t))
  ) u_enc_even (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (enc_in_valid[0]),
    .in_ready (enc_in_ready[0]),
    .in_sample(head.even),
    .in_tag   (head.tag),
    .out_valid(enc_out_valid[0]),
    .out_ready(enc_out_ready[0]),
    .out_block(enc_block[0]),
    .out_tag  (enc_tag)
  );

  mrs_bfp_enc #(
    .LANES(1),
    .TAG_W(1)
  ) u_enc_odd (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (enc_in_valid[1]),
    .in_ready (enc_in_ready[1]),
    .in_sample(head.odd),
    .in_tag   (head.tag.block[0]),
    .out_valid(enc_out_valid[1]),
    .out_ready(enc_out_ready[1]),
    .out_block(enc_block[1]),
    .out_tag  (enc_parity)
  );

  // Keep the blocks of a first slot, or fetch them for the second. Every access
  // to the store happens here in block order, so a unit always reads its first
  // slot before the next chirp can overwrite it.
  assign both_valid = enc_out_valid[0] && enc_out_valid[1];
  assign hold_take  = both_valid && enc_tag.hold;
  assign fetch      = both_valid && !enc_tag.hold && !enc_tag.alone && !fetched;
  assign unit_ready = both_valid && !enc_tag.hold && (fetched || enc_tag.alone);

  // The store keeps its last read word until the next read, so the stored
  // blocks stay on its output while beats 0 and 1 wait for room
  mrs_ram_1r1w #(
    .DEPTH(N_BLOCK_MAX),
    .WIDTH(2 * BLOCK_BITS)
  ) u_store (
    .clk  (clk),
    .we   (hold_take),
    .waddr(enc_tag.block),
    .wdata({enc_block[1], enc_block[0]}),
    .re   (fetch),
    .raddr(enc_tag.block),
    .rdata(stored)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetched <= 1'b0;
    end else if (fetch) begin
      fetched <= 1'b1;
    end else if (unit_done) begin
      fetched <= 1'b0;
    end
  end

  // Send the four beats of a unit; the encoder outputs wait until the last one
  assign beat_last = (beat == BEAT_W'(RC_UNIT_BEATS - 1));
  assign beat_push = unit_ready && beat_room && ((beat != '0) || unit_room);
  assign unit_push = beat_push && (beat == '0);
  assign unit_done = beat_push && beat_last;
  assign out_take = hold_take || unit_done;
  assign enc_out_ready = {2{out_take}};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= '0;
    end else if (beat_push) begin
      beat <= beat + 1'b1;
    end
  end

  always_comb begin
    unique case (beat)
      2'd0: beat_data = enc_tag.alone ? enc_block[0] : stored[BLOCK_BITS-1:0];
      2'd1: beat_data = enc_tag.alone ? enc_block[1] : stored[2*BLOCK_BITS-1:BLOCK_BITS];
      2'd2: beat_data = enc_tag.alone ? '0 : enc_block[0];
      default: beat_data = enc_tag.alone ? '0 : enc_block[1];
    endcase
  end

  always_comb begin
    unit_req       = '0;
    unit_req.slot  = enc_tag.slot;
    unit_req.block = enc_tag.block;
    unit_req.tx    = enc_tag.pair;
    unit_req.loop  = enc_tag.loop;
  end

  // Count bin pairs from their first read until they are stored or written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_blocks <= '0;
    end else begin
      open_blocks <= open_blocks + OPEN_W'(issue && issue_first) - OPEN_W'(out_take);
    end
  end

  assign busy = (open_blocks != '0);

endmodule
