// Doppler cube writer

module mrs_doppler_drain
  import mrs_pkg::*;
  import mrs_doppler_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Frame
  input logic                    clear,
  input logic                    run,
  input logic                    bfp,
  input logic                    slot,
  input logic [ BLOCK_CNT_W-1:0] blocks,
  input logic [      PAIR_W-1:0] pairs,
  input logic [GROUP_SLOT_W-1:0] last_slot,

  // Buffer halves, or in the BFP format the encoded bins of a pass
  input  logic pass_ready,
  output logic pass_start,
  output logic pass_done,
  output logic finished,
  output logic idle,

  // Block regions (BFP format)
  output logic                           block_rd_en,
  output logic           [ REGION_W-1:0] block_rd_region,
  output logic           [DOPPLER_W-1:0] block_rd_doppler,
  input  mrs_bfp_block_t                 block_rd_data,
  input  logic                           block_wr_en,
  input  logic           [ REGION_W-2:0] block_wr_row,
  output logic           [  REGIONS-1:0] region_free,

  // Output buffer reads
  output logic                     rd_en,
  output logic                     rd_half,
  output logic        [CELL_W-1:0] rd_cell,
  output logic        [       1:0] rd_group,
  input  mrs_cplx16_t              rd_data [OUT_BANKS],

  // Beats for the NCI power
  output logic                        beat_valid,
  output mrs_cplx16_t                 beat_data      [OUT_BANKS],
  output logic        [  RANGE_W-1:0] beat_range,
  output logic        [DOPPLER_W-1:0] beat_doppler,
  output logic                        beat_cell_last,
  output logic                        beat_first_pair,
  output logic                        beat_last_pair,

  // Memory
         mrs_wr_if.client dc_wr,
  output logic            write_error
);

  localparam int unsigned DATA_DEPTH = 4;
  localparam int unsigned DATA_CNT_W = $clog2(DATA_DEPTH + 1);
  localparam int unsigned REQ_DEPTH = 4;
  localparam int unsigned REQ_CNT_W = $clog2(REQ_DEPTH + 1);
  localparam int unsigned OUTSTANDING_MAX = 64;
  localparam int unsigned OUTSTANDING_W = $clog2(OUTSTANDING_MAX + 1);
  localparam logic [DRAIN_W-1:0] COUNT_LAST = '1;
  localparam logic [DRAIN_W-2:0] BIN_LAST = '1;

  typedef struct packed {
    logic [RANGE_W-1:0]   range;
    logic [DOPPLER_W-1:0] doppler;
    logic [2:0]           group;
  } unit_t;

  typedef struct packed {
    logic                  last;
    logic [AXI_DATA_W-1:0] data;
  } beat_t;

  logic  [      BLOCK_W-1:0] block;
  logic  [       PAIR_W-1:0] pair;
  logic                      half;
  logic                      first_pair;
  logic                      last_pair;
  logic                      active;
  logic  [      DRAIN_W-1:0] count;
  logic                      issue;
  logic                      issue_q;
  logic                      data_room;
  logic                      req_room;
  logic                      req_push;
  logic                      req_valid;
  logic  [$bits(unit_t)-1:0] req_bits;
  unit_t                     req_in;
  unit_t                     req_head;
  logic  [    REQ_CNT_W-1:0] req_count;
  logic                      data_valid;
  logic  [$bits(beat_t)-1:0] data_bits;
  beat_t                     data_in;
  beat_t                     data_head;
  logic  [   DATA_CNT_W-1:0] data_count;
  logic                      data_push_ready;
  logic                      unused_req;
  logic  [OUTSTANDING_W-1:0] outstanding;
  logic                      req_fire;
  logic  [      RANGE_W-1:0] range_q;
  logic  [    DOPPLER_W-1:0] doppler_q;
  logic  [              1:0] group_q;
  logic                      first_pair_q;
  logic                      last_pair_q;
  logic                      bin;
  logic  [     REGION_W-1:0] base;
  logic  [ GROUP_SLOT_W-1:0] pass_last_slot;
  logic  [ GROUP_SLOT_W-1:0] beat_slot;
  logic                      block_needed;
  logic                      row_busy;
  logic                      count_end;
  logic                      advance;
  logic                      zero_q;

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

  assign first_pair = (pair == '0);
  assign last_pair = (pair == pairs - PAIR_W'(1));

  // Drain a written half cell by cell, four beats per cell. In the BFP format a drain
  // pass is one bin of a pass, and beat j of a cell is the block of slot j of the
  // group, or a zero block for a slot at or past N_tx.
  assign pass_last_slot = last_pair ? last_slot : GROUP_SLOT_W'(BFP_GROUP_SLOTS - 1);
  assign beat_slot = count[GROUP_SLOT_W-1:0];
  assign block_needed = bfp && (beat_slot <= pass_last_slot);
  assign block_rd_region = region_of(base, {beat_slot, bin});
  assign block_rd_doppler = count[DOPPLER_W+1:2];

  // Leave a block row to the encoder in a cycle that it writes there
  assign row_busy = block_needed && block_wr_en && (block_wr_row == block_rd_region[REGION_W-1:1]);

  assign pass_start = !active && run && !finished && pass_ready;
  assign data_room = data_push_ready && !(issue_q && (data_count == DATA_CNT_W'(DATA_DEPTH - 1)));
  assign issue = active && data_room && ((rd_group != '0) || req_room) && !row_busy;
  assign count_end = bfp ? (count[DRAIN_W-2:0] == BIN_LAST) : (count == COUNT_LAST);
  assign advance = issue && count_end && (!bfp || bin);
  assign pass_done = issue && count_end;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active <= 1'b0;
      count  <= '0;
    end else if (pass_start) begin
      active <= 1'b1;
      count  <= '0;
    end else if (issue) begin
      count <= count + 1'b1;
      if (count_end) begin
        active <= 1'b0;
      end
    end
  end

  // Bin and region base of the BFP pass
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      bin  <= 1'b0;
      base <= '0;
    end else if (bfp && pass_done) begin
      bin <= !bin;
      if (bin) begin
        base <= next_base(base);
      end
    end
  end

  // Free the regions of a bin once its last block has been read
  always_comb begin
    region_free = '0;
    if (bfp && pass_done) begin
      for (int position = 0; position < BFP_GROUP_SLOTS; position++) begin
        if (GROUP_SLOT_W'(position) <= pass_last_slot) begin
          region_free[region_of(base, {GROUP_SLOT_W'(position), bin})] = 1'b1;
        end
      end
    end
  end

  assign rd_en          = issue && !bfp;
  assign rd_half        = half;
  assign rd_cell        = count[DRAIN_W-1:2];
  assign rd_group       = count[1:0];
  assign block_rd_en    = issue && block_needed;

  // One write request per cell
  assign req_push       = issue && (rd_group == '0);
  assign req_in.range   = {block, bfp ? bin : rd_cell[CELL_W-1]};
  assign req_in.doppler = rd_cell[DOPPLER_W-1:0];
  assign req_in.group   = pair;

  mrs_fifo #(
    .WIDTH($bits(unit_t)),
    .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (req_push),
    .in_ready (req_room),
    .in_data  (req_in),
    .out_valid(req_valid),
    .out_ready(req_fire),
    .out_data (req_bits),
    .count    (req_count)
  );

  assign req_head          = unit_t'(req_bits);

  // Fill level watched by the checker only
  assign unused_req        = ^req_count;

  assign dc_wr.req_valid   = req_valid && (outstanding < OUTSTANDING_W'(OUTSTANDING_MAX));
  assign dc_wr.req.slot    = slot;
  assign dc_wr.req.block   = '0;
  assign dc_wr.req.tx      = '0;
  assign dc_wr.req.loop    = '0;
  assign dc_wr.req.range   = req_head.range;
  assign dc_wr.req.doppler = req_head.doppler;
  assign dc_wr.req.group   = req_head.group;
  assign dc_wr.req.entry   = '0;
  assign dc_wr.req.tag     = '0;
  assign req_fire          = dc_wr.req_valid && dc_wr.req_ready;

  // Beats one cycle after the read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
    end else begin
      issue_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      zero_q       <= !block_needed;
      range_q      <= {block, rd_cell[CELL_W-1]};
      doppler_q    <= rd_cell[DOPPLER_W-1:0];
      group_q      <= rd_group;
      first_pair_q <= first_pair;
      last_pair_q  <= last_pair;
    end
  end

  always_comb begin
    data_in.last = (group_q == 2'd3);
    if (!bfp) begin
      for (int channel = 0; channel < OUT_BANKS; channel++) begin
        data_in.data[channel*$bits(mrs_cplx16_t)+:$bits(mrs_cplx16_t)] = rd_data[channel];
      end
    end else if (zero_q) begin
      data_in.data = '0;
    end else begin
      data_in.data = block_rd_data;
    end
  end

  mrs_fifo #(
    .WIDTH($bits(beat_t)),
    .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (issue_q),
    .in_ready (data_push_ready),
    .in_data  (data_in),
    .out_valid(data_valid),
    .out_ready(dc_wr.data_ready),
    .out_data (data_bits),
    .count    (data_count)
  );

  assign data_head        = beat_t'(data_bits);
  assign dc_wr.data_valid = data_valid;
  assign dc_wr.data       = data_head.data;
  assign dc_wr.data_last  = data_head.last;

  // The BFP format sums its power before the encoder
  assign beat_valid       = issue_q && !bfp;
  assign beat_data        = rd_data;
  assign beat_range       = range_q;
  assign beat_doppler     = doppler_q;
  assign beat_cell_last   = (group_q == 2'd3);
  assign beat_first_pair  = first_pair_q;
  assign beat_last_pair   = last_pair_q;

  // Responses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      write_error <= 1'b0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(req_fire) - OUTSTANDING_W'(dc_wr.rsp_valid);
      write_error <= dc_wr.rsp_valid && dc_wr.rsp_error;
    end
  end

  assign idle = !active && !issue_q && !data_valid && !req_valid && (outstanding == '0);

endmodule
