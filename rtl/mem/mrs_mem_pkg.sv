// Memory engine definitions

package mrs_mem_pkg;
  import mrs_pkg::*;

  // Clients, numbered by their AXI IDs
  typedef enum logic [AXI_ID_W-1:0] {
    CLIENT_RC_WRITE   = ID_RC_WRITE,
    CLIENT_TILE_READ  = ID_TILE_READ,
    CLIENT_DC_WRITE   = ID_DC_WRITE,
    CLIENT_SNAP_READ  = ID_SNAP_READ,
    CLIENT_RING_WRITE = ID_RING_WRITE
  } mrs_mem_client_e;

  // Address split into 4 KB page and beat within the page
  localparam int unsigned BEAT_LSB = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned PAGE_LSB = 12;
  localparam int unsigned PAGE_W = AXI_ADDR_W - PAGE_LSB;
  localparam int unsigned BEAT_W = PAGE_LSB - BEAT_LSB;

  // Cube offsets in beats, as a cube spans fewer than 2^20 beats
  localparam int unsigned CUBE_OFFSET_W = 20;
  localparam int unsigned TILE_INDEX_W = 11;
  localparam int unsigned CELL_W = RANGE_W + DOPPLER_W;

  localparam int unsigned BURST_INDEX_W = 2;
  localparam int unsigned TRANSFER_BEAT_W = $clog2(TILE_BEATS);
  localparam int unsigned OUTSTANDING_W = $clog2(MAX_RD_OUTSTANDING + 1);
  localparam int unsigned TAG_W = 4;

  // One logical transfer as a list of bursts: the first at page and beat, the
  // rest at the start of each following page. The page after the first is
  // kept as well, so that no increment follows the plan queue's read. Every
  // burst but the last has length len, as only a snapshot starts inside a page
  // and a snapshot has at most two bursts.
  typedef struct packed {
    logic [PAGE_W-1:0]          page;
    logic [PAGE_W-1:0]          next_page;
    logic [BEAT_W-1:0]          beat;
    logic [AXI_LEN_W-1:0]       len;
    logic [AXI_LEN_W-1:0]       last_len;
    logic [BURST_INDEX_W-1:0]   last_burst;
    logic [TRANSFER_BEAT_W-1:0] last_beat;
    logic [TAG_W-1:0]           tag;
    logic                       refused;
  } mrs_mem_plan_t;

  // Beats of one logical transfer in the 16-bit format, the most in either format
  function automatic int unsigned client_beats(mrs_mem_client_e client);
    case (client)
      CLIENT_RC_WRITE: return RC_UNIT_BEATS;
      CLIENT_TILE_READ: return TILE_BEATS;
      CLIENT_DC_WRITE: return DC_UNIT_BEATS;
      CLIENT_SNAP_READ: return SNAP_BEATS;
      default: return 1;
    endcase
  endfunction

endpackage
