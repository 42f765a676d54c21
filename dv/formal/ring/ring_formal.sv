// Descriptor ring writer proof harness

module ring_formal
  import mrs_pkg::*;
#(
  localparam int unsigned ENTRY_W = 8
) (
  input logic               clk,
  input logic               reset,
  input logic [        4:0] size_choice,
  input logic               entry_choice,
  input logic [ENTRY_W-1:0] entry_in,
  input logic               summary_in,
  input logic [        2:0] tail_step,
  input logic               req_ready,
  input logic               data_ready,
  input logic               rsp_choice,
  input logic               rsp_error,
  input logic               pick
);

  logic init_q = 1'b1;
  logic rst_n;

  // Reset in the first cycle, and later whenever the solver asks
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q && !reset;

  mrs_wr_if ring_wr ();

  logic               entry_valid;
  logic               entry_ready;
  logic [ENTRY_W-1:0] entry;
  logic               entry_summary;
  logic [        4:0] size_log_q;
  logic [       31:0] tail_q;
  logic               record_response;
  logic               record_error;
  logic               summary_response;
  logic               response_error;
  logic               idle;
  logic               ring_full;
  logic [       31:0] head;
  logic [       31:0] issued_q;
  logic [       31:0] req_seq_q;
  logic [       31:0] data_seq_q;
  logic [       31:0] rsp_seq_q;

  mrs_pcw_ring #(
    .ENTRY_W(ENTRY_W)
  ) u_ring (
    .clk             (clk),
    .rst_n           (rst_n),
    .entry_valid     (entry_valid),
    .entry_ready     (entry_ready),
    .entry           (entry),
    .entry_summary   (entry_summary),
    .ring_size_log   (size_log_q),
    .ring_tail       (tail_q),
    .ring_wr         (ring_wr),
    .record_response (record_response),
    .record_error    (record_error),
    .summary_response(summary_response),
    .response_error  (response_error),
    .idle            (idle),
    .ring_full       (ring_full),
    .head            (head)
  );

  //--------------------------------------------------------------------------
  // Software with the ring size fixed from reset and a tail that moves forward and stays at or
  // below the head

  logic [31:0] size;
  logic [31:0] tail_next;

  assign size      = 32'd1 << size_log_q;
  assign tail_next = tail_q + 32'(tail_step);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      size_log_q <= (size_choice < 5'd4) ? 5'd4 : (size_choice > 5'd16) ? 5'd16 : size_choice;
      tail_q     <= '0;
    end else if ((head - tail_next) < 32'h8000_0000) begin
      tail_q <= tail_next;
    end
  end

  //--------------------------------------------------------------------------
  // Entries offered in order and held until taken. As in the writer, a frame
  // summary goes out alone, once every earlier entry has been answered, and
  // nothing follows it until its own response.

  logic entry_load;
  logic summary_wait_q;
  logic drained_next;

  assign entry_load   = (!entry_valid || entry_ready) && entry_choice && !summary_wait_q
                      && !(entry_ready && entry_summary);
  assign drained_next = (issued_q + 32'(entry_ready)) == (rsp_seq_q + 32'(ring_wr.rsp_valid));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid    <= 1'b0;
      summary_wait_q <= 1'b0;
    end else begin
      if (entry_load) begin
        entry_valid <= 1'b1;
      end else if (entry_ready) begin
        entry_valid <= 1'b0;
      end
      if (entry_ready && entry_summary) begin
        summary_wait_q <= 1'b1;
      end else if (summary_wait_q && drained_next) begin
        summary_wait_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (entry_load) begin
      entry         <= entry_in;
      entry_summary <= summary_in && drained_next;
    end
  end

  //--------------------------------------------------------------------------
  // Memory engine with one response per entry whose request and beat are taken,
  // in issue order

  logic        req_take;
  logic        data_take;
  logic        owed;

  assign req_take  = ring_wr.req_valid && ring_wr.req_ready;
  assign data_take = ring_wr.data_valid && ring_wr.data_ready;
  assign owed      = (req_seq_q != rsp_seq_q) && (data_seq_q != rsp_seq_q);

  assign ring_wr.req_ready  = req_ready;
  assign ring_wr.data_ready = data_ready;
  assign ring_wr.rsp_valid  = rsp_choice && owed;
  assign ring_wr.rsp_error  = rsp_error;
  assign ring_wr.rsp_tag    = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_q   <= '0;
      req_seq_q  <= '0;
      data_seq_q <= '0;
      rsp_seq_q  <= '0;
    end else begin
      issued_q   <= issued_q + 32'(entry_ready);
      req_seq_q  <= req_seq_q + 32'(req_take);
      data_seq_q <= data_seq_q + 32'(data_take);
      rsp_seq_q  <= rsp_seq_q + 32'(ring_wr.rsp_valid);
    end
  end

  // Follow one entry, picked by the solver, from issue to response
  logic               tracked_q;
  logic [       31:0] tracked_seq_q;
  logic [ENTRY_W-1:0] tracked_entry_q;
  logic               tracked_summary_q;
  logic               tracked_req;
  logic               tracked_data;
  logic               tracked_rsp;
  mrs_mreq_t          req;

  assign req          = ring_wr.req;
  assign tracked_req  = tracked_q && req_take && (req_seq_q == tracked_seq_q);
  assign tracked_data = tracked_q && data_take && (data_seq_q == tracked_seq_q);
  assign tracked_rsp  = tracked_q && ring_wr.rsp_valid && (rsp_seq_q == tracked_seq_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
    end else if (!tracked_q && entry_ready && pick) begin
      tracked_q         <= 1'b1;
      tracked_seq_q     <= issued_q;
      tracked_entry_q   <= entry;
      tracked_summary_q <= entry_summary;
    end else if (tracked_rsp) begin
      tracked_q <= 1'b0;
    end
  end

  //--------------------------------------------------------------------------
  // Properties

  always @(posedge clk) begin
    if (rst_n) begin
      // Entry k is written only while k - tail is below the ring size, at slot k mod size
      a_room : assert (!entry_ready || ((issued_q - tail_q) < size));
      a_slot : assert (!tracked_req || (32'(req.entry) == (tracked_seq_q & (size - 1))));
      a_data : assert (!tracked_data || (ring_wr.data[ENTRY_W-1:0] == tracked_entry_q));
      a_single_beat : assert (!ring_wr.data_valid || ring_wr.data_last);

      // Head counts answered entries in order and never passes one still in flight
      a_head_count : assert (head == rsp_seq_q);
      a_head_behind : assert ((issued_q - head) <= size);
      a_head_tracked : assert (!tracked_q || ((tracked_seq_q - head) < 32'h8000_0000));
      a_idle : assert (idle == (issued_q == rsp_seq_q));

      // Each response is reported as the kind of its own entry
      a_response_kind : assert (!tracked_rsp || ((summary_response == tracked_summary_q)
                                                 && (record_response == !tracked_summary_q)
                                                 && (record_error
                                                     == (rsp_error && !tracked_summary_q))));
    end
  end

  //--------------------------------------------------------------------------
  // Invariants for the induction step

  always @(posedge clk) begin
    if (rst_n) begin
      a_issued_match : assert (u_ring.issued_q == issued_q);
      a_req_behind : assert (req_seq_q + 32'(u_ring.req_valid_q) == issued_q);
      a_data_behind : assert (data_seq_q + 32'(u_ring.data_valid_q) == issued_q);
      a_rsp_behind : assert (((issued_q - rsp_seq_q) <= size)
                             && ((req_seq_q - rsp_seq_q) <= size)
                             && ((data_seq_q - rsp_seq_q) <= size));
      a_tail_behind : assert (((issued_q - tail_q) <= size)
                              && ((head - tail_q) <= (issued_q - tail_q)));
      a_tracked_window : assert (!tracked_q || ((tracked_seq_q - rsp_seq_q) < (issued_q - rsp_seq_q)));
      a_tracked_request : assert (!tracked_q || !u_ring.req_valid_q || (req_seq_q != tracked_seq_q)
                                  || (32'(u_ring.req_entry_q) == (tracked_seq_q & (size - 1))));
      a_tracked_beat : assert (!tracked_q || !u_ring.data_valid_q || (data_seq_q != tracked_seq_q)
                               || (u_ring.data_q == tracked_entry_q));
      a_summary_match : assert (u_ring.summary_out_q == summary_wait_q);
      a_summary_alone : assert (!summary_wait_q || (((issued_q - rsp_seq_q) == 32'd1)
                                                     && !entry_valid));
      a_summary_offer : assert (!entry_valid || !entry_summary || (issued_q == rsp_seq_q));
      a_tracked_kind : assert (!tracked_q || (tracked_summary_q == summary_wait_q));
      a_size_range : assert ((size_log_q >= 5'd4) && (size_log_q <= 5'd16));
      a_masks : assert ((u_ring.size_mask_q == '1) || (u_ring.size_mask_q == ~(size - 1)));
      a_index_mask : assert ((u_ring.size_mask_q == '1)
                             || (32'(u_ring.index_mask_q) == size - 1));
      a_mask_fresh : assert ((u_ring.size_mask_q != '1) || (issued_q == '0));
    end
  end

endmodule
