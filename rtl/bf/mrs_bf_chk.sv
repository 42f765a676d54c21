// Beamformer checker

module mrs_bf_chk
  import mrs_pkg::*;
#(
  parameter int unsigned RES_DEPTH = 4,
  parameter int unsigned CNT_W = 3
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic                  angle_start,
  input logic                  elem_valid,
  input logic                  elem_ready,
  input mrs_elem_t             elem_data,
  input logic      [      1:0] full,
  input logic                  go,
  input logic                  peak_valid,
  input logic                  el_valid,
  input logic                  snr_valid,
  input logic      [CNT_W-1:0] jobs,
  input logic      [CNT_W-1:0] job_count,
  input logic      [CNT_W-1:0] el_count,
  input logic      [CNT_W-1:0] res_count
);

  localparam int unsigned ELEMS = N_AZ + N_EL;
  localparam int unsigned INDEX_W = $clog2(ELEMS);

  // Largest exponent that the demultiplexer gives
  localparam int DDM_EXP_MAX = 6;

  logic        [  INDEX_W-1:0] expect_index_q;
  logic                        row_open_q;
  logic signed [DDM_EXP_W-1:0] row_exp_q;

  // Track the element index of the incoming row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_index_q <= '0;
    end else if (elem_valid && elem_ready) begin
      expect_index_q <= elem_data.last ? '0 : expect_index_q + 1'b1;
    end
  end

  // Track the DDM exponent of the row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_open_q <= 1'b0;
    end else if (elem_valid && elem_ready) begin
      row_open_q <= !elem_data.last;
    end
  end

  always_ff @(posedge clk) begin
    if (elem_valid && elem_ready) begin
      row_exp_q <= elem_data.ddm_exp;
    end
  end

  // Elements arrive in index order with last on element 71
  a_elem_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    elem_valid |-> elem_data.index == expect_index_q);
  a_elem_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    elem_valid |-> elem_data.last == (elem_data.index == INDEX_W'(ELEMS - 1)));

  // The unit takes the DDM exponent from the last element, so every element of
  // a row must carry the same value
  a_ddm_exp_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    elem_valid && row_open_q |-> elem_data.ddm_exp == row_exp_q);
  a_ddm_exp_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    elem_valid |-> elem_data.ddm_exp <= DDM_EXP_W'(DDM_EXP_MAX));

  // Results in flight never exceed the result buffer
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(jobs) + 32'(res_count) <= RES_DEPTH);

  // Side buffers neither overflow nor run dry
  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) go |-> job_count != CNT_W'(RES_DEPTH));
  a_job_present :
  assert property (@(posedge clk) disable iff (!rst_n) peak_valid |-> job_count != '0);
  a_el_room :
  assert property (@(posedge clk) disable iff (!rst_n) el_valid |-> el_count != CNT_W'(RES_DEPTH));
  a_el_present :
  assert property (@(posedge clk) disable iff (!rst_n) snr_valid |-> el_count != '0);
  a_res_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    snr_valid |-> res_count != CNT_W'(RES_DEPTH));

  // A new angle stage finds the unit empty
  a_idle_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    angle_start |-> full == '0 && jobs == '0 && res_count == '0);

  // Fields that no check reads
  logic unused_fields;

  assign unused_fields = ^{elem_data.value, elem_data.read_error, elem_data.noise};

endmodule
