// Doppler checker

module mrs_doppler_chk
  import mrs_pkg::*;
  import mrs_doppler_pkg::*;
#(
  parameter int unsigned EARLY = 9
) (
  input logic clk,
  input logic rst_n,

  // Stage
  input logic stage_start,
  input logic stage_done,
  input logic run,
  input logic idle,

  // Memory links
  input logic                       tile_req_valid,
  input logic                       tile_req_ready,
  input mrs_mreq_t                  tile_req,
  input logic                       tile_data_valid,
  input logic                       tile_data_last,
  input logic                       dc_req_valid,
  input logic                       dc_req_ready,
  input mrs_mreq_t                  dc_req,
  input logic                       dc_data_valid,
  input logic                       dc_data_ready,
  input logic      [AXI_DATA_W-1:0] dc_data,
  input logic                       dc_data_last,
  input logic                       dc_rsp_valid,
  input logic                       nci_wr,
  input logic      [NCI_ADDR_W-1:0] nci_addr,
  input logic      [     NCI_W-1:0] nci_data,

  // Internal state
  input logic [TILE_SLOT_W-1:0] tile_space,
  input logic [TILE_SLOT_W-1:0] tile_credit,
  input logic [            1:0] out_space,
  input logic [            1:0] out_credit,
  input logic [            1:0] drain_owed,
  input logic                   read_defer,
  input logic                   read_open,
  input logic                   tile_wr_valid,
  input logic [  TILE_ID_W-1:0] tile_wr_slot,
  input logic                   tile_rd_en,
  input logic [  TILE_ID_W-1:0] tile_rd_slot,
  input logic                   out_wr_valid,
  input logic                   out_wr_half,
  input logic                   out_rd_en,
  input logic                   out_rd_half,
  input logic                   desc_push,
  input logic                   desc_room,
  input logic                   fft_early_valid,
  input logic                   fft_out_valid,
  input logic                   fft_in_valid,
  input logic [      TAU_W-1:0] fft_in_tau,
  input logic [            6:0] dc_outstanding,
  input logic [            8:0] tile_beat,
  input logic [            8:0] tile_last_beat,
  input logic                   expect_valid,

  // BFP format
  input logic                 bfp,
  input logic                 check_valid,
  input logic                 check_ready,
  input logic [          1:0] decode_valid,
  input logic [          1:0] decode_ready,
  input logic                 format_error,
  input logic                 read_error,
  input logic [          1:0] stage_space,
  input logic [          1:0] stage_credit,
  input logic [BIN_CNT_W-1:0] bins_ready,
  input logic                 feed_group_start,
  input logic                 stage_rd_en,
  input logic                 stage_rd_buffer,
  input logic                 group_ready,
  input logic                 group_take,
  input logic                 encode_active,
  input logic [ REGION_W-1:0] encode_region,
  input logic [  REGIONS-1:0] region_busy,
  input logic [  REGIONS-1:0] region_free,
  input logic                 block_wr_en,
  input logic [ REGION_W-1:0] block_wr_region,
  input logic                 block_rd_en,
  input logic [ REGION_W-1:0] block_rd_region,
  input logic                 drain_row_busy,
  input logic                 enc_fifo_ready,
  input logic                 enc_fifo_push
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Requests hold until taken
  a_tile_req_held :
  assert property (tile_req_valid && !tile_req_ready |=> tile_req_valid);
  a_tile_req_stable :
  assert property (tile_req_valid && !tile_req_ready |=> $stable(tile_req));
  a_dc_req_held :
  assert property (dc_req_valid && !dc_req_ready |=> dc_req_valid);
  a_dc_req_stable :
  assert property (dc_req_valid && !dc_req_ready |=> $stable(dc_req));
  a_dc_data_held :
  assert property (dc_data_valid && !dc_data_ready |=> dc_data_valid);
  a_dc_data_stable :
  assert property (dc_data_valid && !dc_data_ready |=> $stable(dc_data));
  a_dc_last_stable :
  assert property (dc_data_valid && !dc_data_ready |=> $stable(dc_data_last));
  a_dc_data_known :
  assert property (dc_data_valid |-> !$isunknown(dc_data));

  // Tile beats only for requested tiles, last on beat 511
  a_tile_data_expected :
  assert property (tile_data_valid |-> expect_valid);
  a_tile_last_at_end :
  assert property (tile_data_valid |-> tile_data_last == (tile_beat == tile_last_beat));

  // Responses only for writes in flight, and a bounded number in flight
  a_dc_rsp_expected :
  assert property (dc_rsp_valid |-> dc_outstanding != '0);
  a_dc_outstanding_bound :
  assert property (dc_outstanding <= 7'd64);

  // Buffer slots and halves: credits conserved, never read and written at once
  a_tile_slots :
  assert property (run |-> 4'(tile_space) + 4'(tile_credit) <= 4'(TILE_SLOTS));
  a_out_halves :
  assert property (run |-> 3'(out_space) + 3'(out_credit) <= 3'd2);
  a_drain_owed :
  assert property (run |-> drain_owed <= 2'd2);
  a_tile_slot_exclusive :
  assert property (tile_wr_valid && tile_rd_en |-> tile_wr_slot != tile_rd_slot);
  a_out_half_exclusive :
  assert property (out_wr_valid && out_rd_en |-> out_wr_half != out_rd_half);

  // Transforms start on a wrap of the sample counter and leave the FFT as announced
  a_fft_aligned :
  assert property (fft_in_valid && !$past(fft_in_valid) |-> fft_in_tau == '0);
  a_fft_window :
  assert property (fft_in_valid && $past(fft_in_valid) |-> fft_in_tau == $past(fft_in_tau) + 1'b1);
  a_early_ahead :
  assert property (fft_early_valid |-> ##EARLY fft_out_valid);
  a_early_behind :
  assert property (fft_out_valid |-> $past(fft_early_valid, EARLY));
  a_desc_room :
  assert property (desc_push |-> desc_room);

  // Map writes carry known values
  a_nci_known :
  assert property (nci_wr |-> !$isunknown({nci_addr, nci_data}));

  // Stage handshake
  a_start_when_idle :
  assert property (stage_start |-> idle);
  a_done_pulse :
  assert property (stage_done |=> !stage_done);
  a_quiet_when_idle :
  assert property (idle |-> !tile_req_valid && !dc_req_valid && !nci_wr);
  a_drained_when_idle :
  assert property (idle |-> !dc_data_valid);

  // Decoders are never stalled: the tile check and the feed take one block per cycle
  a_check_ready :
  assert property (check_valid |-> check_ready);
  a_check_bfp_only :
  assert property (check_valid |-> bfp);
  a_decode_ready :
  assert property (decode_valid != '0 |-> decode_ready == 2'b11);
  a_decode_bfp_only :
  assert property (decode_valid != '0 |-> bfp);

  // Read and format errors come once per tile, a format error with its read error
  a_format_with_read_error :
  assert property (format_error |-> read_error && bfp);

  // Staging buffers: credits conserved, the feed writes one while the encoder reads
  // the other
  a_stage_buffers :
  assert property (run |-> 3'(stage_space) + 3'(stage_credit) <= 3'(STAGE_BUFFERS));
  a_stage_taken :
  assert property (feed_group_start |-> stage_space != '0);
  a_stage_exclusive :
  assert property (out_wr_valid && bfp && stage_rd_en |-> out_wr_half != stage_rd_buffer);
  a_stage_queue :
  assert property (enc_fifo_push |-> enc_fifo_ready);
  a_group_ready :
  assert property (group_take |-> group_ready && !region_busy[encode_region]);

  // Block regions: written and read only while held, freed once, a row never read
  // and written in one cycle
  a_region_write_held :
  assert property (block_wr_en |-> region_busy[block_wr_region]);
  a_region_read_held :
  assert property (block_rd_en |-> region_busy[block_rd_region]);
  a_region_free_held :
  assert property ((region_free & ~region_busy) == '0);
  a_region_index :
  assert property ((block_wr_en |-> block_wr_region < REGION_W'(REGIONS))
                   and (block_rd_en |-> block_rd_region < REGION_W'(REGIONS)));
  a_row_exclusive :
  assert property (block_wr_en && block_rd_en
                   |-> block_wr_region[REGION_W-1:1] != block_rd_region[REGION_W-1:1]);
  a_bins_bound :
  assert property (bins_ready <= BIN_CNT_W'(REGIONS));

  // Interesting moments
  c_tile_backpressure :
  cover property (tile_req_valid && !tile_req_ready);
  c_dc_backpressure :
  cover property (dc_data_valid && !dc_data_ready);
  c_all_tiles_loaded :
  cover property (tile_credit == TILE_SLOT_W'(TILE_SLOTS));
  c_output_waits :
  cover property (out_credit == 2'd2);
  c_read_deferred :
  cover property (read_defer && read_open);
  c_outstanding_full :
  cover property (dc_outstanding == 7'd64);
  c_format_error :
  cover property (format_error);
  c_stage_waits :
  cover property (bfp && run && stage_space == '0 && stage_credit != '0);
  c_region_waits :
  cover property (group_ready && !encode_active && region_busy[encode_region]);
  c_row_shared :
  cover property (drain_row_busy);

endmodule
