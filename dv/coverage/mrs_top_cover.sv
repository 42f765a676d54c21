// Top-level cover points

module mrs_top_cover #(
  parameter int unsigned AXI_ID_W = 4
) (
  input logic                clk,
  input logic                rst_n,
  input logic                axi_rst_n,
  input logic                s_axis_tvalid,
  input logic                m_axi_awvalid,
  input logic                m_axi_awready,
  input logic                m_axi_wvalid,
  input logic                m_axi_bvalid,
  input logic                m_axi_bready,
  input logic                m_axi_arvalid,
  input logic                m_axi_arready,
  input logic                m_axi_rvalid,
  input logic                m_axi_rready,
  input logic [AXI_ID_W-1:0] m_axi_rid,
  input logic [         1:0] m_axi_rresp,
  input logic                m_axi_rlast
);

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

  // Each reset falling with transfers in flight
  reset_rst_n_alone: cover property (@(posedge clk)
    rst_n_q && !rst_n && axi_rst_n && traffic);

  reset_axi_rst_n_alone: cover property (@(posedge clk)
    axi_rst_n_q && !axi_rst_n && rst_n && traffic);

  reset_both: cover property (@(posedge clk)
    rst_n_q && axi_rst_n_q && !rst_n && !axi_rst_n && traffic);

  slverr_on_snapshot_read: cover property (@(posedge clk) disable iff (!axi_rst_n)
    m_axi_rvalid && m_axi_rready && (m_axi_rid == SNAP_ID) && (m_axi_rresp == RESP_SLVERR));

endmodule
