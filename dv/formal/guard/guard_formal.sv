// AXI port guard proof harness

module guard_formal
  import mrs_pkg::*;
#(
  localparam int unsigned LIMIT = MAX_RD_OUTSTANDING,
  localparam int unsigned COUNT_W = 8,
  localparam int unsigned ORDER_W = 8
) (
  input logic                  clk,
  input logic                  block_reset,
  input logic                  port_reset,

  // Engine side
  input logic                  ar_choice,
  input logic [  AXI_ID_W-1:0] ar_id,
  input logic [AXI_ADDR_W-1:0] ar_addr,
  input logic [ AXI_LEN_W-1:0] ar_len,
  input logic                  aw_choice,
  input logic [  AXI_ID_W-1:0] aw_id,
  input logic [AXI_ADDR_W-1:0] aw_addr,
  input logic [ AXI_LEN_W-1:0] aw_len,
  input logic                  w_valid,
  input logic [AXI_DATA_W-1:0] w_data,

  // Interconnect side
  input logic                  arready,
  input logic                  awready,
  input logic                  wready,
  input logic                  r_choice,
  input logic [  AXI_ID_W-1:0] rid,
  input logic [AXI_DATA_W-1:0] rdata,
  input logic [           1:0] rresp,
  input logic                  rlast,
  input logic                  b_choice,
  input logic [  AXI_ID_W-1:0] bid,
  input logic [           1:0] bresp,

  // Write burst to follow
  input logic                  pick
);

  logic init_q = 1'b1;
  logic rst_n;
  logic axi_rst_n;

  // Both resets in the first cycle, and later whenever the solver asks
  always_ff @(posedge clk) init_q <= 1'b0;
  assign axi_rst_n = !init_q && !port_reset;
  assign rst_n     = axi_rst_n && !block_reset;

  mrs_axi_if axi ();

  logic                  ar_valid;
  logic                  ar_ready;
  logic                  aw_valid;
  logic                  aw_ready;
  logic                  w_ready;
  logic                  r_valid;
  logic [  AXI_ID_W-1:0] r_id;
  logic [AXI_DATA_W-1:0] r_data;
  logic                  r_error;
  logic                  r_last;
  logic                  b_valid;
  logic [  AXI_ID_W-1:0] b_id;
  logic                  b_error;

  mrs_mem_guard u_guard (
    .clk      (clk),
    .rst_n    (rst_n),
    .axi_rst_n(axi_rst_n),
    .ar_valid (ar_valid),
    .ar_ready (ar_ready),
    .ar_id    (ar_id),
    .ar_addr  (ar_addr),
    .ar_len   (ar_len),
    .aw_valid (aw_valid),
    .aw_ready (aw_ready),
    .aw_id    (aw_id),
    .aw_addr  (aw_addr),
    .aw_len   (aw_len),
    .w_valid  (w_valid),
    .w_ready  (w_ready),
    .w_data   (w_data),
    .r_valid  (r_valid),
    .r_id     (r_id),
    .r_data   (r_data),
    .r_error  (r_error),
    .r_last   (r_last),
    .b_valid  (b_valid),
    .b_id     (b_id),
    .b_error  (b_error),
    .axi      (axi)
  );

  //--------------------------------------------------------------------------
  // Engine with at most 32 reads and 32 writes that it still waits for, counted
  // from its own reset

  logic [COUNT_W-1:0] engine_reads_q;
  logic [COUNT_W-1:0] engine_writes_q;

  assign ar_valid = ar_choice && (32'(engine_reads_q) < LIMIT);
  assign aw_valid = aw_choice && (32'(engine_writes_q) < LIMIT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_reads_q  <= '0;
      engine_writes_q <= '0;
    end else begin
      engine_reads_q  <= engine_reads_q + COUNT_W'(ar_valid && ar_ready)
                       - COUNT_W'(r_valid && r_last);
      engine_writes_q <= engine_writes_q + COUNT_W'(aw_valid && aw_ready) - COUNT_W'(b_valid);
    end
  end

  //--------------------------------------------------------------------------
  // Interconnect that answers only what it was asked and drops everything in its reset

  logic               ar_hs;
  logic               aw_hs;
  logic               w_hs;
  logic               r_hs;
  logic               b_hs;
  logic               w_burst_end;
  logic [COUNT_W-1:0] axi_reads_q;
  logic [COUNT_W-1:0] axi_writes_q;
  logic [COUNT_W-1:0] bursts_done_q;

  assign axi.arready = arready;
  assign axi.awready = awready;
  assign axi.wready  = wready;
  assign axi.rvalid  = r_choice && (axi_reads_q != '0);
  assign axi.rid     = rid;
  assign axi.rdata   = rdata;
  assign axi.rresp   = rresp;
  assign axi.rlast   = rlast;
  assign axi.bvalid  = b_choice && (bursts_done_q != '0);
  assign axi.bid     = bid;
  assign axi.bresp   = bresp;

  assign ar_hs       = axi.arvalid && axi.arready;
  assign aw_hs       = axi.awvalid && axi.awready;
  assign w_hs        = axi.wvalid && axi.wready;
  assign r_hs        = axi.rvalid && axi.rready;
  assign b_hs        = axi.bvalid && axi.bready;
  assign w_burst_end = w_hs && axi.wlast;

  // Bursts with address and every beat taken, not yet answered
  logic [ORDER_W-1:0] aw_seq_q;
  logic [ORDER_W-1:0] w_seq_q;
  logic [ORDER_W-1:0] b_seq_q;
  logic [ORDER_W-1:0] aw_seq_next;
  logic [ORDER_W-1:0] w_seq_next;
  logic [ORDER_W-1:0] b_seq_next;
  logic [ORDER_W-1:0] complete_next;

  assign aw_seq_next   = aw_seq_q + ORDER_W'(aw_hs);
  assign w_seq_next    = w_seq_q + ORDER_W'(w_burst_end);
  assign b_seq_next    = b_seq_q + ORDER_W'(b_hs);
  assign complete_next = (ORDER_W'(aw_seq_next - w_seq_next) < ORDER_W'(1 << (ORDER_W - 1)))
                       ? w_seq_next : aw_seq_next;

  always_ff @(posedge clk) begin
    if (!axi_rst_n) begin
      axi_reads_q   <= '0;
      axi_writes_q  <= '0;
      bursts_done_q <= '0;
      aw_seq_q      <= '0;
      w_seq_q       <= '0;
      b_seq_q       <= '0;
    end else begin
      axi_reads_q   <= axi_reads_q + COUNT_W'(ar_hs) - COUNT_W'(r_hs && axi.rlast);
      axi_writes_q  <= axi_writes_q + COUNT_W'(aw_hs) - COUNT_W'(b_hs);
      aw_seq_q      <= aw_seq_next;
      w_seq_q       <= w_seq_next;
      b_seq_q       <= b_seq_next;
      bursts_done_q <= COUNT_W'(complete_next - b_seq_next);
    end
  end

  //--------------------------------------------------------------------------
  // W beats follow the write addresses in order, and WLAST ends each burst

  logic [AXI_LEN_W-1:0] beat_q;
  logic                 tracked_q;
  logic [  ORDER_W-1:0] tracked_seq_q;
  logic [AXI_LEN_W-1:0] tracked_len_q;
  logic [  ORDER_W-1:0] w_ahead;

  // Bursts whose address is accepted or on the port and whose beats are not all out
  assign w_ahead = aw_seq_q + ORDER_W'(axi.awvalid) - w_seq_q;

  always_ff @(posedge clk) begin
    if (!axi_rst_n) begin
      beat_q <= '0;
    end else if (w_hs) begin
      beat_q <= axi.wlast ? '0 : beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!axi_rst_n) begin
      tracked_q <= 1'b0;
    end else if (!tracked_q && aw_hs && pick && (w_ahead != '0)
                 && !(w_burst_end && (w_seq_q == aw_seq_q))) begin
      tracked_q     <= 1'b1;
      tracked_seq_q <= aw_seq_q;
      tracked_len_q <= axi.awlen;
    end else if (tracked_q && w_burst_end && (w_seq_q == tracked_seq_q)) begin
      tracked_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (axi_rst_n) begin
      a_w_after_address : assert (!w_hs || (w_ahead != '0));
      a_w_ahead : assert (32'(w_ahead) <= LIMIT + 1);
      a_wlast_presented : assert (!w_hs || (w_seq_q != aw_seq_q)
                                  || (axi.wlast == (beat_q == axi.awlen)));
      a_wlast_tracked : assert (!w_hs || !tracked_q || (w_seq_q != tracked_seq_q)
                                || (axi.wlast == (beat_q == tracked_len_q)));
    end
  end

  //--------------------------------------------------------------------------
  // Outstanding counts and the port reset

  always @(posedge clk) begin
    a_port_reset : assert (axi_rst_n || !(axi.arvalid || axi.awvalid || axi.wvalid
                                           || axi.rready || axi.bready));
    if (axi_rst_n) begin
      a_reads_max : assert (32'(axi_reads_q) <= LIMIT);
      a_writes_max : assert (32'(axi_writes_q) <= LIMIT);
      a_fixed_fields : assert ((axi.arsize == 3'd5) && (axi.awsize == 3'd5)
                               && (axi.arburst == 2'b01) && (axi.awburst == 2'b01));
    end
  end

  // Requests on the port hold still until accepted
  logic                  ar_wait_q;
  logic                  aw_wait_q;
  logic                  w_wait_q;
  logic [  AXI_ID_W-1:0] arid_q;
  logic [AXI_ADDR_W-1:0] araddr_q;
  logic [ AXI_LEN_W-1:0] arlen_q;
  logic [  AXI_ID_W-1:0] awid_q;
  logic [AXI_ADDR_W-1:0] awaddr_q;
  logic [ AXI_LEN_W-1:0] awlen_q;
  logic [AXI_DATA_W-1:0] wdata_q;
  logic [AXI_STRB_W-1:0] wstrb_q;
  logic                  wlast_q;

  always_ff @(posedge clk) begin
    ar_wait_q <= axi_rst_n && axi.arvalid && !axi.arready;
    aw_wait_q <= axi_rst_n && axi.awvalid && !axi.awready;
    w_wait_q  <= axi_rst_n && axi.wvalid && !axi.wready;
    arid_q    <= axi.arid;
    araddr_q  <= axi.araddr;
    arlen_q   <= axi.arlen;
    awid_q    <= axi.awid;
    awaddr_q  <= axi.awaddr;
    awlen_q   <= axi.awlen;
    wdata_q   <= axi.wdata;
    wstrb_q   <= axi.wstrb;
    wlast_q   <= axi.wlast;
  end

  always @(posedge clk) begin
    if (axi_rst_n) begin
      a_ar_held : assert (!ar_wait_q || (axi.arvalid && (axi.arid == arid_q)
                                         && (axi.araddr == araddr_q) && (axi.arlen == arlen_q)));
      a_aw_held : assert (!aw_wait_q || (axi.awvalid && (axi.awid == awid_q)
                                         && (axi.awaddr == awaddr_q) && (axi.awlen == awlen_q)));
      a_w_held : assert (!w_wait_q || (axi.wvalid && (axi.wdata == wdata_q)
                                       && (axi.wstrb == wstrb_q) && (axi.wlast == wlast_q)));
    end
  end

  //--------------------------------------------------------------------------
  // After a block reset, what was owed before it is finished at the port, and no
  // response from before it reaches a client

  logic [COUNT_W-1:0] old_reads_q;
  logic [COUNT_W-1:0] old_writes_q;
  logic [COUNT_W-1:0] old_bursts_q;
  logic               old_ar_q;
  logic               old_aw_q;
  logic               old_beat_q;
  logic               stale_r_q;
  logic               stale_b_q;
  logic               in_reset_q;
  logic               recovering_q;
  logic               recovered_q;
  logic               nothing_old;
  logic [COUNT_W-1:0] reads_next;
  logic [COUNT_W-1:0] writes_next;

  assign nothing_old = (old_reads_q == '0) && (old_writes_q == '0) && (old_bursts_q == '0);
  assign reads_next  = axi_reads_q + COUNT_W'(ar_hs) - COUNT_W'(r_hs && axi.rlast);
  assign writes_next = axi_writes_q + COUNT_W'(aw_hs) - COUNT_W'(b_hs);

  always_ff @(posedge clk) begin
    if (!axi_rst_n) begin
      old_reads_q  <= '0;
      old_writes_q <= '0;
      old_bursts_q <= '0;
      old_ar_q     <= 1'b0;
      old_aw_q     <= 1'b0;
      old_beat_q   <= 1'b0;
      stale_r_q    <= 1'b0;
      stale_b_q    <= 1'b0;
      in_reset_q   <= 1'b0;
      recovering_q <= 1'b0;
      recovered_q  <= 1'b0;
    end else begin
      in_reset_q   <= !rst_n;
      recovering_q <= !rst_n || (recovering_q && !nothing_old);
      recovered_q  <= rst_n && recovering_q && nothing_old;
      stale_r_q <= r_hs && (!rst_n || (old_reads_q != '0));
      stale_b_q <= b_hs && (!rst_n || (old_writes_q != '0));
      if (!rst_n) begin
        old_ar_q     <= axi.arvalid && !axi.arready;
        old_aw_q     <= axi.awvalid && !axi.awready;
        old_beat_q   <= axi.wvalid && !axi.wready;
        old_reads_q  <= reads_next + COUNT_W'(axi.arvalid && !axi.arready);
        old_writes_q <= writes_next + COUNT_W'(axi.awvalid && !axi.awready);
        old_bursts_q <= COUNT_W'(ORDER_W'(aw_seq_next - w_seq_next))
                      + COUNT_W'(axi.awvalid && !axi.awready);
      end else begin
        if (ar_hs) old_ar_q <= 1'b0;
        if (aw_hs) old_aw_q <= 1'b0;
        if (w_hs) old_beat_q <= 1'b0;
        old_reads_q  <= old_reads_q - COUNT_W'(r_hs && axi.rlast && (old_reads_q != '0));
        old_writes_q <= old_writes_q - COUNT_W'(b_hs && (old_writes_q != '0));
        old_bursts_q <= old_bursts_q - COUNT_W'(w_burst_end && (old_bursts_q != '0));
      end
    end
  end

  always @(posedge clk) begin
    if (axi_rst_n) begin
      a_no_new_read : assert (!ar_hs || !rst_n || old_ar_q || (old_reads_q == '0));
      a_no_new_write : assert (!aw_hs || !rst_n || old_aw_q
                               || ((old_writes_q == '0) && (old_bursts_q == '0)));
      a_filler : assert (!w_hs || old_beat_q || !(in_reset_q || (old_bursts_q != '0))
                         || ((axi.wstrb == '0) && (axi.wdata == '0)));
      a_recovered : assert (!recovered_q || !rst_n || (ar_ready && aw_ready));
      a_no_stale_read : assert (!r_valid || !stale_r_q);
      a_no_stale_write : assert (!b_valid || !stale_b_q);
    end
  end

  //--------------------------------------------------------------------------
  // Invariants for the induction step

  localparam int unsigned OWED = MAX_WR_OUTSTANDING;
  localparam int unsigned OWED_PTR_W = $clog2(OWED);

  logic                  last_pending;
  logic [   ORDER_W-1:0] owed_bursts;
  logic [   ORDER_W-1:0] tracked_ahead;
  logic [OWED_PTR_W-1:0] tracked_entry;
  logic [OWED_PTR_W-1:0] newest_entry;
  logic                  settled;

  assign last_pending  = u_guard.wvalid_q && u_guard.wlast_q;
  assign owed_bursts   = ORDER_W'(u_guard.owed_count) + ORDER_W'(last_pending);
  assign tracked_ahead = tracked_seq_q - w_seq_q - ORDER_W'(last_pending);
  assign tracked_entry = u_guard.u_owed_fifo.rd_ptr + OWED_PTR_W'(tracked_ahead);
  assign newest_entry  = u_guard.u_owed_fifo.wr_ptr - 1'b1;
  assign settled       = rst_n && !u_guard.drain_q;

  always @(posedge clk) begin
    if (axi_rst_n) begin
      // Counts of the guard against those seen at the port
      a_ready_up : assert (u_guard.ready_q || ((axi_reads_q == '0) && (axi_writes_q == '0)
                                               && !u_guard.arvalid_q && !u_guard.awvalid_q
                                               && !u_guard.wvalid_q && !u_guard.owed_valid
                                               && (aw_seq_q == w_seq_q) && (aw_seq_q == b_seq_q)));
      a_reads_count : assert (32'(u_guard.reads_q) == 32'(axi_reads_q) + 32'(u_guard.arvalid_q));
      a_writes_count : assert (32'(u_guard.writes_q)
                               == 32'(axi_writes_q) + 32'(u_guard.awvalid_q));
      a_guard_max : assert ((32'(u_guard.reads_q) <= LIMIT) && (32'(u_guard.writes_q) <= LIMIT));
      a_writes_seq : assert (axi_writes_q == COUNT_W'(ORDER_W'(aw_seq_q - b_seq_q)));
      a_b_after_w : assert (32'(ORDER_W'(w_seq_q - b_seq_q)) <= LIMIT + 1);
      a_done_count : assert (32'(bursts_done_q)
                             == ((32'(ORDER_W'(aw_seq_q - w_seq_q)) <= LIMIT)
                                 ? 32'(ORDER_W'(w_seq_q - b_seq_q))
                                 : 32'(ORDER_W'(aw_seq_q - b_seq_q))));
      a_owed_bursts : assert (owed_bursts == w_ahead);
      a_owed_range : assert ((32'(u_guard.owed_count) <= OWED)
                             && (u_guard.u_owed_fifo.wr_ptr
                                 == u_guard.u_owed_fifo.rd_ptr + OWED_PTR_W'(u_guard.owed_count)));

      // Engine view, from its own reset
      a_engine_max : assert ((32'(engine_reads_q) <= LIMIT) && (32'(engine_writes_q) <= LIMIT));
      a_engine_reads : assert (settled
                               ? (32'(engine_reads_q) == 32'(u_guard.reads_q)
                                  + 32'(u_guard.u_ar_slice.skid_valid_q)
                                  + 32'(u_guard.r_valid_q && u_guard.r_last_q))
                               : (!u_guard.drain_q || (engine_reads_q == '0)));
      a_engine_writes : assert (settled
                                ? (32'(engine_writes_q) == 32'(u_guard.writes_q)
                                   + 32'(u_guard.u_aw_slice.skid_valid_q)
                                   + 32'(u_guard.b_valid_q))
                                : (!u_guard.drain_q || (engine_writes_q == '0)));
      a_skid_draining : assert (!u_guard.drain_q || !(u_guard.u_ar_slice.skid_valid_q
                                                     || u_guard.u_aw_slice.skid_valid_q));
      a_skid_behind : assert ((!u_guard.u_ar_slice.skid_valid_q || u_guard.arvalid_q)
                              && (!u_guard.u_aw_slice.skid_valid_q || u_guard.awvalid_q));

      // Beat position of the oldest owed burst
      a_beat_index : assert (32'(u_guard.w_index_q)
                             == (last_pending ? 0 : 32'(beat_q) + 32'(u_guard.wvalid_q)));
      a_pending_owed : assert (!u_guard.wvalid_q || u_guard.wlast_q || u_guard.owed_valid);
      a_beat_idle : assert (u_guard.owed_valid || (u_guard.w_index_q == '0));
      a_beat_room : assert (!u_guard.owed_valid || last_pending
                            || (u_guard.w_index_q <= u_guard.owed_len));
      a_tracked_owed : assert (!tracked_q || (ORDER_W'(tracked_seq_q - w_seq_q) < w_ahead));
      a_tracked_len : assert (!tracked_q
                              || (((tracked_seq_q == w_seq_q) && last_pending)
                                  ? (beat_q == tracked_len_q)
                                  : (u_guard.u_owed_fifo.mem[tracked_entry] == tracked_len_q)));
      a_presented_len : assert (!u_guard.awvalid_q || (w_ahead == '0)
                                || (((w_ahead == ORDER_W'(1)) && last_pending)
                                    ? (beat_q == axi.awlen)
                                    : (u_guard.u_owed_fifo.mem[newest_entry] == axi.awlen)));

      // Old requests and beats exist only while the guard drains
      a_old_settled : assert (!settled || ((old_reads_q == '0) && (old_writes_q == '0)
                                           && (old_bursts_q == '0) && !old_ar_q && !old_aw_q
                                           && !old_beat_q));
      a_old_draining : assert (!u_guard.drain_q
                               || ((32'(old_reads_q) == 32'(u_guard.reads_q))
                                   && (32'(old_writes_q) == 32'(u_guard.writes_q))
                                   && (ORDER_W'(old_bursts_q) == w_ahead)
                                   && (old_ar_q == u_guard.arvalid_q)
                                   && (old_aw_q == u_guard.awvalid_q)));
      a_old_beat : assert (!u_guard.drain_q
                           || ((!old_beat_q || u_guard.wvalid_q)
                               && (!u_guard.wvalid_q || old_beat_q || (u_guard.wstrb_q == '0))));
      a_filler_draining : assert ((u_guard.wstrb_q != '0) || u_guard.drain_q || !rst_n
                                  || !u_guard.wvalid_q);

      // Strobe register all set or all clear, zero data with clear strobes
      a_strobe_whole : assert ((u_guard.wstrb_q == '0) || (u_guard.wstrb_q == '1));
      a_filler_zero : assert ((u_guard.wstrb_q != '0) || (u_guard.wdata_q == '0));
    end
  end

endmodule
