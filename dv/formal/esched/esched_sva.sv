// Elevation pair schedule harness properties for simulation

module esched_sva
  import mrs_pkg::*;
  import mrs_dmle_pkg::*;
#(
  parameter int unsigned AGE_W = 9,
  parameter int unsigned SLOT_W = 8,
  parameter int unsigned FREE_AGE = 264,
  parameter int unsigned SKEW_DISTANCE = 24
) (
  input logic clk,
  input logic rst_n,

  // Picked slot
  input logic                      issue,
  input logic [         AGE_W-1:0] lane_age,
  input logic [               1:0] issues,
  input logic                      pick_valid,
  input logic                      load,
  input logic                      load_due,
  input logic [EL_PROD_ADDR_W-1:0] load_read,
  input logic [EL_PROD_ADDR_W-1:0] load_expect,

  // Lanes and pair table
  input logic [EL_LANES-1:0]                     lane_pair,
  input logic [EL_LANES-1:0]                     lane_sel,
  input logic [EL_LANES-1:0][        SLOT_W-1:0] lane_slot,
  input logic [EL_LANES-1:0][    EL_STEER_W-1:0] lane_column,
  input logic [EL_LANES-1:0][EL_PROD_ADDR_W-1:0] lane_read,
  input logic [EL_LANES-1:0][EL_PROD_ADDR_W-1:0] lane_expect,
  input logic [EL_LANES-1:0][        SLOT_W-1:0] lane_entry,
  input logic [EL_LANES-1:0]                     bank_read,
  input logic [EL_LANES-1:0][        SLOT_W-1:0] bank_addr,
  input logic [EL_LANES-1:0]                     bank_write,
  input logic [EL_LANES-1:0]                     bank_write_due,
  input logic [EL_LANES-1:0][        SLOT_W-1:0] bank_write_addr,
  input logic [  SLOT_W-1:0]                     table_addr,
  input logic [EL_LANES-1:0]                     tab_en,

  // Product store and halves
  input logic [          1:0]                     rd_valid,
  input logic [          1:0]                     rd_half,
  input logic [          1:0][    EL_STEER_W-1:0] rd_index,
  input logic [          1:0][EL_PROD_ADDR_W-1:0] read_addr,
  input logic [          1:0]                     store_re,
  input logic [          1:0][EL_PROD_ADDR_W-1:0] store_raddr,
  input logic [EL_HALVES-1:0]                     held,
  input logic [EL_HALVES-1:0][         AGE_W-1:0] half_age,
  input logic [    AGE_W-1:0]                     newest_age,
  input logic                                     accept,
  input logic                                     det_half,
  input logic                                     free_valid,
  input logic                                     free_half
);

  // Picked slot: issued once, inside its lane's detection
  a_slot_window :
  assert property (@(posedge clk) rst_n && issue |->
    (lane_age != '0) && (lane_age < AGE_W'(EL_TAU_LAST)));
  a_slot_once :
  assert property (@(posedge clk) rst_n && issue |-> (issues == '0));
  a_slot_count :
  assert property (@(posedge clk) rst_n && (lane_age == AGE_W'(EL_TAU_LAST)) |->
    (issues == 2'(pick_valid)));

  // Row product at the start of each round
  a_row_load :
  assert property (@(posedge clk) rst_n |-> load == load_due);
  a_row_index :
  assert property (@(posedge clk) rst_n && load |-> (load_read == load_expect));

  for (genvar k = 0; k < EL_LANES; k++) begin : g_lane
    // Slot t = 31 only in rows 0 to 31
    a_slot_valid :
    assert property (@(posedge clk) rst_n && lane_pair[k] |->
      !(lane_slot[k][SLOT_W-1] && (lane_slot[k][EL_OFFSET_W-1:0] == '1)));

    // Bank k read for lane k alone, one cycle ahead, at the lane's entry
    a_bank_lane :
    assert property (@(posedge clk) rst_n |->
      (bank_read[k] == lane_pair[k]) && (!lane_pair[k] || (bank_addr[k] == lane_slot[k])));
    a_bank_entry :
    assert property (@(posedge clk) rst_n && lane_pair[k] |-> (lane_entry[k] == lane_slot[k]));

    // Table writes to the bank of their row, never in a read cycle
    a_table_write :
    assert property (@(posedge clk) rst_n |->
      (bank_write[k] == bank_write_due[k])
        && (!bank_write[k] || (bank_write_addr[k] == table_addr)));
    a_table_apart :
    assert property (@(posedge clk) rst_n |-> !(bank_write[k] && tab_en[k]));

    // Column (a + 1 + t) mod 64 of the lane's own half on the broadcast
    a_column :
    assert property (@(posedge clk) rst_n && lane_pair[k] |-> (lane_read[k] == lane_expect[k]));

    for (genvar m = 0; m < k; m++) begin : g_shared
      a_shared_column :
      assert property (@(posedge clk)
        rst_n && lane_pair[k] && lane_pair[m] && (lane_sel[k] == lane_sel[m])
          |-> (lane_slot[k][SLOT_W-1:EL_OFFSET_W] == lane_slot[m][SLOT_W-1:EL_OFFSET_W])
            && (lane_column[k] == lane_column[m]));
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_stream
    // Read on the bank of index bit 3, from a half the engine holds
    a_store_bank :
    assert property (@(posedge clk) rst_n && rd_valid[p] |->
      store_re[rd_index[p][3]] && (store_raddr[rd_index[p][3]] == read_addr[p]));
    a_read_held :
    assert property (@(posedge clk) rst_n && rd_valid[p] |->
      held[rd_half[p]] || (accept && (det_half == rd_half[p])));
  end

  a_store_banks :
  assert property (@(posedge clk) rst_n && rd_valid[0] && rd_valid[1] |->
    (rd_index[0][3] != rd_index[1][3]));

  // Free exactly FREE_AGE cycles after acceptance
  a_free :
  assert property (@(posedge clk) rst_n && free_valid |->
    held[free_half] && (half_age[free_half] == AGE_W'(FREE_AGE)));

  for (genvar h = 0; h < EL_HALVES; h++) begin : g_half
    a_free_due :
    assert property (@(posedge clk) rst_n && held[h] && (half_age[h] == AGE_W'(FREE_AGE)) |->
      free_valid && (free_half == 1'(h)));
  end

  // Two rounds overlap only in the first eight cycles of the newer one
  logic [EL_STEER_W-1:0] distance;

  assign distance = rd_index[0] - rd_index[1];

  a_overlap_distance :
  assert property (@(posedge clk) rst_n && rd_valid[0] && rd_valid[1] |->
      ((distance >= EL_STEER_W'(SKEW_DISTANCE)) && (distance < EL_STEER_W'(EL_OFFSETS)))
      || ((-distance >= EL_STEER_W'(SKEW_DISTANCE)) && (-distance < EL_STEER_W'(EL_OFFSETS))));
  a_overlap_skew :
  assert property (@(posedge clk) rst_n && rd_valid[0] && rd_valid[1] |->
    (newest_age[EL_OFFSET_W-1:0] < EL_OFFSET_W'(EL_LANES)));

endmodule

bind esched_formal esched_sva #(
  .AGE_W        (AGE_W),
  .SLOT_W       (SLOT_W),
  .FREE_AGE     (FREE_AGE),
  .SKEW_DISTANCE(SKEW_DISTANCE)
) u_sva (
  .clk            (clk),
  .rst_n          (rst_n),
  .issue          (issue),
  .lane_age       (lane_age_q),
  .issues         (issues_q),
  .pick_valid     (pick_valid),
  .load           (pick_ctl.load),
  .load_due       (load_due),
  .load_read      (load_read),
  .load_expect    (load_expect),
  .lane_pair      (lane_pair),
  .lane_sel       (lane_sel),
  .lane_slot      (lane_slot),
  .lane_column    (lane_column),
  .lane_read      (lane_read),
  .lane_expect    (lane_expect),
  .lane_entry     (lane_entry),
  .bank_read      (bank_read_q),
  .bank_addr      (bank_addr_q),
  .bank_write     (bank_write),
  .bank_write_due (bank_write_due),
  .bank_write_addr(bank_write_addr),
  .table_addr     (table_addr),
  .tab_en         (u_pairs.tab_en),
  .rd_valid       (u_pairs.rd_valid),
  .rd_half        (u_pairs.rd_half),
  .rd_index       (u_pairs.rd_index),
  .read_addr      (read_addr),
  .store_re       (store_re),
  .store_raddr    (store_raddr),
  .held           (held_q),
  .half_age       ({half_age_q[1], half_age_q[0]}),
  .newest_age     (newest_age),
  .accept         (accept),
  .det_half       (det_half),
  .free_valid     (free_valid),
  .free_half      (free_half)
);
