// Snapshot fetch harness under random stimulus

module tb_snap_formal
  import mrs_pkg::*;
;

  localparam int unsigned CYCLES = 100000;

  logic                   clk = 1'b0;
  logic                   reset;
  logic                   start_choice;
  logic                   start_slot;
  logic                   start_aborted;
  logic [            1:0] table_sets;
  logic                   list_choice;
  logic                   list_end;
  mrs_det_t               list_det;
  logic [  DET_CNT_W-1:0] list_total;
  logic [  DET_CNT_W-1:0] list_drops;
  logic                   req_ready_choice;
  logic                   beat_choice;
  logic                   beat_error;
  logic [ AXI_DATA_W-1:0] beat_data;
  logic                   bf_ready;
  logic                   dml_ready;
  logic                   meta_ready;
  logic                   tbl_wr;
  logic [   TBL_ID_W-1:0] tbl_id;
  logic                   tbl_set;
  logic [TBL_INDEX_W-1:0] tbl_index;
  logic [           31:0] tbl_data;
  logic                   pick;
  logic [2:0][AXI_DATA_W-1:0] bank_word_choice;
  logic            [CH_W-1:0] map_word_choice;
  logic            [    31:0] cal_word_choice;
  mrs_cplx_cal_t              product_choice;
  int unsigned            frames;

  always #5 clk = !clk;

  // Tie the stand-in inputs low, as this run uses the real RAMs and calibration
  assign map_word_choice  = '0;
  assign cal_word_choice  = '0;
  assign bank_word_choice = '0;
  assign product_choice   = '0;

  snap_formal u_harness (.*);

  // Count the frames that end
  always @(posedge clk) begin
    if (u_harness.meta_end_pop) frames <= frames + 1;
  end

  // Drive lists of a few entries, slow and fast consumers and rare errors
  initial begin
    frames = 0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      reset            = (cycle < 2) || ($urandom_range(49999) == 0);
      start_choice     = $urandom_range(7) == 0;
      start_slot       = $urandom_range(1);
      start_aborted    = $urandom_range(9) == 0;
      table_sets       = 2'($urandom);
      list_choice      = $urandom_range(1);
      list_end         = $urandom_range(19) == 0;
      list_det         = $bits(mrs_det_t)'({$urandom, $urandom});
      list_total       = DET_CNT_W'($urandom);
      list_drops       = DET_CNT_W'($urandom);
      req_ready_choice = $urandom_range(1);
      beat_choice      = $urandom_range(3) != 0;
      beat_error       = $urandom_range(199) == 0;
      beat_data        = {8{32'($urandom)}};
      bf_ready         = cycle[11] ? ($urandom_range(3) == 0) : ($urandom_range(7) != 0);
      dml_ready        = $urandom_range(7) != 0;
      meta_ready       = $urandom_range(1);
      tbl_wr           = $urandom_range(1);
      tbl_id           = $urandom_range(1) ? TBL_CHANNEL_MAP : TBL_CALIBRATION;
      tbl_set          = $urandom_range(1);
      tbl_index        = TBL_INDEX_W'($urandom_range(N_CH - 1));
      tbl_data         = $urandom;
      pick             = $urandom_range(3) == 0;
      if (cycle % 20000 == 0) $display("tb_snap_formal: cycle %0d, %0d frames", cycle, frames);
      @(negedge clk);
    end
    $display("tb_snap_formal: %0d cycles, %0d frames, no assertion failed", CYCLES, frames);
    $finish;
  end

endmodule
