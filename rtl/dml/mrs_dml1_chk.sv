// DML1 checker

module mrs_dml1_chk
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
#(
  parameter int unsigned RES_DEPTH = 4
) (
  input logic                         clk,
  input logic                         rst_n,
  input logic                         take,
  input logic                         elem_valid,
  input logic                         elem_accept,
  input mrs_elem_t                    elem_data,
  input logic                         load_x,
  input logic          [  BEXP_W-1:0] bexp,
  input logic                         sweep_on,
  input logic          [ STEER_W-1:0] sweep_index,
  input logic          [         2:0] outstanding,
  input logic                         ctx_in_ready,
  input logic                         res_in_ready,
  input logic                         done,
  input logic                         peak_valid,
  input logic                         alloc_valid,
  input logic                         wr_valid,
  input logic          [ STEER_W-1:0] wr_index,
  input mrs_dml_prod_t                wr_data,
  input logic                         req_valid,
  input logic                         req_ready,
  input logic                         rel_valid,
  input mrs_dml1_res_t                result,
  input logic          [        12:0] req_count,
  input logic          [        12:0] req_cap,
  input logic                         tbl_wr,
  input logic          [TBL_ID_W-1:0] tbl_id
);

  // Largest product magnitude that the arithmetic allows
  localparam int R_BOUND = 76313;

  // Largest exponent that the demultiplexer gives
  localparam int DDM_EXP_MAX = 6;

  // The load takes the DDM exponent from the last element, so every element of
  // a row must carry the same value
  logic                        row_open_q;
  logic signed [DDM_EXP_W-1:0] row_exp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_open_q <= 1'b0;
    end else if (elem_accept) begin
      row_open_q <= !elem_data.last;
    end
  end

  always_ff @(posedge clk) begin
    if (elem_accept) begin
      row_exp_q <= elem_data.ddm_exp;
    end
  end

  a_ddm_exp_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    elem_valid && row_open_q |-> elem_data.ddm_exp == row_exp_q);
  a_ddm_exp_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    elem_valid |-> elem_data.ddm_exp <= DDM_EXP_W'(DDM_EXP_MAX));

  // Sweep starts with a slot and room for its context and result
  a_take_slot :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> alloc_valid && !sweep_on);
  a_take_room :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> ctx_in_ready);
  a_res_room :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> res_in_ready);
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 3'(RES_DEPTH));

  // The sweep registers load a cycle after the start, from a row that is still held
  a_row_held :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !elem_accept);
  a_load_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> load_x);
  a_bexp_held :
  assert property (@(posedge clk) disable iff (!rst_n) load_x |-> $stable(bexp));

  // A sweep is 256 vectors in order
  logic               was_live;
  logic               was_take;
  logic               was_on;
  logic               was_wr;
  logic [STEER_W-1:0] was_index;
  logic [STEER_W-1:0] was_wr_index;

  always_ff @(posedge clk) begin
    was_live     <= rst_n;
    was_take     <= take;
    was_on       <= sweep_on;
    was_wr       <= wr_valid;
    was_index    <= sweep_index;
    was_wr_index <= wr_index;
  end

  a_sweep_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    was_live && was_on && sweep_on |-> sweep_index == was_index + 8'd1);
  a_sweep_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
    was_live && was_on && !sweep_on |-> was_index == 8'hFF && !was_take);
  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    was_live && wr_valid && (wr_index != '0) |-> was_wr && (wr_index == was_wr_index + 8'd1));
  a_product_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid |-> (int'(wr_data.i) <= R_BOUND) && (int'(wr_data.i) >= -R_BOUND)
              && (int'(wr_data.q) <= R_BOUND) && (int'(wr_data.q) >= -R_BOUND));

  // Peaks are a sweep apart, so the refinement holds one detection at a time
  int unsigned since_peak;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_peak <= 1000;
    end else if (peak_valid) begin
      since_peak <= 0;
    end else if (since_peak < 1000) begin
      since_peak <= since_peak + 1;
    end
  end

  a_peak_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) peak_valid |-> since_peak >= 200);

  // Every result passes its slot on or gives it back, and the queue takes it
  a_slot_fate :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> req_valid != rel_valid);
  a_req_taken :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_ready);
  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    done |-> !(result.requested && result.capped));
  a_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
    done && result.requested |-> req_count < req_cap);

  // Large tables change only while the unit is idle
  a_table_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    tbl_wr && (tbl_id == TBL_DIRECTION) |-> outstanding == '0 && !sweep_on);

  // Fields that no check reads
  logic unused_fields;

  assign unused_fields = ^{elem_data.value, elem_data.index, elem_data.read_error,
                           elem_data.noise, result.index, result.frac, result.edge_hit};

endmodule
