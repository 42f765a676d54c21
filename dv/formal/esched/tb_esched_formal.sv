// Elevation pair schedule harness under random detections

module tb_esched_formal;

  import mrs_pkg::*;
  import mrs_dmle_pkg::*;

  localparam int unsigned DETECTIONS = 20000;
  localparam int unsigned RESET_ONE_IN = 3000;
  localparam int unsigned TABLE_INDEX_W = $clog2(EL_PAIR_WORDS);

  logic                              clk = 1'b0;
  logic                              reset;
  logic                              det_choice;
  logic                              half_choice;
  logic                              wr_choice;
  logic                              wr_half_choice;
  logic          [   EL_STEER_W-1:0] wr_index_choice;
  mrs_dml_prod_t                     wr_data_choice;
  logic                              tbl_choice;
  logic          [     TBL_ID_W-1:0] tbl_id_choice;
  logic                              tbl_set_choice;
  logic          [TABLE_INDEX_W-1:0] tbl_index_choice;
  logic          [             31:0] tbl_data_choice;
  logic          [   EL_STEER_W-1:0] pick_row_choice;
  logic          [  EL_OFFSET_W-1:0] pick_offset_choice;
  logic [EL_LANES-1:0][EL_ENTRY_W-1:0] entry_word_choice;
  mrs_dml_prod_t [1:0]                 product_word_choice;
  int                                detections = 0;
  int                                ends = 0;
  int                                ends_issued = 0;
  int                                overlaps = 0;
  int                                late_overlaps = 0;
  int                                table_writes = 0;
  int                                resets = 0;
  int                                shown = 0;
  int                                offer_percent = 100;
  bit                                offer_idle = 1'b0;

  always #5 clk = !clk;

  esched_formal u_harness (
    .clk               (clk),
    .reset             (reset),
    .det_choice        (det_choice),
    .half_choice       (half_choice),
    .wr_choice         (wr_choice),
    .wr_half_choice    (wr_half_choice),
    .wr_index_choice   (wr_index_choice),
    .wr_data_choice    (wr_data_choice),
    .tbl_choice        (tbl_choice),
    .tbl_id_choice     (tbl_id_choice),
    .tbl_set_choice    (tbl_set_choice),
    .tbl_index_choice  (tbl_index_choice),
    .tbl_data_choice   (tbl_data_choice),
    .pick_row_choice   (pick_row_choice),
    .pick_offset_choice(pick_offset_choice),
    .entry_word_choice (entry_word_choice),
    .product_word_choice(product_word_choice)
  );

  // Count detections, ends of the picked slot's detection and overlapping rounds
  always_ff @(posedge clk) begin
    if (u_harness.rst_n) begin
      detections <= detections + int'(u_harness.accept);
      if (u_harness.lane_age_q == EL_TAU_LAST) begin
        ends        <= ends + 1;
        ends_issued <= ends_issued + int'(u_harness.issues_q == 2'd1);
      end
      if (u_harness.u_pairs.rd_valid == 2'b11) begin
        overlaps      <= overlaps + 1;
        late_overlaps <= late_overlaps + int'(u_harness.older_distance != 6'd24);
      end
      table_writes <= table_writes + int'(u_harness.table_write_q);
    end
  end

  // Drive random detections in runs of back-to-back, sparse, rare and late
  // offers. A late offer waits for the engine to go idle, so that the next
  // detection starts while the last round of the previous one still reads.
  task automatic drive(int cycle);
    if (cycle % 1000 == 0) begin
      offer_idle = 1'b0;
      case ($urandom_range(
        3
      ))
        0: offer_percent = 100;
        1: offer_percent = 40;
        2: offer_percent = 2;
        default: begin
          offer_percent = 25;
          offer_idle    = 1'b1;
        end
      endcase
    end
    reset = ($urandom_range(RESET_ONE_IN - 1) == 0);
    det_choice = ($urandom_range(99) < offer_percent) &&
      !(offer_idle && u_harness.u_pairs.u_sched.run);
    half_choice = 1'($urandom);
    wr_choice = 1'($urandom);
    wr_half_choice = 1'($urandom);
    wr_index_choice = EL_STEER_W'($urandom);
    wr_data_choice = mrs_dml_prod_t'({$urandom, $urandom});
    tbl_choice = ($urandom_range(3) == 0);
    tbl_id_choice = ($urandom_range(1) == 0) ? TBL_EL_PAIR : TBL_ID_W'($urandom);
    tbl_set_choice = 1'($urandom);
    tbl_index_choice = TABLE_INDEX_W'($urandom);
    tbl_data_choice = $urandom;
    pick_row_choice = EL_STEER_W'($urandom);
    pick_offset_choice = ($urandom_range(3) == 0) ? '1 : EL_OFFSET_W'($urandom);
    for (int k = 0; k < EL_LANES; k++) entry_word_choice[k] = {$urandom, $urandom};
    for (int z = 0; z < 2; z++) product_word_choice[z] = mrs_dml_prod_t'({$urandom, $urandom});
  endtask

  initial begin
    int cycle;
    cycle = 0;
    drive(cycle);
    while (detections < DETECTIONS) begin
      @(negedge clk);
      cycle++;
      drive(cycle);
      resets += int'(reset);
      if (detections >= shown + 500) begin
        shown = detections;
        $display("tb_esched_formal: %0d detections, %0d slot checks", detections, ends);
      end
    end
    if (ends_issued == 0 || ends_issued == ends) begin
      $fatal(1, "tb_esched_formal: %0d of %0d slot checks with an issued slot", ends_issued, ends);
    end
    if (late_overlaps == 0) begin
      $fatal(1, "tb_esched_formal: no overlap after an idle gap");
    end
    if (table_writes == 0) begin
      $fatal(1, "tb_esched_formal: no table write");
    end
    $display("tb_esched_formal: %0d detections, %0d slot checks (%0d issued), %0d resets",
             detections, ends, ends_issued, resets);
    $display("tb_esched_formal: %0d overlapping cycles, %0d after an idle gap, %0d table writes",
             overlaps, late_overlaps, table_writes);
    $display("tb_esched_formal: no assertion failed");
    $finish;
  end

endmodule
