// CFAR list harness properties for simulation

module cfar_sva
  import mrs_pkg::*;
#(
  parameter int unsigned CELLS = 6,
  parameter int unsigned LEN_W = DET_IDX_W + 1
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic                 list_wr,
  input logic [    LEN_W-1:0] written,
  input logic [    LEN_W-1:0] length,
  input logic [DET_CNT_W-1:0] found,
  input logic [DET_CNT_W-1:0] total,
  input logic [DET_CNT_W-1:0] drops,
  input logic                 cell_hit,
  input logic                 first_pass,
  input logic                 final_pass,
  input logic                 cell_keep,
  input logic                 stage_done,
  input logic                 aborted,
  input logic [         31:0] hits,
  input logic [         31:0] kept,
  input logic                 det_pop,
  input logic                 end_pop,
  input mrs_det_msg_t         det_out,
  input logic [    LEN_W-1:0] sent,
  input mrs_det_t             shadow_entry
);

  // Never more than the list size kept
  a_list_bound : assert property (@(posedge clk) disable iff (!rst_n)
    list_wr |-> 32'(written) < DET_MAX);
  a_length_bound : assert property (@(posedge clk) disable iff (!rst_n) 32'(length) <= DET_MAX);

  // First pass keeps the first hits, the final pass the highest keys
  a_first_keep : assert property (@(posedge clk) disable iff (!rst_n)
    cell_hit && first_pass |-> list_wr == (32'(found) < DET_MAX));
  a_final_keep : assert property (@(posedge clk) disable iff (!rst_n)
    cell_hit && final_pass |-> list_wr == cell_keep);

  // End of the stage with every hit counted, the kept entries written and the rest dropped
  a_done_total : assert property (@(posedge clk) disable iff (!rst_n)
    stage_done && !aborted |-> 32'(total) == hits);
  a_done_kept : assert property (@(posedge clk) disable iff (!rst_n)
    stage_done && !aborted |-> 32'(written) == kept && 32'(length) == kept);
  a_done_drops : assert property (@(posedge clk) disable iff (!rst_n)
    stage_done |-> drops == total - DET_CNT_W'(length));
  a_done_aborted : assert property (@(posedge clk) disable iff (!rst_n)
    stage_done && aborted |-> total == '0 && length == '0);

  // Written entries streamed in order, then one end marker with the counts
  a_stream_entry : assert property (@(posedge clk) disable iff (!rst_n)
    det_pop && !det_out.is_end |-> sent < length && det_out.det == shadow_entry);
  a_stream_end : assert property (@(posedge clk) disable iff (!rst_n)
    end_pop |-> sent == length && det_out.total == total && det_out.drops == drops);

endmodule

bind cfar_formal cfar_sva #(
  .CELLS(CELLS),
  .LEN_W(LEN_W)
) u_sva (
  .clk         (clk),
  .rst_n       (rst_n),
  .list_wr     (u_cfar.list_wr),
  .written     (u_cfar.written),
  .length      (u_cfar.length),
  .found       (u_cfar.found),
  .total       (u_cfar.total),
  .drops       (u_cfar.drops),
  .cell_hit    (u_cfar.cell_hit),
  .first_pass  (u_cfar.u_pass.first_pass),
  .final_pass  (u_cfar.u_pass.final_pass),
  .cell_keep   (keep[cell_row]),
  .stage_done  (stage.done),
  .aborted     (aborted_q),
  .hits        (hits),
  .kept        (kept),
  .det_pop     (det_pop),
  .end_pop     (end_pop),
  .det_out     (det_out),
  .sent        (sent_q),
  .shadow_entry(shadow_q[sent_q[DET_IDX_W-1:0]])
);
