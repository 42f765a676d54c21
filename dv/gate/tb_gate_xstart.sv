// Netlist start from unknown state

`timescale 1ns / 10ps

module tb_gate_xstart;

  localparam time Period = 10ns;
  localparam logic [15:0] RegId = 16'h000;
  localparam logic [15:0] RegIrqStatus = 16'h00C;
  localparam logic [15:0] RegIrqEnable = 16'h010;
  localparam logic [15:0] RegRingHead = 16'h030;
  localparam logic [15:0] RegCubeFormat = 16'h160;
  localparam logic [31:0] IdValue = 32'h4D52_0105;
  localparam int IdleCycles = 2000;

  logic         clk;
  logic         rst_n;
  logic         axi_rst_n;
  logic         s_axis_tvalid;
  logic         s_axis_tready;
  logic [ 63:0] s_axis_tdata;
  logic [ 15:0] s_axis_tuser;
  logic         s_axis_tlast;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [  3:0] m_axi_awid;
  logic [ 39:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [255:0] m_axi_wdata;
  logic [ 31:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  3:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  3:0] m_axi_arid;
  logic [ 39:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic         m_axi_rvalid;
  logic         m_axi_rready;
  logic [  3:0] m_axi_rid;
  logic [255:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 15:0] paddr;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;
  logic         irq;

  mrs_top u_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .axi_rst_n    (axi_rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  int unsigned cycle;
  int unsigned reset_cycles;
  int unsigned reset_low;
  int unsigned reset_high;
  int unsigned checks;
  int unsigned failures;

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #(Period / 2) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    failures++;
    if (failures <= 40) $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic string control_text();
    return $sformatf(
        "tready %b pready %b pslverr %b awvalid %b wvalid %b arvalid %b rready %b bready %b irq %b",
        s_axis_tready,
        pready,
        pslverr,
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_arvalid,
        m_axi_rready,
        m_axi_bready,
        irq
    );
  endfunction

  // Check the control outputs of the current cycle, shortly before the edge
  task automatic check_cycle();
    logic [8:0] control;
    logic       block_reset_window;
    logic       axi_low;
    control = {
      s_axis_tready,
      pready,
      pslverr,
      m_axi_awvalid,
      m_axi_wvalid,
      m_axi_arvalid,
      m_axi_rready,
      m_axi_bready,
      irq
    };
    checks++;

    // Every port is defined by the specification from cycle n + 2
    if (cycle >= reset_low + 2 && $isunknown(control))
      fail({"control output unknown: ", control_text()});

    // Ports table from n + 2 to m + 1, and the AXI outputs while axi_rst_n is low
    block_reset_window = cycle >= reset_low + 2 && cycle <= reset_high + 1;
    axi_low = !axi_rst_n;
    if (block_reset_window && (s_axis_tready !== 1'b0 || pready !== 1'b0 || irq !== 1'b0))
      fail({"port not low around reset: ", control_text()});
    if (cycle >= reset_low + 2 && cycle <= reset_high && (pslverr !== 1'b0 || prdata !== '0))
      fail($sformatf("pslverr %b prdata %h in reset", pslverr, prdata));
    if (axi_low && {m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_rready, m_axi_bready} !== '0)
      fail({"AXI output high while axi_rst_n is low: ", control_text()});
    if (cycle > reset_high && {m_axi_rready, m_axi_bready} !== 2'b11)
      fail({"rready or bready not high out of reset: ", control_text()});
    if (cycle > reset_high && {m_axi_awvalid, m_axi_wvalid, m_axi_arvalid} !== '0)
      fail({"memory request without a configuration: ", control_text()});
    if (cycle >= reset_high + 2 && s_axis_tready !== 1'b1)
      fail({"s_axis_tready not high after reset: ", control_text()});
  endtask

  // Advance one cycle, checking the outputs of each
  task automatic step();
    @(negedge clk);
    #(Period / 5);
    check_cycle();
  endtask

  // APB transfer with one wait state
  task automatic apb(input logic write, input logic [15:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output logic error);
    int unsigned waited;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? data : '0;
    pstrb   = write ? 4'hF : 4'h0;
    #(Period / 5);
    check_cycle();
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    do begin
      #(Period / 5);
      check_cycle();
      if (pready === 1'b1) break;
      waited++;
      @(negedge clk);
    end while (waited < 16);
    if (pready !== 1'b1)
      fail($sformatf("APB %s of 0x%03h: no pready", write ? "write" : "read", addr));
    rdata = prdata;
    error = pslverr;
    if ($isunknown({prdata, pslverr}))
      fail($sformatf(
           "APB %s of 0x%03h: prdata %h pslverr %b", write ? "write" : "read", addr, prdata, pslverr
           ));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] expected);
    logic [31:0] rdata;
    logic        error;
    apb(1'b0, addr, '0, rdata, error);
    if (rdata !== expected || error !== 1'b0)
      fail($sformatf("read 0x%03h: %h pslverr %b, expected %h", addr, rdata, error, expected));
    else $display("read 0x%03h: %h as expected", addr, rdata);
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic        error;
    apb(1'b1, addr, data, rdata, error);
    if (error !== 1'b0) fail($sformatf("write 0x%03h: pslverr %b", addr, error));
  endtask

  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;
    cycle = 0;
    checks = 0;
    failures = 0;
    reset_low = 32'hFFFF_FFF0;
    reset_high = 32'hFFFF_FFF0;

    // Inputs known, design state unknown
    rst_n = 1'b1;
    axi_rst_n = 1'b1;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tuser = '0;
    s_axis_tlast = 1'b0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_bvalid = 1'b0;
    m_axi_bid = '0;
    m_axi_bresp = '0;
    m_axi_arready = 1'b0;
    m_axi_rvalid = 1'b0;
    m_axi_rid = '0;
    m_axi_rdata = '0;
    m_axi_rresp = '0;
    m_axi_rlast = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    $display("gate-xstart: netlist from unknown state, both resets low for %0d cycles",
             reset_cycles);

    // Run a few cycles before the reset, with every register unknown
    repeat (4) @(negedge clk);
    $display("gate-xstart: before reset: %s", control_text());

    // Both resets low from cycle n, high again from cycle m
    reset_low = cycle;
    rst_n = 1'b0;
    axi_rst_n = 1'b0;
    repeat (reset_cycles) begin
      #(Period / 5);
      check_cycle();
      @(negedge clk);
    end
    reset_high = cycle;
    rst_n = 1'b1;
    axi_rst_n = 1'b1;
    $display("gate-xstart: resets low in cycles %0d to %0d", reset_low, reset_high - 1);
    #(Period / 5);
    check_cycle();

    // Idle cycles after the reset
    repeat (IdleCycles) step();
    $display("gate-xstart: %0d idle cycles after reset: %s", IdleCycles, control_text());

    // Registers read back known values, and irq stays known with every source enabled
    expect_read(RegId, IdValue);
    expect_read(RegIrqStatus, 32'h0);
    expect_read(RegRingHead, 32'h0);
    expect_read(RegCubeFormat, 32'h0);
    write(RegIrqEnable, 32'h1F);
    expect_read(RegIrqEnable, 32'h1F);
    repeat (64) step();
    if (irq !== 1'b0) fail($sformatf("irq %b with IRQ_STATUS zero", irq));

    // A stray beat outside a frame is taken and discarded
    @(negedge clk);
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = 64'h0001_0002_0003_0004;
    s_axis_tlast  = 1'b1;
    #(Period / 5);
    check_cycle();
    if (s_axis_tready !== 1'b1) fail("stray beat not taken");
    @(negedge clk);
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tlast  = 1'b0;
    repeat (64) step();
    expect_read(16'h08C, 32'h1);

    $display("gate-xstart: %0d cycles checked, %0d failures", checks, failures);
    $display("%0d passed, %0d failed", failures == 0 ? 1 : 0, failures == 0 ? 0 : 1);
    $finish;
  end

endmodule
