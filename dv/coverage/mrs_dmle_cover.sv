// Elevation DML cover points

module mrs_dmle_cover
  import mrs_pkg::*;
(
  input logic                clk,
  input logic                rst_n,

  // Frame admission and slot contexts
  input logic                admit,
  input logic                admit_slot,
  input logic [1:0]          ctx_dmle,
  input logic [EL_LEN_W-1:0] ctx_len   [2],
  input logic [1:0]          slot_busy,

  // Angle stage and the results on their way to the point-cloud writer
  input logic                angle_start,
  input logic                angle_slot,
  input logic                res_valid,
  input logic                res_ready,
  input mrs_dmle_res_t       res_data
);

  logic admit_q;
  logic admit_slot_q;
  logic angle_slot_q;
  logic admitted_on_q;
  logic result;
  logic computed;
  logic skipped;
  logic last_computed_q;
  logic skip_after_computed_q;

  // Read the context of an admitted frame in the cycle after the admission
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admit_q      <= 1'b0;
      admit_slot_q <= 1'b0;
      angle_slot_q <= 1'b0;
    end else begin
      admit_q      <= admit;
      admit_slot_q <= admit_slot;
      if (angle_start) angle_slot_q <= angle_slot;
    end
  end

  assign admitted_on_q = admit_q && ctx_dmle[admit_slot_q];

  // Sort the results of a frame with the feature on into computed and skipped
  assign result   = res_valid && res_ready && ctx_dmle[angle_slot_q];
  assign computed = result && (res_data.count != 2'd0);
  assign skipped  = result && (res_data.count == 2'd0);

  // Track a skipped result that follows a computed one in the same frame
  always_ff @(posedge clk) begin
    if (!rst_n || angle_start) begin
      last_computed_q       <= 1'b0;
      skip_after_computed_q <= 1'b0;
    end else if (result) begin
      last_computed_q       <= computed;
      skip_after_computed_q <= skipped && last_computed_q;
    end
  end

  // Setting of each admitted frame
  dmle_admitted_on: cover property (@(posedge clk) disable iff (!rst_n)
    admitted_on_q);

  dmle_admitted_off: cover property (@(posedge clk) disable iff (!rst_n)
    admit_q && !ctx_dmle[admit_slot_q]);

  // Every element count of a frame with the feature on
  dmle_len_3: cover property (@(posedge clk) disable iff (!rst_n)
    admitted_on_q && (ctx_len[admit_slot_q] == EL_LEN_W'(3)));

  dmle_len_4: cover property (@(posedge clk) disable iff (!rst_n)
    admitted_on_q && (ctx_len[admit_slot_q] == EL_LEN_W'(4)));

  dmle_len_5: cover property (@(posedge clk) disable iff (!rst_n)
    admitted_on_q && (ctx_len[admit_slot_q] == EL_LEN_W'(5)));

  dmle_len_6: cover property (@(posedge clk) disable iff (!rst_n)
    admitted_on_q && (ctx_len[admit_slot_q] == EL_LEN_W'(6)));

  dmle_len_7: cover property (@(posedge clk) disable iff (!rst_n)
    admitted_on_q && (ctx_len[admit_slot_q] == EL_LEN_W'(7)));

  dmle_len_8: cover property (@(posedge clk) disable iff (!rst_n)
    admitted_on_q && (ctx_len[admit_slot_q] == EL_LEN_W'(8)));

  // Results with one and two targets, and a single target at an edge
  el_count_1: cover property (@(posedge clk) disable iff (!rst_n)
    result && (res_data.count == 2'd1));

  el_count_2: cover property (@(posedge clk) disable iff (!rst_n)
    result && (res_data.count == 2'd2));

  el_edge: cover property (@(posedge clk) disable iff (!rst_n)
    result && res_data.edge_hit);

  // A skipped detection with computed ones right before and after it
  skipped_between_computed: cover property (@(posedge clk) disable iff (!rst_n)
    computed && skip_after_computed_q);

  // Two frames in flight with the feature on in one and off in the other
  dmle_change_in_flight: cover property (@(posedge clk) disable iff (!rst_n)
    (slot_busy == 2'b11) && (ctx_dmle[0] != ctx_dmle[1]));

endmodule
