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

  mrs_mreq_t     a_req;
  mrs_mem_plan_t c_plan;

  logic                         accept;
  logic                         owner_ok;
  logic [AXI_ADDR_W-1:BEAT_LSB] base_sel;

  logic                         a_valid;
  logic                         a_ready;
  logic [AXI_ADDR_W-1:BEAT_LSB] a_base;
  logic                         a_refused;
  logic                         refused_q;

  logic [    CUBE_OFFSET_W-1:0] offset;
  logic                         b_valid;
  logic                         b_ready;
  logic [AXI_ADDR_W-1:BEAT_LSB] b_base;
  logic [    CUBE_OFFSET_W-1:0] b_offset;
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
    assign owner_ok = (cfg.rc_owner[req.slot] == OWNER);
  end else if (CLIENT == CLIENT_DC_WRITE || CLIENT == CLIENT_SNAP_READ) begin : g_dc_owner
    localparam mrs_owner_e OWNER = (CLIENT == CLIENT_DC_WRITE) ? OWNER_DOPPLER : OWNER_ANGLE;
    logic [AXI_ADDR_W-1:BASE_LSB] base;

    assign base     = req.slot ? cfg.ctx[1].dc_base1 : cfg.ctx[0].dc_base0;
    assign base_sel = {base, (BASE_LSB - BEAT_LSB)'(0)};
    assign owner_ok = (cfg.dc_owner[req.slot] == OWNER);
  end else begin : g_ring_owner
    // Ring entries are one beat each, so the ring base is kept in beats
    assign base_sel = BEAT_ADDR_W'(cfg.ring_base);
    assign owner_ok = 1'b1;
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
    end
  end

  assign refused = refused_q;

  // Form the offset in beats from the request fields
  if (CLIENT == CLIENT_RC_WRITE || CLIENT == CLIENT_TILE_READ) begin : g_rc_offset
    logic [TILE_INDEX_W-1:0] tile;
    logic                    unused_fields;

    // Tile of the block and transmit slot: block * 12 + tx
    assign tile = (TILE_INDEX_W'(a_req.block) << 3) + (TILE_INDEX_W'(a_req.block) << 2) +
                  TILE_INDEX_W'(a_req.tx);

    if (CLIENT == CLIENT_RC_WRITE) begin : g_unit
      assign offset        = {tile, a_req.loop, UNIT_SHIFT'(0)};
      assign unused_fields = ^{a_req.slot, a_req.range, a_req.doppler, a_req.group, a_req.entry};
    end else begin : g_tile
      assign offset = {tile, TILE_SHIFT'(0)};
      assign unused_fields = ^{a_req.slot, a_req.loop, a_req.range, a_req.doppler, a_req.group,
                               a_req.entry};
    end
  end else if (CLIENT == CLIENT_DC_WRITE) begin : g_dc_offset
    localparam int unsigned UNIT_W = CELL_W + 3;
    logic [CELL_W-1:0] cell_index;
    logic [UNIT_W-1:0] unit_index;
    logic              unused_fields;

    // 128-byte unit of the cell: cell * 6 + group
    assign cell_index = {a_req.range, a_req.doppler};
    assign unit_index = (UNIT_W'(cell_index) << 2) + (UNIT_W'(cell_index) << 1) +
                        UNIT_W'(a_req.group);
    assign offset = {unit_index, UNIT_SHIFT'(0)};
    assign unused_fields = ^{a_req.slot, a_req.block, a_req.tx, a_req.loop, a_req.entry};
  end else if (CLIENT == CLIENT_SNAP_READ) begin : g_snap_offset
    localparam int unsigned THIRDS_W = CELL_W + 2;
    logic [  CELL_W-1:0] cell_index;
    logic [THIRDS_W-1:0] thirds;
    logic                unused_fields;

    // Thirds of a snapshot (256 bytes) before the cell: cell * 3
    assign cell_index = {a_req.range, a_req.doppler};
    assign thirds = (THIRDS_W'(cell_index) << 1) + THIRDS_W'(cell_index);
    assign offset = {thirds, THIRD_SHIFT'(0)};
    assign unused_fields = ^{a_req.slot, a_req.block, a_req.tx, a_req.loop, a_req.group,
                             a_req.entry};
  end else begin : g_ring_offset
    logic [ENTRY_W-1:0] mask;
    logic               unused_fields;

    // Wrap the entry index to the ring size
    for (genvar i = 0; i < ENTRY_W; i++) begin : g_mask
      assign mask[i] = (int'(cfg.ring_size_log) > i);
    end

    assign offset = CUBE_OFFSET_W'(a_req.entry & mask);
    assign unused_fields = ^{a_req.slot, a_req.block, a_req.tx, a_req.loop, a_req.range,
                             a_req.doppler, a_req.group};
  end

  // Register the offset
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
      b_base    <= a_base;
      b_offset  <= offset;
      b_tag     <= a_req.tag;
      b_refused <= a_refused;
    end
  end

  // Add the offset to the base and split at 4 KB
  assign c_plan.tag     = b_tag;
  assign c_plan.refused = b_refused;

  if (CLIENT == CLIENT_RING_WRITE) begin : g_ring_plan
    logic [PAGE_W-1:0] ring_page;
    logic [BEAT_W-1:0] ring_beat;

    // The ring base is aligned to the ring size, so OR forms the sum
    assign {ring_page, ring_beat} = b_base | BEAT_ADDR_W'(b_offset);
    assign c_plan.page            = ring_page;
    assign c_plan.next_page       = ring_page;
    assign c_plan.beat            = ring_beat;
    assign c_plan.len             = '0;
    assign c_plan.next_len        = '0;
    assign c_plan.bursts          = BURSTS_W'(1);
  end else begin : g_cube_plan
    logic [PAGE_W-1:0] base_page;
    logic [PAGE_W-1:0] page_offset;
    logic              unused_base;

    // Both sums are one add deep, as the second only takes a carry in
    assign base_page        = b_base[AXI_ADDR_W-1:PAGE_LSB];
    assign page_offset      = PAGE_W'(b_offset[CUBE_OFFSET_W-1:BEAT_W]);
    assign c_plan.page      = base_page + page_offset;
    assign c_plan.next_page = base_page + page_offset + 1'b1;
    assign c_plan.beat      = b_offset[BEAT_W-1:0];
    assign unused_base      = ^b_base[PAGE_LSB-1:BEAT_LSB];

    if (CLIENT == CLIENT_TILE_READ) begin : g_tile
      assign c_plan.len      = AXI_LEN_W'(PAGE_BEATS - 1);
      assign c_plan.next_len = AXI_LEN_W'(PAGE_BEATS - 1);
      assign c_plan.bursts   = BURSTS_W'(TILE_BURSTS);
    end else if (CLIENT == CLIENT_SNAP_READ) begin : g_snap
      logic [BEAT_W:0] first_beats;
      logic            split;

      // A snapshot that runs past the page end continues on the next page
      assign first_beats     = (BEAT_W + 1)'(PAGE_BEATS) - (BEAT_W + 1)'(b_offset[BEAT_W-1:0]);
      assign split           = b_offset[BEAT_W-1:0] > BEAT_W'(PAGE_BEATS - SNAP_BEATS);
      assign c_plan.len      = split ? AXI_LEN_W'(first_beats - 1'b1) : AXI_LEN_W'(SNAP_BEATS - 1);
      assign c_plan.next_len = AXI_LEN_W'(SNAP_BEATS - 1) - AXI_LEN_W'(first_beats);
      assign c_plan.bursts   = split ? BURSTS_W'(2) : BURSTS_W'(1);
    end else begin : g_unit
      assign c_plan.len      = AXI_LEN_W'(client_beats(CLIENT) - 1);
      assign c_plan.next_len = AXI_LEN_W'(client_beats(CLIENT) - 1);
      assign c_plan.bursts   = BURSTS_W'(1);
    end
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
