// Shared unit testbench helpers

package mrs_tb_pkg;
  import mrs_pkg::*;

  // Range cube beats held by the memory model
  localparam int unsigned TILE_MEM_BEATS = N_BLOCK_MAX * N_TX_MAX * TILE_BEATS;

  // Doppler cube unit as the memory model received it
  typedef struct {
    mrs_mreq_t                           req;
    logic [DC_UNIT_BEATS*AXI_DATA_W-1:0] data;
    logic                                error;
  } dc_unit_t;

  function automatic int rand_range(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  // Beat of a tile in the range cube, tiles stored in (block, slot) order
  function automatic int tile_key(int block, int tx, int beat);
    return (block * N_TX_MAX + tx) * TILE_BEATS + beat;
  endfunction

  // Doppler cube unit
  function automatic int cell_key(int range, int doppler, int group);
    return (range * N_DOPPLER + doppler) * DC_GROUPS + group;
  endfunction

endpackage
