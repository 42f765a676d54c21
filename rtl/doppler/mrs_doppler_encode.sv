// Doppler BFP encoding: staging reads, block encoder and block writes

module mrs_doppler_encode
  import mrs_pkg::*;
  import mrs_doppler_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Frame
  input logic                    clear,
  input logic                    run,
  input logic [ BLOCK_CNT_W-1:0] blocks,
  input logic [      PAIR_W-1:0] pairs,
  input logic [GROUP_SLOT_W-1:0] last_slot,

  // Staging buffers, one group of sixteen receivers of a slot and bin each
  input  logic                        group_ready,
  output logic                        group_take,
  output logic                        group_release,
  output logic                        stage_rd_en,
  output logic                        stage_rd_buffer,
  output logic                        stage_rd_beat,
  output logic        [DOPPLER_W-1:0] stage_rd_doppler,
  input  mrs_cplx16_t                 stage_rd_data   [ENC_LANES],

  // Block regions
  input  logic [REGIONS-1:0] region_free,
  output logic [REGIONS-1:0] region_busy,

  // Block writes; bin_done follows the last block of a bin of the pass
  output logic                           block_wr_en,
  output logic           [ REGION_W-1:0] block_wr_region,
  output logic           [DOPPLER_W-1:0] block_wr_doppler,
  output mrs_bfp_block_t                 block_wr_data,
  output logic                           bin_done,

  // Beats for the NCI power, taken as the encoder takes them
  output logic                        beat_valid,
  output mrs_cplx16_t                 beat_data      [OUT_BANKS],
  output logic        [  RANGE_W-1:0] beat_range,
  output logic        [DOPPLER_W-1:0] beat_doppler,
  output logic                        beat_cell_last,
  output logic                        beat_first_pair,
  output logic                        beat_last_pair
);

  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam logic [STAGE_COUNT_W-1:0] COUNT_LAST = '1;
  localparam logic [DOPPLER_W-1:0] DOPPLER_LAST = '1;

  typedef struct packed {
    logic [REGION_W-1:0]  region;
    logic [DOPPLER_W-1:0] doppler;
    logic                 bin_done;
  } tag_t;

  typedef struct packed {
    tag_t               tag;
    logic [RANGE_W-1:0] range;
    logic               beat;
    logic               first_slot;
    logic               last_slot;
  } meta_t;

  typedef struct packed {
    meta_t                       meta;
    mrs_cplx16_t [ENC_LANES-1:0] samples;
  } entry_t;

  logic           [       BLOCK_W-1:0] block;
  logic           [        PAIR_W-1:0] pair;
  logic                                unused_half;
  logic                                finished;
  logic                                last_group;
  logic           [  GROUP_SLOT_W-1:0] pass_last_slot;
  logic           [  GROUP_SLOT_W-1:0] slot;
  logic                                bin;
  logic           [      REGION_W-1:0] base;
  logic           [      REGION_W-1:0] region;
  logic                                active;
  logic                                buffer;
  logic           [ STAGE_COUNT_W-1:0] count;
  logic                                room;
  logic                                issue;
  logic                                issue_q;
  logic                                group_end;
  logic                                pass_advance;
  meta_t                               meta_q;
  entry_t                              fifo_in;
  logic                                fifo_ready;
  logic                                fifo_valid;
  logic           [$bits(entry_t)-1:0] fifo_bits;
  entry_t                              fifo_head;
  logic           [    FIFO_CNT_W-1:0] fifo_count;
  logic                                pop;
  logic                                enc_ready;
  logic                                enc_valid;
  mrs_bfp_block_t                      enc_block;
  logic           [  $bits(tag_t)-1:0] enc_tag_bits;
  tag_t                                enc_tag;
  logic                                unused_fifo;
  logic           [   2**REGION_W-1:0] region_held;

  mrs_doppler_pass_cnt u_pass (
    .clk     (clk),
    .rst_n   (rst_n),
    .clear   (clear),
    .advance (pass_advance),
    .blocks  (blocks),
    .pairs   (pairs),
    .block   (block),
    .pair    (pair),
    .half    (unused_half),
    .finished(finished)
  );

  assign last_group     = (pair == pairs - PAIR_W'(1));
  assign pass_last_slot = last_group ? last_slot : GROUP_SLOT_W'(BFP_GROUP_SLOTS - 1);
  assign region         = region_of(base, {slot, bin});

  // Encode a written group once its region has been drained. The index is widened to
  // every value of its width, because a read past the last region is undefined.
  assign region_held    = (2 ** REGION_W)'(region_busy);
  assign group_take     = !active && run && !finished && group_ready && !region_held[region];
  assign issue          = active && room;
  assign group_end      = issue && (count == COUNT_LAST);
  assign pass_advance   = group_end && (slot == pass_last_slot) && bin;
  assign group_release  = group_end;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active <= 1'b0;
      count  <= '0;
      buffer <= 1'b0;
    end else if (group_take) begin
      active <= 1'b1;
      count  <= '0;
    end else if (issue) begin
      count <= count + 1'b1;
      if (count == COUNT_LAST) begin
        active <= 1'b0;
        buffer <= !buffer;
      end
    end
  end

  // Slots of the group, each with both bins; the regions of a pass follow its base
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      slot <= '0;
      bin  <= 1'b0;
      base <= '0;
    end else if (group_end) begin
      if (pass_advance) begin
        slot <= '0;
        bin  <= 1'b0;
        base <= next_base(base);
      end else begin
        {slot, bin} <= {slot, bin} + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      region_busy <= '0;
    end else begin
      region_busy <= (region_busy & ~region_free) | (group_take ? (REGIONS'(1) << region) : '0);
    end
  end

  // Read eight receivers of a Doppler bin per cycle, while the queue has room for
  // the word in flight
  assign room = (FIFO_CNT_W + 1)'(fifo_count) + (FIFO_CNT_W + 1)'(issue_q)
              < (FIFO_CNT_W + 1)'(FIFO_DEPTH) + (FIFO_CNT_W + 1)'(pop);

  assign stage_rd_en = issue;
  assign stage_rd_buffer = buffer;
  assign stage_rd_beat = count[0];
  assign stage_rd_doppler = count[STAGE_COUNT_W-1:1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
    end else begin
      issue_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      meta_q.tag.region <= region;
      meta_q.tag.doppler <= count[STAGE_COUNT_W-1:1];
      meta_q.tag.bin_done <= (slot == pass_last_slot) && (count[STAGE_COUNT_W-1:1] == DOPPLER_LAST);
      meta_q.range <= {block, bin};
      meta_q.beat <= count[0];
      meta_q.first_slot <= (pair == '0) && (slot == '0);
      meta_q.last_slot <= last_group && (slot == last_slot);
    end
  end

  always_comb begin
    fifo_in.meta = meta_q;
    for (int lane = 0; lane < ENC_LANES; lane++) begin
      fifo_in.samples[lane] = stage_rd_data[lane];
    end
  end

  mrs_fifo #(
    .WIDTH($bits(entry_t)),
    .DEPTH(FIFO_DEPTH)
  ) u_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (issue_q),
    .in_ready (fifo_ready),
    .in_data  (fifo_in),
    .out_valid(fifo_valid),
    .out_ready(enc_ready),
    .out_data (fifo_bits),
    .count    (fifo_count)
  );

  assign fifo_head   = entry_t'(fifo_bits);
  assign pop         = fifo_valid && enc_ready;

  // Ready watched by the checker only
  assign unused_fifo = fifo_ready;

  mrs_bfp_enc #(
    .LANES(ENC_LANES),
    .TAG_W($bits(tag_t))
  ) u_enc (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (fifo_valid),
    .in_ready (enc_ready),
    .in_sample(fifo_head.samples),
    .in_tag   (fifo_head.meta.tag),
    .out_valid(enc_valid),
    .out_ready(1'b1),
    .out_block(enc_block),
    .out_tag  (enc_tag_bits)
  );

  assign enc_tag         = tag_t'(enc_tag_bits);

  // Sum the power of the 16-bit outputs as the encoder takes them
  assign beat_valid      = pop;
  assign beat_range      = fifo_head.meta.range;
  assign beat_doppler    = fifo_head.meta.tag.doppler;
  assign beat_cell_last  = fifo_head.meta.beat;
  assign beat_first_pair = fifo_head.meta.first_slot;
  assign beat_last_pair  = fifo_head.meta.last_slot;

  always_comb begin
    for (int lane = 0; lane < ENC_LANES; lane++) begin
      beat_data[lane] = fifo_head.samples[lane];
    end
  end

  // Write each block one cycle after the encoder, so that the drain sees the row
  // in use before it reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_wr_en <= 1'b0;
      bin_done    <= 1'b0;
    end else begin
      block_wr_en <= enc_valid;
      bin_done    <= enc_valid && enc_tag.bin_done;
    end
  end

  always_ff @(posedge clk) begin
    if (enc_valid) begin
      block_wr_region  <= enc_tag.region;
      block_wr_doppler <= enc_tag.doppler;
      block_wr_data    <= enc_block;
    end
  end

endmodule
