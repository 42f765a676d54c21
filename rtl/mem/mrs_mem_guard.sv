// AXI port guard

module mrs_mem_guard
  import mrs_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic axi_rst_n,

  // Read bursts from the engine
  input  logic                  ar_valid,
  output logic                  ar_ready,
  input  logic [  AXI_ID_W-1:0] ar_id,
  input  logic [AXI_ADDR_W-1:0] ar_addr,
  input  logic [ AXI_LEN_W-1:0] ar_len,

  // Write bursts and beats from the engine
  input  logic                  aw_valid,
  output logic                  aw_ready,
  input  logic [  AXI_ID_W-1:0] aw_id,
  input  logic [AXI_ADDR_W-1:0] aw_addr,
  input  logic [ AXI_LEN_W-1:0] aw_len,
  input  logic                  w_valid,
  output logic                  w_ready,
  input  logic [AXI_DATA_W-1:0] w_data,

  // Responses to the engine
  output logic                  r_valid,
  output logic [  AXI_ID_W-1:0] r_id,
  output logic [AXI_DATA_W-1:0] r_data,
  output logic                  r_error,
  output logic                  r_last,
  output logic                  b_valid,
  output logic [  AXI_ID_W-1:0] b_id,
  output logic                  b_error,

  mrs_axi_if.master axi
);

  localparam int unsigned READS_W = $clog2(MAX_RD_OUTSTANDING + 1);
  localparam int unsigned WRITES_W = $clog2(MAX_WR_OUTSTANDING + 1);
  localparam int unsigned ADDRESS_W = AXI_ID_W + AXI_ADDR_W + AXI_LEN_W;
  localparam int unsigned OWED_DEPTH = MAX_WR_OUTSTANDING;
  localparam int unsigned OWED_CNT_W = $clog2(OWED_DEPTH + 1);
  localparam logic [2:0] SIZE_BEAT = 3'($clog2(AXI_BEAT_BYTES));
  localparam logic [1:0] BURST_INCR = 2'b01;

  logic drain_q;
  logic hold;
  logic idle;

  logic [ ADDRESS_W-1:0] ar_payload;
  logic [ ADDRESS_W-1:0] ar_port;
  logic [ ADDRESS_W-1:0] ar_next;
  logic                  arvalid_q;
  logic [  AXI_ID_W-1:0] arid_q;
  logic [AXI_ADDR_W-1:0] araddr_q;
  logic [ AXI_LEN_W-1:0] arlen_q;
  logic                  ar_load;

  logic [ ADDRESS_W-1:0] aw_payload;
  logic [ ADDRESS_W-1:0] aw_port;
  logic [ ADDRESS_W-1:0] aw_next;
  logic [ AXI_LEN_W-1:0] aw_next_len;
  logic                  awvalid_q;
  logic [  AXI_ID_W-1:0] awid_q;
  logic [AXI_ADDR_W-1:0] awaddr_q;
  logic [ AXI_LEN_W-1:0] awlen_q;
  logic                  aw_load;

  logic                  wvalid_q;
  logic [AXI_DATA_W-1:0] wdata_q;
  logic [AXI_STRB_W-1:0] wstrb_q;
  logic                  wlast_q;
  logic                  w_free;
  logic                  w_take;
  logic                  w_fill;
  logic                  w_load;
  logic                  w_last;
  logic [ AXI_LEN_W-1:0] w_index_q;

  logic                  owed_space;
  logic                  owed_valid;
  logic [ AXI_LEN_W-1:0] owed_len;
  logic [OWED_CNT_W-1:0] owed_count;

  logic                ready_q;
  logic                r_take;
  logic                b_take;
  logic [ READS_W-1:0] reads_q;
  logic [WRITES_W-1:0] writes_q;

  logic                  r_valid_q;
  logic [  AXI_ID_W-1:0] r_id_q;
  logic [AXI_DATA_W-1:0] r_data_q;
  logic                  r_error_q;
  logic                  r_last_q;
  logic                  b_valid_q;
  logic [  AXI_ID_W-1:0] b_id_q;
  logic                  b_error_q;
  logic                  unused_resp;

  // Hold back the block while it is in reset and until nothing is owed to
  // the interconnect from before that reset
  assign idle = (reads_q == '0) && (writes_q == '0) && !owed_valid;
  assign hold = !rst_n || drain_q;

  always_ff @(posedge clk) begin
    if (!axi_rst_n) begin
      drain_q <= 1'b0;
    end else begin
      drain_q <= !rst_n || (drain_q && !idle);
    end
  end

  // Address registers with a spare each, so that the port's ready reaches no
  // further than the guard
  assign ar_payload = {ar_id, ar_addr, ar_len};

  mrs_mem_slice #(
      .WIDTH(ADDRESS_W)
  ) u_ar_slice (
    .clk      (clk),
    .rst_n    (rst_n),
    .axi_rst_n(axi_rst_n),
    .hold     (drain_q),
    .in_valid (ar_valid),
    .in_ready (ar_ready),
    .in_data  (ar_payload),
    .out_valid(arvalid_q),
    .out_ready(axi.arready),
    .out_data (ar_port),
    .out_load (ar_load),
    .load_data(ar_next)
  );

  assign {arid_q, araddr_q, arlen_q} = ar_port;

  // The length of each write burst is kept until its beats are out
  assign aw_payload = {aw_id, aw_addr, aw_len};

  mrs_mem_slice #(
      .WIDTH(ADDRESS_W)
  ) u_aw_slice (
    .clk      (clk),
    .rst_n    (rst_n),
    .axi_rst_n(axi_rst_n),
    .hold     (drain_q || !owed_space),
    .in_valid (aw_valid),
    .in_ready (aw_ready),
    .in_data  (aw_payload),
    .out_valid(awvalid_q),
    .out_ready(axi.awready),
    .out_data (aw_port),
    .out_load (aw_load),
    .load_data(aw_next)
  );

  assign {awid_q, awaddr_q, awlen_q} = aw_port;
  assign aw_next_len                 = aw_next[AXI_LEN_W-1:0];

  mrs_fifo #(
      .WIDTH(AXI_LEN_W),
      .DEPTH(OWED_DEPTH)
  ) u_owed_fifo (
    .clk      (clk),
    .rst_n    (axi_rst_n),
    .in_valid (aw_load),
    .in_ready (owed_space),
    .in_data  (aw_next_len),
    .out_valid(owed_valid),
    .out_ready(w_load && w_last),
    .out_data (owed_len),
    .count    (owed_count)
  );

  // Write data register. While held back, owed beats go out as fillers, with
  // data and strobes loaded as zero so that the port is driven from registers.
  assign w_free  = !wvalid_q || axi.wready;
  assign w_ready = !drain_q && w_free && owed_valid;
  assign w_take  = w_valid && w_ready && rst_n;
  assign w_fill  = hold && w_free && owed_valid;
  assign w_load  = w_take || w_fill;
  assign w_last  = (w_index_q == owed_len);

  always_ff @(posedge clk) begin
    if (!axi_rst_n) begin
      wvalid_q  <= 1'b0;
      wstrb_q   <= '1;
      w_index_q <= '0;
    end else if (w_free) begin
      wvalid_q <= w_load;
      wstrb_q  <= w_fill ? '0 : '1;
      if (w_load) begin
        w_index_q <= w_last ? '0 : w_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_free) begin
      wdata_q <= w_fill ? '0 : w_data;
      wlast_q <= w_last;
    end
  end

  // Take every response and count what is still owed to the interconnect
  assign r_take = axi.rvalid && ready_q;
  assign b_take = axi.bvalid && ready_q;

  always_ff @(posedge clk) begin
    if (!axi_rst_n) begin
      ready_q  <= 1'b0;
      reads_q  <= '0;
      writes_q <= '0;
    end else begin
      ready_q  <= 1'b1;
      reads_q  <= reads_q + READS_W'(ar_load) - READS_W'(r_take && axi.rlast);
      writes_q <= writes_q + WRITES_W'(aw_load) - WRITES_W'(b_take);
    end
  end

  // Register responses, dropping those owed from before a block reset
  always_ff @(posedge clk) begin
    if (!axi_rst_n) begin
      r_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_take && !hold;
      b_valid_q <= b_take && !hold;
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      r_id_q    <= axi.rid;
      r_data_q  <= axi.rdata;
      r_error_q <= axi.rresp[1];
      r_last_q  <= axi.rlast;
    end
    if (b_take) begin
      b_id_q    <= axi.bid;
      b_error_q <= axi.bresp[1];
    end
  end

  assign unused_resp = ^{axi.rresp[0], axi.bresp[0], owed_count, ar_next,
                        aw_next[ADDRESS_W-1:AXI_LEN_W]};

  // Port outputs
  // Gate every VALID and READY with the port reset itself, because the
  // registers only clear at the edge after axi_rst_n falls.
  assign axi.arvalid = arvalid_q && axi_rst_n;
  assign axi.arid    = arid_q;
  assign axi.araddr  = araddr_q;
  assign axi.arlen   = arlen_q;
  assign axi.arsize  = SIZE_BEAT;
  assign axi.arburst = BURST_INCR;
  assign axi.awvalid = awvalid_q && axi_rst_n;
  assign axi.awid    = awid_q;
  assign axi.awaddr  = awaddr_q;
  assign axi.awlen   = awlen_q;
  assign axi.awsize  = SIZE_BEAT;
  assign axi.awburst = BURST_INCR;
  assign axi.wvalid  = wvalid_q && axi_rst_n;
  assign axi.wdata   = wdata_q;
  assign axi.wstrb   = wstrb_q;
  assign axi.wlast   = wlast_q;
  assign axi.rready  = ready_q && axi_rst_n;
  assign axi.bready  = ready_q && axi_rst_n;

  assign r_valid = r_valid_q;
  assign r_id    = r_id_q;
  assign r_data  = r_data_q;
  assign r_error = r_error_q;
  assign r_last  = r_last_q;
  assign b_valid = b_valid_q;
  assign b_id    = b_id_q;
  assign b_error = b_error_q;

endmodule
