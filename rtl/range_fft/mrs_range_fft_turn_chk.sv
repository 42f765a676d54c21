// Range FFT corner turn checker

module mrs_range_fft_turn_chk
  import mrs_pkg::*;
(
  input logic            clk,
  input logic            rst_n,
  input logic            en,
  input logic            out_valid,
  input logic            out_keep,
  input logic            chirp_start,
  input logic            write_half,
  input logic      [1:0] half_busy,
  input logic            beat_push,
  input logic            data_in_ready,
  input logic            req_valid,
  input logic            req_ready,
  input mrs_mreq_t       req,
  input logic            data_valid,
  input logic            data_ready,
  input logic            data_last,
  input logic            rsp_valid,
  input logic            order_valid,
  input logic            done,
  input logic      [5:0] outstanding0,
  input logic      [5:0] outstanding1,
  input logic            done_slot,
  input logic            job_pop,
  input logic            job_chirp,
  input logic            job_bfp,
  input logic            pack_busy,
  input logic            pack_beat_push,
  input logic            word_unit,
  input logic            pack_unit_push,
  input logic      [2:0] data_count,
  input logic      [2:0] beats_reserved
);

  logic [1:0] beat_index;

  // Count beats within a unit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_index <= '0;
    end else if (data_valid && data_ready) begin
      beat_index <= beat_index + 1'b1;
    end
  end

  // Never write into a half that waits to be drained
  a_write_free_half :
  assert property (@(posedge clk) disable iff (!rst_n)
    en && out_valid && out_keep && !chirp_start |-> !half_busy[write_half]);
  a_chirp_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    en && chirp_start |-> !half_busy[write_half]);

  // Beats always find room, and every fourth beat ends a unit
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> data_in_ready);
  a_last_fourth :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_valid |-> (data_last == (beat_index == 2'd3)));

  // The drain and the packer never fill the queues in the same cycle, and a
  // 16-bit chirp or a frame end starts only behind an empty packer
  a_one_beat_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(beat_push && pack_beat_push));
  a_one_unit_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(word_unit && pack_unit_push));
  a_pack_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_pop && !(job_chirp && job_bfp) |-> !pack_busy);
  a_reserved_room :
  assert property (@(posedge clk) disable iff (!rst_n) ({1'b0, data_count} + {1'b0, beats_reserved}) <= 4'd4);
  a_pack_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) pack_beat_push |-> data_in_ready);

  // Requests hold until taken and carry only their own fields
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
    req
  ));
  a_req_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> (req.range == '0) && (req.doppler == '0) && (req.group == '0)
                  && (req.entry == '0) && (req.tag == '0));

  // Responses only for units in flight
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> order_valid);

  // A frame is done only with none of its writes in flight
  a_done_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    done |-> ((done_slot ? outstanding1 : outstanding0) == '0));

endmodule
