// Cube memory engine

module mrs_mem
  import mrs_pkg::*;
  import mrs_mem_pkg::*;
(
  input logic             clk,
  input logic             rst_n,
  input logic             axi_rst_n,
        mrs_cfg_if.unit   cfg,
        mrs_wr_if.engine  rc_wr,
        mrs_rd_if.engine  tile_rd,
        mrs_wr_if.engine  dc_wr,
        mrs_rd_if.engine  snap_rd,
        mrs_wr_if.engine  ring_wr,
        mrs_evt_if.mem    evt,
        mrs_axi_if.master axi,
        mrs_sig_if.mem    sig
);

  // Port indices on each side
  localparam int unsigned N_READ = 2;
  localparam int unsigned N_WRITE = 3;
  localparam int unsigned WRITE_SEL_W = $clog2(N_WRITE);
  localparam logic [AXI_ID_W-1:0] READ_ID[N_READ] = '{ID_TILE_READ, ID_SNAP_READ};
  localparam logic [AXI_ID_W-1:0] WRITE_ID[N_WRITE] = '{ID_RC_WRITE, ID_DC_WRITE, ID_RING_WRITE};
  localparam int unsigned READ_TILE = 0;
  localparam int unsigned READ_SNAP = 1;
  localparam int unsigned WRITE_RC = 0;
  localparam int unsigned WRITE_DC = 1;
  localparam int unsigned WRITE_RING = 2;

  // Write buffers hold two 4-beat units, or four ring entries
  localparam int unsigned UNIT_BUFFER_DEPTH = 2 * RC_UNIT_BEATS;
  localparam int unsigned RING_BUFFER_DEPTH = 4;
  localparam int unsigned ORDER_DEPTH = 8;

  logic [       N_READ-1:0] rd_issue_valid;
  logic [   AXI_ADDR_W-1:0] rd_issue_addr    [N_READ];
  logic [    AXI_LEN_W-1:0] rd_issue_len     [N_READ];
  logic [       N_READ-1:0] rd_select;
  logic [       N_READ-1:0] rd_grant;
  logic [       N_READ-1:0] rd_beat_valid;
  logic [       N_READ-1:0] rd_refused;
  logic                     rd_room;
  logic                     rd_fire;
  logic [OUTSTANDING_W-1:0] rd_outstanding_q;

  logic [      N_WRITE-1:0] wr_issue_valid;
  logic [   AXI_ADDR_W-1:0] wr_issue_addr    [N_WRITE];
  logic [    AXI_LEN_W-1:0] wr_issue_len     [N_WRITE];
  logic [      N_WRITE-1:0] wr_select;
  logic [      N_WRITE-1:0] wr_grant;
  logic [  WRITE_SEL_W-1:0] wr_index;
  logic [      N_WRITE-1:0] wr_resp_valid;
  logic [      N_WRITE-1:0] wr_refused;
  logic [   AXI_DATA_W-1:0] wr_buffer_data   [N_WRITE];
  logic [      N_WRITE-1:0] wr_buffer_pop;
  logic [      N_WRITE-1:0] wr_sig_beat;
  logic [      N_WRITE-1:0] wr_sig_slot;
  logic                     wr_room;
  logic                     wr_fire;
  logic [OUTSTANDING_W-1:0] wr_outstanding_q;
  logic                     order_ready;

  logic                  ar_valid;
  logic                  ar_ready;
  logic [  AXI_ID_W-1:0] ar_id;
  logic [AXI_ADDR_W-1:0] ar_addr;
  logic [ AXI_LEN_W-1:0] ar_len;
  logic                  aw_valid;
  logic                  aw_ready;
  logic [  AXI_ID_W-1:0] aw_id;
  logic [AXI_ADDR_W-1:0] aw_addr;
  logic [ AXI_LEN_W-1:0] aw_len;
  logic                  w_valid;
  logic                  w_ready;
  logic [AXI_DATA_W-1:0] w_data;
  logic                  w_last;
  logic                  r_valid;
  logic [  AXI_ID_W-1:0] r_id;
  logic [AXI_DATA_W-1:0] r_data;
  logic                  r_error;
  logic                  r_last;
  logic                  b_valid;
  logic [  AXI_ID_W-1:0] b_id;
  logic                  b_error;
  logic                  unused_last;

  // Read clients
  mrs_mem_rd_port #(
      .CLIENT(CLIENT_TILE_READ)
  ) u_tile_port (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg        (cfg),
    .rd         (tile_rd),
    .refused    (rd_refused[READ_TILE]),
    .issue_valid(rd_issue_valid[READ_TILE]),
    .issue_grant(rd_grant[READ_TILE]),
    .issue_addr (rd_issue_addr[READ_TILE]),
    .issue_len  (rd_issue_len[READ_TILE]),
    .beat_valid (rd_beat_valid[READ_TILE]),
    .beat_data  (r_data),
    .beat_error (r_error),
    .beat_last  (r_last)
  );

  mrs_mem_rd_port #(
      .CLIENT(CLIENT_SNAP_READ)
  ) u_snap_port (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg        (cfg),
    .rd         (snap_rd),
    .refused    (rd_refused[READ_SNAP]),
    .issue_valid(rd_issue_valid[READ_SNAP]),
    .issue_grant(rd_grant[READ_SNAP]),
    .issue_addr (rd_issue_addr[READ_SNAP]),
    .issue_len  (rd_issue_len[READ_SNAP]),
    .beat_valid (rd_beat_valid[READ_SNAP]),
    .beat_data  (r_data),
    .beat_error (r_error),
    .beat_last  (r_last)
  );

  // Write clients
  mrs_mem_wr_port #(
      .CLIENT      (CLIENT_RC_WRITE),
      .BUFFER_DEPTH(UNIT_BUFFER_DEPTH)
  ) u_rc_port (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg        (cfg),
    .wr         (rc_wr),
    .refused    (wr_refused[WRITE_RC]),
    .issue_valid(wr_issue_valid[WRITE_RC]),
    .issue_grant(wr_grant[WRITE_RC]),
    .issue_addr (wr_issue_addr[WRITE_RC]),
    .issue_len  (wr_issue_len[WRITE_RC]),
    .buffer_data(wr_buffer_data[WRITE_RC]),
    .buffer_pop (wr_buffer_pop[WRITE_RC]),
    .resp_valid (wr_resp_valid[WRITE_RC]),
    .resp_error (b_error),
    .sig_beat   (wr_sig_beat[WRITE_RC]),
    .sig_slot   (wr_sig_slot[WRITE_RC])
  );

  mrs_mem_wr_port #(
      .CLIENT      (CLIENT_DC_WRITE),
      .BUFFER_DEPTH(UNIT_BUFFER_DEPTH)
  ) u_dc_port (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg        (cfg),
    .wr         (dc_wr),
    .refused    (wr_refused[WRITE_DC]),
    .issue_valid(wr_issue_valid[WRITE_DC]),
    .issue_grant(wr_grant[WRITE_DC]),
    .issue_addr (wr_issue_addr[WRITE_DC]),
    .issue_len  (wr_issue_len[WRITE_DC]),
    .buffer_data(wr_buffer_data[WRITE_DC]),
    .buffer_pop (wr_buffer_pop[WRITE_DC]),
    .resp_valid (wr_resp_valid[WRITE_DC]),
    .resp_error (b_error),
    .sig_beat   (wr_sig_beat[WRITE_DC]),
    .sig_slot   (wr_sig_slot[WRITE_DC])
  );

  mrs_mem_wr_port #(
      .CLIENT      (CLIENT_RING_WRITE),
      .BUFFER_DEPTH(RING_BUFFER_DEPTH)
  ) u_ring_port (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg        (cfg),
    .wr         (ring_wr),
    .refused    (wr_refused[WRITE_RING]),
    .issue_valid(wr_issue_valid[WRITE_RING]),
    .issue_grant(wr_grant[WRITE_RING]),
    .issue_addr (wr_issue_addr[WRITE_RING]),
    .issue_len  (wr_issue_len[WRITE_RING]),
    .buffer_data(wr_buffer_data[WRITE_RING]),
    .buffer_pop (wr_buffer_pop[WRITE_RING]),
    .resp_valid (wr_resp_valid[WRITE_RING]),
    .resp_error (b_error),
    .sig_beat   (wr_sig_beat[WRITE_RING]),
    .sig_slot   (wr_sig_slot[WRITE_RING])
  );

  // Arbitrate reads
  assign rd_room  = (rd_outstanding_q < OUTSTANDING_W'(MAX_RD_OUTSTANDING));
  assign ar_valid = (rd_issue_valid != '0) && rd_room;
  assign rd_fire  = ar_valid && ar_ready;
  assign rd_grant = rd_select & {N_READ{rd_fire}};

  mrs_mem_arb #(
      .N(N_READ)
  ) u_rd_arb (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(rd_issue_valid),
    .advance(rd_fire),
    .select (rd_select)
  );

  always_comb begin
    ar_id   = '0;
    ar_addr = '0;
    ar_len  = '0;
    for (int i = 0; i < N_READ; i++) begin
      ar_id |= {AXI_ID_W{rd_select[i]}} & READ_ID[i];
      ar_addr |= {AXI_ADDR_W{rd_select[i]}} & rd_issue_addr[i];
      ar_len |= {AXI_LEN_W{rd_select[i]}} & rd_issue_len[i];
    end
  end

  // Arbitrate writes, and queue each granted burst for the W channel
  assign wr_room  = (wr_outstanding_q < OUTSTANDING_W'(MAX_WR_OUTSTANDING));
  assign aw_valid = (wr_issue_valid != '0) && wr_room && order_ready;
  assign wr_fire  = aw_valid && aw_ready;
  assign wr_grant = wr_select & {N_WRITE{wr_fire}};

  mrs_mem_arb #(
      .N(N_WRITE)
  ) u_wr_arb (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(wr_issue_valid),
    .advance(wr_fire),
    .select (wr_select)
  );

  always_comb begin
    aw_id    = '0;
    aw_addr  = '0;
    aw_len   = '0;
    wr_index = '0;
    for (int i = 0; i < N_WRITE; i++) begin
      aw_id |= {AXI_ID_W{wr_select[i]}} & WRITE_ID[i];
      aw_addr |= {AXI_ADDR_W{wr_select[i]}} & wr_issue_addr[i];
      aw_len |= {AXI_LEN_W{wr_select[i]}} & wr_issue_len[i];
      wr_index |= {WRITE_SEL_W{wr_select[i]}} & WRITE_SEL_W'(i);
    end
  end

  mrs_mem_wdata #(
      .N    (N_WRITE),
      .DEPTH(ORDER_DEPTH)
  ) u_wdata (
    .clk         (clk),
    .rst_n       (rst_n),
    .order_valid (wr_fire),
    .order_ready (order_ready),
    .order_client(wr_index),
    .order_len   (aw_len),
    .buffer_data (wr_buffer_data),
    .buffer_pop  (wr_buffer_pop),
    .w_valid     (w_valid),
    .w_ready     (w_ready),
    .w_data      (w_data),
    .w_last      (w_last)
  );

  // The guard makes WLAST from the burst lengths it keeps
  assign unused_last = w_last;

  // Route responses by ID
  always_comb begin
    for (int i = 0; i < N_READ; i++) begin
      rd_beat_valid[i] = r_valid && (r_id == READ_ID[i]);
    end
    for (int i = 0; i < N_WRITE; i++) begin
      wr_resp_valid[i] = b_valid && (b_id == WRITE_ID[i]);
    end
  end

  // Count bursts in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_outstanding_q <= '0;
      wr_outstanding_q <= '0;
    end else begin
      rd_outstanding_q <= rd_outstanding_q + OUTSTANDING_W'(rd_fire)
                          - OUTSTANDING_W'(r_valid && r_last);
      wr_outstanding_q <= wr_outstanding_q + OUTSTANDING_W'(wr_fire) - OUTSTANDING_W'(b_valid);
    end
  end

  // AXI port guard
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

  assign evt.owner_refused = (rd_refused != '0) || (wr_refused != '0);

  // Cube write signatures, from the beats as they leave the client buffers
  mrs_mem_sig u_sig (
    .clk    (clk),
    .rst_n  (rst_n),
    .rc_beat(wr_sig_beat[WRITE_RC]),
    .rc_slot(wr_sig_slot[WRITE_RC]),
    .rc_data(wr_buffer_data[WRITE_RC]),
    .dc_beat(wr_sig_beat[WRITE_DC]),
    .dc_slot(wr_sig_slot[WRITE_DC]),
    .dc_data(wr_buffer_data[WRITE_DC]),
    .sig    (sig)
  );

  // Ring entries have no signature here
  logic unused_ring_sig;
  assign unused_ring_sig = ^{wr_sig_beat[WRITE_RING], wr_sig_slot[WRITE_RING]};

endmodule
