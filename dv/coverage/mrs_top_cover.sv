// Top-level cover points

module mrs_top_cover #(
  parameter int unsigned AXI_ID_W   = 4,
  parameter int unsigned AXI_ADDR_W = 40,
  parameter int unsigned BASE_LSB   = 12,
  parameter int unsigned CUBE_BYTES = 25_165_824
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic                  axi_rst_n,
  input logic                  s_axis_tvalid,
  input logic                  m_axi_awvalid,
  input logic                  m_axi_awready,
  input logic [AXI_ID_W-1:0]   m_axi_awid,
  input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
  input logic                  m_axi_wvalid,
  input logic                  m_axi_wready,
  input logic [3:0]            m_axi_wexp,
  input logic                  m_axi_wlast,
  input logic                  m_axi_bvalid,
  input logic                m_axi_bready,
  input logic                m_axi_arvalid,
  input logic                m_axi_arready,
  input logic                m_axi_rvalid,
  input logic                m_axi_rready,
  input logic [AXI_ID_W-1:0] m_axi_rid,
  input logic [         1:0] m_axi_rresp,
  input logic                m_axi_rlast,

  // Frame admission, slot contexts and format-error events
  input logic                           admit,
  input logic                           admit_slot,
  input logic [1:0]                     ctx_bfp,
  input logic [1:0]                     slot_busy,
  input logic [AXI_ADDR_W-1:BASE_LSB]   rc_base [2],
  input logic [AXI_ADDR_W-1:BASE_LSB]   dc_base [2],
  input logic                           tile_format_error,
  input logic                           snap_format_error
);

  localparam logic [AXI_ID_W-1:0] RC_WRITE_ID = AXI_ID_W'(0);
  localparam logic [AXI_ID_W-1:0] DC_WRITE_ID = AXI_ID_W'(2);
  localparam logic [AXI_ID_W-1:0] SNAP_ID = AXI_ID_W'(3);
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic        rst_n_q;
  logic        axi_rst_n_q;
  logic [15:0] reads;
  logic [15:0] writes;
  logic        traffic;

  // Count bursts in flight at the port; the interconnect drops them with axi_rst_n
  always_ff @(posedge clk) begin
    rst_n_q     <= rst_n;
    axi_rst_n_q <= axi_rst_n;
    if (!axi_rst_n) begin
      reads  <= '0;
      writes <= '0;
    end else begin
      reads <= reads + 16'(m_axi_arvalid && m_axi_arready)
             - 16'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      writes <= writes + 16'(m_axi_awvalid && m_axi_awready)
              - 16'(m_axi_bvalid && m_axi_bready);
    end
  end

  assign traffic = (reads != '0) || (writes != '0) || m_axi_arvalid || m_axi_awvalid ||
                   m_axi_wvalid || s_axis_tvalid;

  // Note the format of each write burst in address order, since W beats carry no
  // ID. A burst is a BFP cube write when it is a range- or Doppler-cube write
  // into the buffer of a slot whose context is in the BFP format.
  logic [63:0] burst_bfp;
  logic [5:0]  aw_bursts;
  logic [5:0]  w_bursts;
  logic        aw_bfp;
  logic        w_bfp;
  logic        admit_q;
  logic        admit_slot_q;

  always_comb begin
    aw_bfp = 1'b0;
    for (int s = 0; s < 2; s++) begin
      if (ctx_bfp[s] && (m_axi_awid == RC_WRITE_ID) &&
          (m_axi_awaddr >= {rc_base[s], BASE_LSB'(0)}) &&
          (m_axi_awaddr < {rc_base[s], BASE_LSB'(0)} + AXI_ADDR_W'(CUBE_BYTES)))
        aw_bfp = 1'b1;
      if (ctx_bfp[s] && (m_axi_awid == DC_WRITE_ID) &&
          (m_axi_awaddr >= {dc_base[s], BASE_LSB'(0)}) &&
          (m_axi_awaddr < {dc_base[s], BASE_LSB'(0)} + AXI_ADDR_W'(CUBE_BYTES)))
        aw_bfp = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!axi_rst_n) begin
      aw_bursts <= '0;
      w_bursts  <= '0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        burst_bfp[aw_bursts] <= aw_bfp;
        aw_bursts            <= aw_bursts + 6'd1;
      end
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) w_bursts <= w_bursts + 6'd1;
    end
  end

  // A W beat ahead of its own address handshake takes the address on the port
  assign w_bfp = (w_bursts == aw_bursts) ? (m_axi_awvalid && aw_bfp) : burst_bfp[w_bursts];

  // The context of an admitted frame is read in the cycle after the admission
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admit_q      <= 1'b0;
      admit_slot_q <= 1'b0;
    end else begin
      admit_q      <= admit;
      admit_slot_q <= admit_slot;
    end
  end

  // Each reset falling with transfers in flight
  reset_rst_n_alone: cover property (@(posedge clk)
    rst_n_q && !rst_n && axi_rst_n && traffic);

  reset_axi_rst_n_alone: cover property (@(posedge clk)
    axi_rst_n_q && !axi_rst_n && rst_n && traffic);

  reset_both: cover property (@(posedge clk)
    rst_n_q && axi_rst_n_q && !rst_n && !axi_rst_n && traffic);

  slverr_on_snapshot_read: cover property (@(posedge clk) disable iff (!axi_rst_n)
    m_axi_rvalid && m_axi_rready && (m_axi_rid == SNAP_ID) && (m_axi_rresp == RESP_SLVERR));

  // Cube format of each admitted frame
  admitted_16bit: cover property (@(posedge clk) disable iff (!rst_n)
    admit_q && !ctx_bfp[admit_slot_q]);

  admitted_bfp: cover property (@(posedge clk) disable iff (!rst_n)
    admit_q && ctx_bfp[admit_slot_q]);

  // Every legal exponent in a BFP cube write
  bfp_exponent_0: cover property (@(posedge clk) disable iff (!axi_rst_n)
    m_axi_wvalid && m_axi_wready && w_bfp && (m_axi_wexp == 4'd0));

  bfp_exponent_1: cover property (@(posedge clk) disable iff (!axi_rst_n)
    m_axi_wvalid && m_axi_wready && w_bfp && (m_axi_wexp == 4'd1));

  bfp_exponent_2: cover property (@(posedge clk) disable iff (!axi_rst_n)
    m_axi_wvalid && m_axi_wready && w_bfp && (m_axi_wexp == 4'd2));

  bfp_exponent_3: cover property (@(posedge clk) disable iff (!axi_rst_n)
    m_axi_wvalid && m_axi_wready && w_bfp && (m_axi_wexp == 4'd3));

  bfp_exponent_4: cover property (@(posedge clk) disable iff (!axi_rst_n)
    m_axi_wvalid && m_axi_wready && w_bfp && (m_axi_wexp == 4'd4));

  bfp_exponent_5: cover property (@(posedge clk) disable iff (!axi_rst_n)
    m_axi_wvalid && m_axi_wready && w_bfp && (m_axi_wexp == 4'd5));

  bfp_exponent_6: cover property (@(posedge clk) disable iff (!axi_rst_n)
    m_axi_wvalid && m_axi_wready && w_bfp && (m_axi_wexp == 4'd6));

  bfp_exponent_7: cover property (@(posedge clk) disable iff (!axi_rst_n)
    m_axi_wvalid && m_axi_wready && w_bfp && (m_axi_wexp == 4'd7));

  bfp_exponent_8: cover property (@(posedge clk) disable iff (!axi_rst_n)
    m_axi_wvalid && m_axi_wready && w_bfp && (m_axi_wexp == 4'd8));

  bfp_exponent_9: cover property (@(posedge clk) disable iff (!axi_rst_n)
    m_axi_wvalid && m_axi_wready && w_bfp && (m_axi_wexp == 4'd9));

  // Format errors reported by the Doppler stage and by snapshot fetch
  format_error_on_tile: cover property (@(posedge clk) disable iff (!rst_n)
    tile_format_error);

  format_error_on_snapshot: cover property (@(posedge clk) disable iff (!rst_n)
    snap_format_error);

  // Two frames in flight in different formats
  format_change_in_flight: cover property (@(posedge clk) disable iff (!rst_n)
    (slot_busy == 2'b11) && (ctx_bfp[0] != ctx_bfp[1]));

endmodule
