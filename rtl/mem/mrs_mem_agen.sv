// Request acceptance and burst address generation

module mrs_mem_agen
  import mrs_pkg::*;
  import mrs_mem_pkg::*;
#(
  parameter mrs_mem_client_e CLIENT = CLIENT_RC_WRITE
) (
  input logic           clk,
  input logic           rst_n,
        mrs_cfg_if.unit cfg,

  // Logical requests
  input  logic      req_valid,
  output logic      req_ready,
  input  mrs_mreq_t req,
  output logic      refused,

  // Burst plans in request order
  output logic          plan_valid,
  input  logic          plan_ready,
  output mrs_mem_plan_t plan
);

  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - BEAT_LSB;
  localparam int unsigned ENTRY_W = $bits(req.entry);
  localparam int unsigned PLAN_W = $bits(mrs_mem_plan_t);
  localparam int unsigned PLAN_DEPTH = 2;
  localparam int unsigned PLAN_CNT_W = $clog2(PLAN_DEPTH + 1);
  localparam int unsigned UNIT_SHIFT = $clog2(RC_UNIT_BEATS);
  localparam int unsigned TILE_SHIFT = $clog2(TILE_BEATS);
  localparam int unsigned THIRD_SHIFT = $clog2(SNAP_BEATS / 3);
  localparam int unsigned BFP_THIRD_SHIFT = $clog2(BFP_SNAP_BYTES / AXI_BEAT_BYTES / 3);
  localparam int unsigned GROUP_SHIFT = $clog2(BFP_GROUP_SLOTS);
  localparam int unsigned EXTENT_W = LOOP_W + 1;
  localparam int unsigned END_BEAT_W = TRANSFER_BEAT_W + 1;

  mrs_mreq_t     a_req;
  mrs_mem_plan_t c_plan;

  logic                         accept;
  logic                         owner_ok;
  logic [AXI_ADDR_W-1:BEAT_LSB] base_sel;
  logic                         bfp_sel;
  logic [         EXTENT_W-1:0] extent_sel;

  logic                         a_valid;
  logic                         a_ready;
  logic [AXI_ADDR_W-1:BEAT_LSB] a_base;
  logic                         a_refused;
  logic                         a_bfp;
  logic [         EXTENT_W-1:0] a_extent;
  logic                         refused_q;

  logic [    CUBE_OFFSET_W-1:0] offset;
  logic [  TRANSFER_BEAT_W-1:0] last_beat;
  logic                         b_valid;
  logic                         b_ready;
  logic [AXI_ADDR_W-1:BEAT_LSB] b_base;
  logic [    CUBE_OFFSET_W-1:0] b_offset;
  logic [  TRANSFER_BEAT_W-1:0] b_last_beat;
  logic [            TAG_W-1:0] b_tag;
  logic                         b_refused;

  logic                  plan_push;
  logic                  plan_space;
  logic [    PLAN_W-1:0] plan_bits;
  logic [PLAN_CNT_W-1:0] plan_count;
  logic                  unused_count;

  // Owner and base of the addressed buffer
  if (CLIENT == CLIENT_RC_WRITE || CLIENT == CLIENT_TILE_READ) begin : g_rc_owner
    localparam mrs_owner_e OWNER = (CLIENT == CLIENT_RC_WRITE) ? OWNER_INGEST : OWNER_DOPPLER;
    logic [AXI_ADDR_W-1:BASE_LSB] base;

    assign base     = req.slot ? cfg.ctx[1].rc_base1 : cfg.ctx[0].rc_base0;
    assign base_sel = {base, (BASE_LSB - BEAT_LSB)'(0)};
    assign bfp_sel  = req.slot ? cfg.ctx[1].cube_bfp : cfg.ctx[0].cube_bfp;
    assign owner_ok = (cfg.rc_owner[req.slot] == OWNER);
  end else if (CLIENT == CLIENT_DC_WRITE || CLIENT == CLIENT_SNAP_READ) begin : g_dc_owner
    localparam mrs_owner_e OWNER = (CLIENT == CLIENT_DC_WRITE) ? OWNER_DOPPLER : OWNER_ANGLE;
    logic [AXI_ADDR_W-1:BASE_LSB] base;

    assign base     = req.slot ? cfg.ctx[1].dc_base1 : cfg.ctx[0].dc_base0;
    assign base_sel = {base, (BASE_LSB - BEAT_LSB)'(0)};
    assign bfp_sel  = req.slot ? cfg.ctx[1].cube_bfp : cfg.ctx[0].cube_bfp;
    assign owner_ok = (cfg.dc_owner[req.slot] == OWNER);
  end else begin : g_ring_owner
    // Ring entries are one beat each, so the ring base is kept in beats
    assign base_sel = BEAT_ADDR_W'(cfg.ring_base);
    assign bfp_sel  = 1'b0;
    assign owner_ok = 1'b1;
  end

  // Loops of a tile or slots of a snapshot, from the same context
  if (CLIENT == CLIENT_TILE_READ) begin : g_loops
    assign extent_sel = req.slot ? cfg.ctx[1].n_loop : cfg.ctx[0].n_loop;
  end else if (CLIENT == CLIENT_SNAP_READ) begin : g_slots
    assign extent_sel = EXTENT_W'(req.slot ? cfg.ctx[1].n_tx : cfg.ctx[0].n_tx);
  end else begin : g_no_extent
    assign extent_sel = '0;
  end

  // Accept a request. The stages ignore the reset input, whose own branch wins.
  assign a_ready   = !a_valid || b_ready;
  assign req_ready = rst_n && a_ready;
  assign accept    = req_valid && a_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid   <= 1'b0;
      refused_q <= 1'b0;
    end else begin
      if (a_ready) begin
        a_valid <= req_valid;
      end
      refused_q <= accept && !owner_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      a_req     <= req;
      a_base    <= base_sel;
      a_refused <= !owner_ok;
      a_bfp     <= bfp_sel;
      a_extent  <= extent_sel;
    end
  end

  assign refused = refused_q;

  // Form the offset in beats and the last beat from the request fields
  if (CLIENT == CLIENT_RC_WRITE || CLIENT == CLIENT_TILE_READ) begin : g_rc_offset
    logic [TILE_INDEX_W-1:0] block_six;
    logic [TILE_INDEX_W-1:0] tile_first;
    logic [TILE_INDEX_W-1:0] tile;
    logic                    unused_fields;

    // Tile of the block and transmit slot (block * 12 + tx), or in BFP of the
    // block and slot pair (block * 6 + tx)
    assign block_six  = (TILE_INDEX_W'(a_req.block) << 2) + (TILE_INDEX_W'(a_req.block) << 1);
    assign tile_first = a_bfp ? block_six : block_six << 1;
    assign tile       = tile_first + TILE_INDEX_W'(a_req.tx);

    if (CLIENT == CLIENT_RC_WRITE) begin : g_unit
      assign offset        = {tile, a_req.loop, UNIT_SHIFT'(0)};
      assign last_beat     = TRANSFER_BEAT_W'(RC_UNIT_BEATS - 1);
      assign unused_fields = ^{a_req.slot, a_req.range, a_req.doppler, a_req.group, a_req.entry,
                               a_extent};
    end else begin : g_tile
      logic [         LOOP_W-1:0] last_loop;
      logic [TRANSFER_BEAT_W-1:0] bfp_last_beat;

      // A BFP tile holds loops 0 to N_l - 1 only
      assign offset        = {tile, TILE_SHIFT'(0)};
      assign last_loop     = LOOP_W'(a_extent - 1'b1);
      assign bfp_last_beat = {last_loop, {UNIT_SHIFT{1'b1}}};
      assign last_beat     = a_bfp ? bfp_last_beat : TRANSFER_BEAT_W'(TILE_BEATS - 1);
      assign unused_fields = ^{a_req.slot, a_req.loop, a_req.range, a_req.doppler, a_req.group,
                               a_req.entry};
    end
  end else if (CLIENT == CLIENT_DC_WRITE) begin : g_dc_offset
    localparam int unsigned UNIT_W = CELL_W + 3;
    logic [CELL_W-1:0] cell_index;
    logic [UNIT_W-1:0] cell_three;
    logic [UNIT_W-1:0] unit_first;
    logic [UNIT_W-1:0] unit_index;
    logic              unused_fields;

    // 128-byte unit of the cell and group: cell * 6 + group, or in BFP cell * 3 + group
    assign cell_index    = {a_req.range, a_req.doppler};
    assign cell_three    = (UNIT_W'(cell_index) << 1) + UNIT_W'(cell_index);
    assign unit_first    = a_bfp ? cell_three : cell_three << 1;
    assign unit_index    = unit_first + UNIT_W'(a_req.group);
    assign offset        = {unit_index, UNIT_SHIFT'(0)};
    assign last_beat     = TRANSFER_BEAT_W'(DC_UNIT_BEATS - 1);
    assign unused_fields = ^{a_req.slot, a_req.block, a_req.tx, a_req.loop, a_req.entry, a_extent};
  end else if (CLIENT == CLIENT_SNAP_READ) begin : g_snap_offset
    localparam int unsigned THIRDS_W = CELL_W + 2;
    localparam int unsigned GROUPS_W = TX_W - GROUP_SHIFT;
    logic [  CELL_W-1:0] cell_index;
    logic [THIRDS_W-1:0] thirds;
    logic [    TX_W-1:0] last_slot;
    logic [GROUPS_W-1:0] last_group;
    logic                unused_fields;

    // Thirds of a snapshot before the cell (cell * 3), of 8 beats, or of 4 in BFP
    assign cell_index = {a_req.range, a_req.doppler};
    assign thirds     = (THIRDS_W'(cell_index) << 1) + THIRDS_W'(cell_index);
    assign offset     = a_bfp ? {1'b0, thirds, BFP_THIRD_SHIFT'(0)} : {thirds, THIRD_SHIFT'(0)};

    // A BFP snapshot reads the groups of four slots that hold slots 0 to N_tx - 1
    assign last_slot     = TX_W'(a_extent - 1'b1);
    assign last_group    = last_slot[TX_W-1:GROUP_SHIFT];
    assign last_beat     = a_bfp ? TRANSFER_BEAT_W'({last_group, {UNIT_SHIFT{1'b1}}})
                                 : TRANSFER_BEAT_W'(SNAP_BEATS - 1);
    assign unused_fields = ^{a_req.slot, a_req.block, a_req.tx, a_req.loop, a_req.group,
                             a_req.entry, last_slot[GROUP_SHIFT-1:0]};
  end else begin : g_ring_offset
    logic [ENTRY_W-1:0] mask;
    logic               unused_fields;

    // Wrap the entry index to the ring size
    for (genvar i = 0; i < ENTRY_W; i++) begin : g_mask
      assign mask[i] = (int'(cfg.ring_size_log) > i);
    end

    assign offset        = CUBE_OFFSET_W'(a_req.entry & mask);
    assign last_beat     = '0;
    assign unused_fields = ^{a_req.slot, a_req.block, a_req.tx, a_req.loop, a_req.range,
                             a_req.doppler, a_req.group, a_bfp, a_extent};
  end

  // Register the offset and the last beat
  assign b_ready = !b_valid || plan_space;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else if (b_ready) begin
      b_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (b_ready && a_valid) begin
      b_base      <= a_base;
      b_offset    <= offset;
      b_last_beat <= last_beat;
      b_tag       <= a_req.tag;
      b_refused   <= a_refused;
    end
  end

  // Add the offset to the base and split at 4 KB
  assign c_plan.tag       = b_tag;
  assign c_plan.refused   = b_refused;
  assign c_plan.last_beat = b_last_beat;

  if (CLIENT == CLIENT_RING_WRITE) begin : g_ring_plan
    logic [PAGE_W-1:0] ring_page;
    logic [BEAT_W-1:0] ring_beat;

    // The ring base is aligned to the ring size, so OR forms the sum
    assign {ring_page, ring_beat} = b_base | BEAT_ADDR_W'(b_offset);
    assign c_plan.page            = ring_page;
    assign c_plan.next_page       = ring_page;
    assign c_plan.beat            = ring_beat;
    assign c_plan.len             = '0;
    assign c_plan.last_len        = '0;
    assign c_plan.last_burst      = '0;
  end else begin : g_cube_plan
    logic [    PAGE_W-1:0] base_page;
    logic [    PAGE_W-1:0] page_offset;
    logic [END_BEAT_W-1:0] end_beat;
    logic                  single;
    logic                  unused_base;

    // Both sums are one add deep, as the second only takes a carry in
    assign base_page        = b_base[AXI_ADDR_W-1:PAGE_LSB];
    assign page_offset      = PAGE_W'(b_offset[CUBE_OFFSET_W-1:BEAT_W]);
    assign c_plan.page      = base_page + page_offset;
    assign c_plan.next_page = base_page + page_offset + 1'b1;
    assign c_plan.beat      = b_offset[BEAT_W-1:0];
    assign unused_base      = ^b_base[PAGE_LSB-1:BEAT_LSB];

    // Count the pages that the last beat runs past. Every burst before the
    // last one ends at a page end, and the last one ends at the last beat.
    assign end_beat          = END_BEAT_W'(c_plan.beat) + END_BEAT_W'(b_last_beat);
    assign single            = (end_beat[END_BEAT_W-1:BEAT_W] == '0);
    assign c_plan.last_burst = BURST_INDEX_W'(end_beat >> BEAT_W);
    assign c_plan.len        = {1'b0, ~c_plan.beat};
    assign c_plan.last_len   = single ? AXI_LEN_W'(b_last_beat) : {1'b0, end_beat[BEAT_W-1:0]};
  end

  // Queue plans for the issue logic
  assign plan_push = b_valid && plan_space;

  mrs_fifo #(
      .WIDTH(PLAN_W),
      .DEPTH(PLAN_DEPTH)
  ) u_plan_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (plan_push),
    .in_ready (plan_space),
    .in_data  (c_plan),
    .out_valid(plan_valid),
    .out_ready(plan_ready),
    .out_data (plan_bits),
    .count    (plan_count)
  );

  assign plan = mrs_mem_plan_t'(plan_bits);
  assign unused_count = ^plan_count;

endmodule
