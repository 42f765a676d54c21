// Elevation pair schedule proof harness

module esched_formal
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
  import mrs_dmle_pkg::*;
#(
  localparam int unsigned AGE_W = 9,
  localparam int unsigned LANE_DELAY = 2,
  localparam int unsigned PIPE = EL_LANES + LANE_DELAY,
  localparam int unsigned LAST_ROUND_START = EL_TAU_LAST - EL_OFFSETS,
  localparam int unsigned FREE_AGE = LAST_ROUND_START + EL_STREAM_LEN,
  localparam int unsigned SKEW_DISTANCE = EL_OFFSETS - EL_LANES,
  localparam int unsigned TABLE_INDEX_W = $clog2(EL_PAIR_WORDS),
  localparam int unsigned SLOT_W = EL_ROUND_W + EL_OFFSET_W
) (
  input logic clk,
  input logic reset,

  // Detections
  input logic det_choice,
  input logic half_choice,

  // Product and table writes
  input logic                              wr_choice,
  input logic                              wr_half_choice,
  input logic          [   EL_STEER_W-1:0] wr_index_choice,
  input mrs_dml_prod_t                     wr_data_choice,
  input logic                              tbl_choice,
  input logic          [     TBL_ID_W-1:0] tbl_id_choice,
  input logic                              tbl_set_choice,
  input logic          [TABLE_INDEX_W-1:0] tbl_index_choice,
  input logic          [             31:0] tbl_data_choice,

  // Slot to follow, taken in every reset cycle
  input logic [ EL_STEER_W-1:0] pick_row_choice,
  input logic [EL_OFFSET_W-1:0] pick_offset_choice,

  // Stand-in RAM words after a cycle without a read
  input logic          [EL_LANES-1:0][EL_ENTRY_W-1:0] entry_word_choice,
  input mrs_dml_prod_t [         1:0]                 product_word_choice
);

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q && !reset;

  mrs_tbl_if tbl ();

  logic                           wr_valid;
  logic                           wr_half;
  logic          [EL_STEER_W-1:0] wr_index;
  mrs_dml_prod_t                  wr_data;
  logic                           det_valid;
  logic                           det_ready;
  logic                           det_half;
  logic                           best_valid;
  logic          [    COST_W-1:0] best_cost;
  logic          [EL_STEER_W-1:0] best_low;
  logic          [EL_STEER_W-1:0] best_high;
  logic                           free_valid;
  logic                           free_half;

  mrs_dmle_pairs u_pairs (
    .clk       (clk),
    .rst_n     (rst_n),
    .tbl       (tbl),
    .wr_valid  (wr_valid),
    .wr_half   (wr_half),
    .wr_index  (wr_index),
    .wr_data   (wr_data),
    .det_valid (det_valid),
    .det_ready (det_ready),
    .det_half  (det_half),
    .best_valid(best_valid),
    .best_cost (best_cost),
    .best_low  (best_low),
    .best_high (best_high),
    .free_valid(free_valid),
    .free_half (free_half)
  );

  //--------------------------------------------------------------------------
  // Front

  logic [EL_HALVES-1:0] held_q;
  logic                 offer_q;
  logic                 offer_half_q;
  logic                 accept;

  // Offer any half the engine does not hold, and keep it offered until taken
  assign det_valid = rst_n && (offer_q || (det_choice && !held_q[half_choice]));
  assign det_half  = offer_q ? offer_half_q : half_choice;
  assign accept    = det_valid && det_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
    end else begin
      offer_q <= det_valid && !det_ready;
    end
    offer_half_q <= det_half;
  end

  // Hold a half from its acceptance to its free
  for (genvar h = 0; h < EL_HALVES; h++) begin : g_held
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_q[h] <= 1'b0;
      end else if (accept && (det_half == 1'(h))) begin
        held_q[h] <= 1'b1;
      end else if (free_valid && (free_half == 1'(h))) begin
        held_q[h] <= 1'b0;
      end
    end
  end

  // Write products into free halves, and table words only while no half is held
  assign wr_valid  = rst_n && wr_choice && !held_q[wr_half_choice];
  assign wr_half   = wr_half_choice;
  assign wr_index  = wr_index_choice;
  assign wr_data   = wr_data_choice;

  assign tbl.wr    = rst_n && tbl_choice && (held_q == '0);
  assign tbl.id    = tbl_id_choice;
  assign tbl.set   = tbl_set_choice;
  assign tbl.index = TBL_INDEX_W'(tbl_index_choice);
  assign tbl.data  = tbl_data_choice;

  //--------------------------------------------------------------------------
  // Reference timeline

  logic [AGE_W-1:0] half_age_q[EL_HALVES];
  logic [   PIPE:0] accept_d;
  logic [   PIPE:0] half_d;

  // Count the cycles since each held half was accepted
  for (genvar h = 0; h < EL_HALVES; h++) begin : g_age
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        half_age_q[h] <= '0;
      end else if (accept && (det_half == 1'(h))) begin
        half_age_q[h] <= AGE_W'(1);
      end else if (held_q[h] && (half_age_q[h] != '1)) begin
        half_age_q[h] <= half_age_q[h] + 1'b1;
      end
    end
  end

  // Delay each acceptance to the lanes
  assign accept_d[0] = accept;
  assign half_d[0]   = det_half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_d[PIPE:1] <= '0;
    end else begin
      accept_d[PIPE:1] <= accept_d[PIPE-1:0];
    end
    half_d[PIPE:1] <= half_d[PIPE-1:0];
  end

  // Age of the newest detection, zero in its acceptance cycle
  logic [AGE_W-1:0] newest_age;

  always_comb begin
    newest_age = '1;
    for (int h = 0; h < EL_HALVES; h++) begin
      if (held_q[h] && (half_age_q[h] < newest_age)) begin
        newest_age = half_age_q[h];
      end
    end
    if (accept) begin
      newest_age = '0;
    end
  end

  // Half that lane k works on: the newest held half that reached the lane
  function automatic logic lane_has_half(input int unsigned lane, output logic half);
    logic [AGE_W-1:0] best;
    lane_has_half = 1'b0;
    best          = '1;
    half          = 1'b0;
    for (int h = 0; h < EL_HALVES; h++) begin
      if (held_q[h] && (half_age_q[h] > AGE_W'(lane + LANE_DELAY)) && (half_age_q[h] <= best)) begin
        lane_has_half = 1'b1;
        best          = half_age_q[h];
        half          = 1'(h);
      end
    end
  endfunction

  //--------------------------------------------------------------------------
  // Lanes, pair table and product store, as the lanes see them

  mrs_dmle_ctl_t                                         lane_ctl        [EL_LANES];
  logic          [     EL_LANES-1:0]                     lane_pair;
  logic          [     EL_LANES-1:0]                     lane_sel;
  logic          [     EL_LANES-1:0][        SLOT_W-1:0] lane_slot;
  logic          [     EL_LANES-1:0][    EL_STEER_W-1:0] lane_row;
  logic          [     EL_LANES-1:0][    EL_STEER_W-1:0] lane_column;
  logic          [     EL_LANES-1:0]                     lane_half_q;
  logic          [     EL_LANES-1:0][EL_PROD_ADDR_W-1:0] lane_read;
  logic          [     EL_LANES-1:0][EL_PROD_ADDR_W-1:0] lane_expect;
  logic          [     EL_LANES-1:0][        SLOT_W-1:0] lane_entry;
  logic          [              1:0][EL_PROD_ADDR_W-1:0] bcast_addr;
  logic          [     EL_LANES-1:0]                     bank_read_q;
  logic          [     EL_LANES-1:0][        SLOT_W-1:0] bank_addr_q;
  logic          [     EL_LANES-1:0]                     bank_write;
  logic          [     EL_LANES-1:0]                     bank_write_due;
  logic          [     EL_LANES-1:0][        SLOT_W-1:0] bank_write_addr;
  logic                                                  table_write_q;
  logic          [TABLE_INDEX_W-1:0]                     table_index_q;
  logic          [   EL_STEER_W-1:0]                     table_row;
  logic          [       SLOT_W-1:0]                     table_addr;

  // Map index c of half h to the store address, without the bank bit
  function automatic logic [EL_PROD_ADDR_W-1:0] store_addr(input logic half,
                                                           input logic [EL_STEER_W-1:0] index);
    store_addr = {half, index[5:4], index[2:0]};
  endfunction

  for (genvar p = 0; p < 2; p++) begin : g_bcast
    logic [PROD_W-1:0] word;

    assign word          = u_pairs.bcast_r[p];
    assign bcast_addr[p] = word[EL_PROD_ADDR_W-1:0];
  end

  // Register table writes as the table does, entry 32 a + t going to bank a mod 8
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_write_q <= 1'b0;
    end else begin
      table_write_q <= tbl.wr && (tbl.id == TBL_EL_PAIR);
    end
    table_index_q <= tbl_index_choice;
  end

  assign table_row  = table_index_q[TABLE_INDEX_W-1:EL_OFFSET_W+1];
  assign table_addr = {table_row[EL_STEER_W-1:EL_LANE_W], table_index_q[EL_OFFSET_W:1]};

  for (genvar k = 0; k < EL_LANES; k++) begin : g_lane
    logic [EL_ENTRY_W-1:0] entry_word;
    logic                  bank_en;
    logic                  bank_we;
    logic [    SLOT_W-1:0] bank_addr;

    assign lane_ctl[k]    = u_pairs.ctl_chain[k];
    assign lane_pair[k]   = lane_ctl[k].pair;
    assign lane_sel[k]    = lane_ctl[k].pair_sel;
    assign lane_slot[k]   = {lane_ctl[k].round, lane_ctl[k].offset};
    assign lane_row[k]    = {lane_ctl[k].round, EL_LANE_W'(k)};
    assign lane_column[k] = lane_row[k] + EL_STEER_W'(lane_ctl[k].offset) + EL_STEER_W'(1);
    assign lane_read[k]   = bcast_addr[lane_sel[k]];
    assign lane_expect[k] = store_addr(lane_half_q[k], lane_column[k]);
    assign entry_word     = EL_ENTRY_W'(u_pairs.tab_data[k]);
    assign lane_entry[k]  = entry_word[SLOT_W-1:0];

    // Follow the half of the detection as it reaches the lane
    always_ff @(posedge clk) begin
      if (accept_d[k+LANE_DELAY]) begin
        lane_half_q[k] <= half_d[k+LANE_DELAY];
      end
    end

    // Note each bank read for the cycle of its data. A read in a reset cycle
    // serves no lane, so it is not noted.
    assign bank_en   = u_pairs.u_pairtab.g_bank[k].u_ram.en;
    assign bank_we   = u_pairs.u_pairtab.g_bank[k].u_ram.we;
    assign bank_addr = u_pairs.u_pairtab.g_bank[k].u_ram.addr;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bank_read_q[k] <= 1'b0;
      end else begin
        bank_read_q[k] <= bank_en && !bank_we;
      end
      bank_addr_q[k] <= bank_addr;
    end

    assign bank_write[k] = bank_en && bank_we;
    assign bank_write_addr[k] = bank_addr;
    assign bank_write_due[k]  = table_write_q && table_index_q[0] &&
                                (table_row[EL_LANE_W-1:0] == EL_LANE_W'(k));
  end

  //--------------------------------------------------------------------------
  // Picked slot

  logic          [    EL_STEER_W-1:0] pick_row_q;
  logic          [   EL_OFFSET_W-1:0] pick_offset_q;
  logic          [     EL_LANE_W-1:0] pick_lane;
  logic                               pick_valid;
  logic          [         AGE_W-1:0] pick_age;
  logic                               lane_accept;
  logic          [         AGE_W-1:0] lane_age_q;
  logic          [               1:0] issues_q;
  logic                               issue;
  mrs_dmle_ctl_t                      pick_ctl;
  logic                               load_due;
  logic          [    EL_STEER_W-1:0] load_row;
  logic                               load_half;
  logic          [EL_PROD_ADDR_W-1:0] load_read;
  logic          [EL_PROD_ADDR_W-1:0] load_expect;
  logic                               pair_due;
  logic          [        SLOT_W-1:0] pair_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_row_q    <= pick_row_choice;
      pick_offset_q <= pick_offset_choice;
    end
  end

  // Row a is evaluated by lane a mod 8 at its age 32 (a div 8) + t + 1
  assign pick_lane = pick_row_q[EL_LANE_W-1:0];
  assign pick_valid = (pick_offset_q != '1) || !pick_row_q[EL_STEER_W-1];
  assign pick_age = AGE_W'({pick_row_q[EL_STEER_W-1:EL_LANE_W], pick_offset_q}) + 1'b1;
  assign lane_accept = accept_d[LANE_DELAY+pick_lane];
  assign pick_ctl = lane_ctl[pick_lane];
  assign issue       = pick_ctl.pair && (lane_row[pick_lane] == pick_row_q) &&
                       (pick_ctl.offset == pick_offset_q);

  // Count the cycles since the detection reached the picked lane
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_age_q <= '0;
    end else if (lane_accept) begin
      lane_age_q <= AGE_W'(1);
    end else if ((lane_age_q != '0) && (lane_age_q != '1)) begin
      lane_age_q <= lane_age_q + 1'b1;
    end
  end

  // Count the issues of the picked slot in the lane's detection
  always_ff @(posedge clk) begin
    if (!rst_n || lane_accept) begin
      issues_q <= '0;
    end else if (issue && (issues_q != '1)) begin
      issues_q <= issues_q + 1'b1;
    end
  end

  // Expect row loads at ages 0, 32, ..., 224 and pairs at ages 1 to 255
  assign load_due    = lane_accept || ((lane_age_q[EL_OFFSET_W-1:0] == '0) &&
                                       (lane_age_q != '0) && (lane_age_q < AGE_W'(EL_TAU_LAST)));
  assign load_row = {lane_accept ? EL_ROUND_W'(0) : lane_age_q[SLOT_W-1:EL_OFFSET_W], pick_lane};
  assign load_half = lane_accept ? half_d[LANE_DELAY+pick_lane] : lane_half_q[pick_lane];
  assign load_read = bcast_addr[pick_ctl.load_sel];
  assign load_expect = store_addr(load_half, load_row);
  assign pair_slot = SLOT_W'(lane_age_q - 1'b1);
  assign pair_due    = (lane_age_q != '0) && (lane_age_q < AGE_W'(EL_TAU_LAST)) &&
                       !(pair_slot[SLOT_W-1] && (pair_slot[EL_OFFSET_W-1:0] == '1));

  //--------------------------------------------------------------------------
  // Read streams and halves

  logic [           1:0]                      stream_on;
  logic [           1:0]                      stream_half;
  logic [           1:0][     EL_STEER_W-1:0] stream_index;
  logic [           1:0][EL_STREAM_CNT_W-1:0] stream_count;
  logic [           1:0][          AGE_W-1:0] stream_base;
  logic [EL_STEER_W-1:0]                      read_distance;
  logic [EL_STEER_W-1:0]                      older_distance;

  assign stream_on[0]    = u_pairs.u_sched.g_stream[0].on;
  assign stream_on[1]    = u_pairs.u_sched.g_stream[1].on;
  assign stream_half[0]  = u_pairs.u_sched.g_stream[0].half;
  assign stream_half[1]  = u_pairs.u_sched.g_stream[1].half;
  assign stream_index[0] = u_pairs.u_sched.g_stream[0].index;
  assign stream_index[1] = u_pairs.u_sched.g_stream[1].index;
  assign stream_count[0] = u_pairs.u_sched.g_stream[0].count;
  assign stream_count[1] = u_pairs.u_sched.g_stream[1].count;

  // Start of the round that a stream reads, on its detection's timeline
  for (genvar p = 0; p < 2; p++) begin : g_base
    assign stream_base[p] = half_age_q[stream_half[p]] - AGE_W'(stream_count[p]);
  end

  // Distance of the older stream ahead of the younger, whichever is older
  assign read_distance  = u_pairs.rd_index[0] - u_pairs.rd_index[1];
  assign older_distance = read_distance[EL_STEER_W-1] ? -read_distance : read_distance;

  // Tell whether a round of parity p reads at age a of its detection
  function automatic logic round_reading(input int unsigned parity, input logic [AGE_W-1:0] age);
    round_reading = 1'b0;
    for (int j = parity; j < EL_ROUNDS; j += 2) begin
      if ((age > AGE_W'(EL_OFFSETS * j)) && (age < AGE_W'(EL_OFFSETS * j + EL_STREAM_LEN))) begin
        round_reading = 1'b1;
      end
    end
  endfunction

  //--------------------------------------------------------------------------
  // Properties

  always @(posedge clk) begin
    if (rst_n) begin
      a_slot_window : assert (!issue || ((lane_age_q != '0) && (lane_age_q < AGE_W'(EL_TAU_LAST))));
      a_slot_once : assert (!issue || (issues_q == '0));
      a_slot_count : assert ((lane_age_q != AGE_W'(EL_TAU_LAST)) || (issues_q == 2'(pick_valid)));
      a_row_load : assert (pick_ctl.load == load_due);
      a_row_index : assert (!pick_ctl.load || (load_read == load_expect));
      a_free :
      assert (!free_valid || (held_q[free_half] && (half_age_q[free_half] == AGE_W'(FREE_AGE))));
      a_overlap_distance :
      assert (!(u_pairs.rd_valid[0] && u_pairs.rd_valid[1]) ||
              ((older_distance >= EL_STEER_W'(SKEW_DISTANCE)) &&
               (older_distance < EL_STEER_W'(EL_OFFSETS))));
      a_overlap_skew :
      assert (!(u_pairs.rd_valid[0] && u_pairs.rd_valid[1]) ||
              (newest_age[EL_OFFSET_W-1:0] < EL_OFFSET_W'(EL_LANES)));
    end
  end

  for (genvar h = 0; h < EL_HALVES; h++) begin : g_free_props
    always @(posedge clk) begin
      if (rst_n) begin
        a_free_due :
        assert (!(held_q[h] && (half_age_q[h] == AGE_W'(FREE_AGE))) ||
                (free_valid && (free_half == 1'(h))));
      end
    end
  end

  // Lanes: valid slots, their own bank, and the column on the broadcast
  for (genvar k = 0; k < EL_LANES; k++) begin : g_lane_props
    always @(posedge clk) begin
      if (rst_n) begin
        a_slot_valid :
        assert (!lane_pair[k] || !lane_ctl[k].round[EL_ROUND_W-1] || (lane_ctl[k].offset != '1));
        a_bank_lane :
        assert ((bank_read_q[k] == lane_pair[k]) &&
                (!lane_pair[k] || (bank_addr_q[k] == lane_slot[k])));
        a_bank_entry : assert (!lane_pair[k] || (lane_entry[k] == lane_slot[k]));
        a_table_write :
        assert ((bank_write[k] == bank_write_due[k]) &&
                (!bank_write[k] || (bank_write_addr[k] == table_addr)));
        a_table_apart : assert (!(bank_write[k] && u_pairs.tab_en[k]));
        a_column : assert (!lane_pair[k] || (lane_read[k] == lane_expect[k]));
      end
    end

    for (genvar m = 0; m < k; m++) begin : g_shared
      always @(posedge clk) begin
        if (rst_n) begin
          a_shared_column :
          assert (!(lane_pair[k] && lane_pair[m] && (lane_sel[k] == lane_sel[m])) ||
                  ((lane_ctl[k].round == lane_ctl[m].round) &&
                   (lane_column[k] == lane_column[m])));
        end
      end
    end
  end

  // Product store: each stream on the bank of its index bit 3, from a held half
  logic [1:0]                     store_re;
  logic [1:0][EL_PROD_ADDR_W-1:0] store_raddr;
  logic [1:0][EL_PROD_ADDR_W-1:0] read_addr;
  logic [1:0]                     read_bank;

  assign store_re[0]    = u_pairs.u_store.g_bank[0].re;
  assign store_re[1]    = u_pairs.u_store.g_bank[1].re;
  assign store_raddr[0] = u_pairs.u_store.g_bank[0].raddr;
  assign store_raddr[1] = u_pairs.u_store.g_bank[1].raddr;

  for (genvar p = 0; p < 2; p++) begin : g_store_props
    assign read_addr[p] = store_addr(u_pairs.rd_half[p], u_pairs.rd_index[p]);
    assign read_bank[p] = u_pairs.rd_index[p][3];

    always @(posedge clk) begin
      if (rst_n) begin
        a_store_bank :
        assert (!u_pairs.rd_valid[p] ||
                (store_re[read_bank[p]] && (store_raddr[read_bank[p]] == read_addr[p])));
        a_read_held :
        assert (!u_pairs.rd_valid[p] || held_q[u_pairs.rd_half[p]] ||
                (accept && (det_half == u_pairs.rd_half[p])));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_store_banks :
      assert (!(u_pairs.rd_valid[0] && u_pairs.rd_valid[1]) || (read_bank[0] != read_bank[1]));
    end
  end

  //--------------------------------------------------------------------------
  // Invariants for the induction step

  logic run;
  logic run_half;

  assign run      = u_pairs.u_sched.run;
  assign run_half = u_pairs.u_sched.run_half;

  always @(posedge clk) begin
    if (rst_n) begin
      a_run :
      assert (!run || (held_q[run_half] && (half_age_q[run_half] <= AGE_W'(EL_TAU_LAST)) &&
                       (u_pairs.u_sched.tau == EL_TAU_W'(half_age_q[run_half]))));
      a_both_held :
      assert ((held_q != '1) || (half_age_q[0] - half_age_q[1] >= AGE_W'(EL_TAU_LAST)) ||
              (half_age_q[1] - half_age_q[0] >= AGE_W'(EL_TAU_LAST)));
      a_offer : assert (!offer_q || (run && !held_q[offer_half_q]));
      a_final :
      assert (u_pairs.u_sched.final_on ==
              (stream_on[1] && (stream_base[1] == AGE_W'(LAST_ROUND_START))));
      a_lane_age :
      assert ((lane_age_q == '0) || (lane_age_q >= AGE_W'(EL_TAU_LAST)) ||
              (lane_age_q == half_age_q[lane_half_q[pick_lane]] - AGE_W'(LANE_DELAY + pick_lane)));
      a_issues : assert (issues_q == 2'(pick_valid && (lane_age_q > pick_age)));
      a_lane_pair :
      assert ((pick_ctl.pair == pair_due) &&
              (!pair_due || ({pick_ctl.round, pick_ctl.offset} == pair_slot)));
    end
  end

  for (genvar h = 0; h < EL_HALVES; h++) begin : g_half_inv
    always @(posedge clk) begin
      if (rst_n) begin
        a_held_age :
        assert (!held_q[h] || ((half_age_q[h] != '0) && (half_age_q[h] <= AGE_W'(FREE_AGE))));
        a_held_run :
        assert (!held_q[h] || (half_age_q[h] > AGE_W'(EL_TAU_LAST)) ||
                (run && (run_half == 1'(h))));
      end
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_stream_inv
    logic stream_ok;

    assign stream_ok = held_q[stream_half[p]] && (stream_count[p] != '0) &&
                       (stream_count[p] < EL_STREAM_CNT_W'(EL_STREAM_LEN)) &&
                       (stream_base[p][EL_OFFSET_W-1:0] == '0) &&
                       (stream_base[p][EL_OFFSET_W] == 1'(p)) &&
                       (stream_base[p] <= AGE_W'(LAST_ROUND_START)) &&
                       (stream_index[p] == stream_base[p][SLOT_W-1:EL_OFFSET_W-EL_LANE_W] +
                        EL_STEER_W'(stream_count[p]));

    always @(posedge clk) begin
      if (rst_n) begin
        a_stream_on : assert (!stream_on[p] || stream_ok);
      end
    end

    for (genvar h = 0; h < EL_HALVES; h++) begin : g_due
      logic due;

      assign due = held_q[h] && round_reading(p, half_age_q[h]);

      always @(posedge clk) begin
        if (rst_n) begin
          a_stream_due : assert (!due || (stream_on[p] && (stream_half[p] == 1'(h))));
        end
      end
    end
  end

  for (genvar i = 1; i <= PIPE; i++) begin : g_pipe_inv
    always @(posedge clk) begin
      if (rst_n) begin
        a_pipe :
        assert (accept_d[i] == ((held_q[0] && (half_age_q[0] == AGE_W'(i))) ||
                                (held_q[1] && (half_age_q[1] == AGE_W'(i)))));
        a_pipe_half :
        assert (!accept_d[i] || (held_q[half_d[i]] && (half_age_q[half_d[i]] == AGE_W'(i))));
      end
    end
  end

  for (genvar k = 0; k < EL_LANES; k++) begin : g_lane_inv
    logic has_half;
    logic expect_half;

    always_comb has_half = lane_has_half(k, expect_half);

    always @(posedge clk) begin
      if (rst_n) begin
        a_lane_half : assert (!has_half || (lane_half_q[k] == expect_half));
      end
    end
  end

endmodule
