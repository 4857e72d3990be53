`timescale 1ns / 1ps

module tb_qh_gate_reset;
  import qh_pkg::*;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned WatchCycles = 400;
  localparam int unsigned HandshakeLimit = 100;
  localparam int unsigned MaxReports = 20;

  localparam logic [AxilAddrWidth-1:0] AddrId = 20'h00000;
  localparam logic [AxilAddrWidth-1:0] AddrStatus = 20'h0000c;
  localparam logic [AxilAddrWidth-1:0] AddrIrqEnable = 20'h00024;
  localparam logic [AxilDataWidth-1:0] IdValue = 32'h5148_5246;

  logic                               clk;
  logic                               rst_n;
  logic                               checking;
  int unsigned                        errors;

  logic                               s_axis_tvalid;
  logic                               s_axis_tready;
  logic        [ AxisInDataWidth-1:0] s_axis_tdata;
  logic        [ AxisInUserWidth-1:0] s_axis_tuser;

  logic                               m_axis_tvalid;
  logic                               m_axis_tready;
  logic        [AxisOutDataWidth-1:0] m_axis_tdata;
  logic                               m_axis_tlast;
  logic        [AxisOutUserWidth-1:0] m_axis_tuser;

  logic                               s_axil_awvalid;
  logic                               s_axil_awready;
  logic        [   AxilAddrWidth-1:0] s_axil_awaddr;
  logic                               s_axil_wvalid;
  logic                               s_axil_wready;
  logic        [   AxilDataWidth-1:0] s_axil_wdata;
  logic                               s_axil_bvalid;
  logic                               s_axil_bready;
  logic        [                 1:0] s_axil_bresp;
  logic                               s_axil_arvalid;
  logic                               s_axil_arready;
  logic        [   AxilAddrWidth-1:0] s_axil_araddr;
  logic                               s_axil_rvalid;
  logic                               s_axil_rready;
  logic        [   AxilDataWidth-1:0] s_axil_rdata;
  logic        [                 1:0] s_axil_rresp;

  logic                               m_axi_awvalid;
  logic        [      AxiIdWidth-1:0] m_axi_awid;
  logic        [    AxiAddrWidth-1:0] m_axi_awaddr;
  logic        [                 7:0] m_axi_awlen;
  logic        [                 2:0] m_axi_awsize;
  logic        [                 1:0] m_axi_awburst;
  logic                               m_axi_awlock;
  logic        [                 3:0] m_axi_awcache;
  logic        [                 2:0] m_axi_awprot;
  logic        [                 3:0] m_axi_awqos;
  logic                               m_axi_wvalid;
  logic        [    AxiDataWidth-1:0] m_axi_wdata;
  logic        [  AxiDataWidth/8-1:0] m_axi_wstrb;
  logic                               m_axi_wlast;
  logic                               m_axi_bready;
  logic                               m_axi_arvalid;
  logic        [      AxiIdWidth-1:0] m_axi_arid;
  logic        [    AxiAddrWidth-1:0] m_axi_araddr;
  logic        [                 7:0] m_axi_arlen;
  logic        [                 2:0] m_axi_arsize;
  logic        [                 1:0] m_axi_arburst;
  logic                               m_axi_arlock;
  logic        [                 3:0] m_axi_arcache;
  logic        [                 2:0] m_axi_arprot;
  logic        [                 3:0] m_axi_arqos;
  logic                               m_axi_rready;

  logic                               irq;

  qh_top u_top (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tuser  (s_axis_tuser),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (4'hf),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (1'b1),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awqos   (m_axi_awqos),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b1),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     ('0),
      .m_axi_bresp   (2'b00),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (1'b1),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arqos   (m_axi_arqos),
      .m_axi_rvalid  (1'b0),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     ('0),
      .m_axi_rdata   ('0),
      .m_axi_rresp   (2'b00),
      .m_axi_rlast   (1'b0),
      .irq           (irq)
  );

  // clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // control outputs, sampled between edges once reset has ended
  task automatic expect_known(input string name, input logic [AxilDataWidth-1:0] value);
    if ($isunknown(value)) begin
      errors++;
      if (errors <= MaxReports) begin
        $display("%0t: %s is unknown (%b)", $time, name, value);
      end
    end
  endtask

  always @(negedge clk) begin
    if (checking) begin
      expect_known("s_axis_tready", s_axis_tready);
      expect_known("m_axis_tvalid", m_axis_tvalid);
      expect_known("m_axis_tlast", m_axis_tlast);
      expect_known("s_axil_awready", s_axil_awready);
      expect_known("s_axil_wready", s_axil_wready);
      expect_known("s_axil_bvalid", s_axil_bvalid);
      expect_known("s_axil_arready", s_axil_arready);
      expect_known("s_axil_rvalid", s_axil_rvalid);
      expect_known("m_axi_awvalid", m_axi_awvalid);
      expect_known("m_axi_wvalid", m_axi_wvalid);
      expect_known("m_axi_bready", m_axi_bready);
      expect_known("m_axi_arvalid", m_axi_arvalid);
      expect_known("m_axi_rready", m_axi_rready);
      expect_known("irq", irq);
      if (s_axil_bvalid === 1'b1) expect_known("s_axil_bresp", s_axil_bresp);
      if (s_axil_rvalid === 1'b1) expect_known("s_axil_rresp", s_axil_rresp);
      if (m_axi_awvalid === 1'b1) expect_known("m_axi_awid", m_axi_awid);
      if (m_axi_arvalid === 1'b1) expect_known("m_axi_arid", m_axi_arid);
      if (m_axi_wvalid === 1'b1) expect_known("m_axi_wlast", m_axi_wlast);
    end
  end

  // host accesses, ready and valid sampled at the falling edge
  task automatic axil_read(input logic [AxilAddrWidth-1:0] address,
                           output logic [AxilDataWidth-1:0] data);
    int unsigned waited;
    s_axil_araddr  = address;
    s_axil_arvalid = 1'b1;
    waited         = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (s_axil_arready !== 1'b1 && waited < HandshakeLimit);
    @(posedge clk);
    #1 s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b1;
    do begin
      @(negedge clk);
      waited++;
    end while (s_axil_rvalid !== 1'b1 && waited < HandshakeLimit);
    data = s_axil_rdata;
    @(posedge clk);
    #1 s_axil_rready = 1'b0;
    if (waited >= HandshakeLimit) begin
      errors++;
      $display("%0t: read of 0x%05h got no response", $time, address);
    end
  endtask

  task automatic axil_write(input logic [AxilAddrWidth-1:0] address,
                            input logic [AxilDataWidth-1:0] data);
    int unsigned waited;
    logic address_fire;
    logic data_fire;
    s_axil_awaddr  = address;
    s_axil_wdata   = data;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid  = 1'b1;
    waited         = 0;
    while ((s_axil_awvalid || s_axil_wvalid) && waited < HandshakeLimit) begin
      @(negedge clk);
      waited++;
      address_fire = s_axil_awvalid && s_axil_awready === 1'b1;
      data_fire = s_axil_wvalid && s_axil_wready === 1'b1;
      @(posedge clk);
      #1;
      if (address_fire) s_axil_awvalid = 1'b0;
      if (data_fire) s_axil_wvalid = 1'b0;
    end
    s_axil_bready = 1'b1;
    do begin
      @(negedge clk);
      waited++;
    end while (s_axil_bvalid !== 1'b1 && waited < HandshakeLimit);
    @(posedge clk);
    #1 s_axil_bready = 1'b0;
    if (waited >= HandshakeLimit) begin
      errors++;
      $display("%0t: write of 0x%05h got no response", $time, address);
    end
  endtask

  initial begin
    logic [AxilDataWidth-1:0] data;

    // idle inputs, design state left at x
    checking       = 1'b0;
    errors         = 0;
    rst_n          = 1'b0;
    s_axis_tvalid  = 1'b0;
    s_axis_tdata   = '0;
    s_axis_tuser   = '0;
    m_axis_tready  = 1'b1;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr  = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_wdata   = '0;
    s_axil_bready  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = '0;
    s_axil_rready  = 1'b0;

    // the flops hold x until the first edge, so the outputs must start unknown
    #1;
    if (!$isunknown({s_axis_tready, m_axis_tvalid, s_axil_awready, s_axil_arready, irq})) begin
      errors++;
      $display(
          "control outputs known before the first clock edge, so the netlist did not start from x");
    end

    // reset
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;
    checking = 1'b1;

    // quiet ports, then one read and one write
    repeat (WatchCycles) @(posedge clk);
    axil_read(AddrId, data);
    if (data !== IdValue) begin
      errors++;
      $display("%0t: ID reads %h, expected %h", $time, data, IdValue);
    end
    axil_write(AddrIrqEnable, '0);
    axil_read(AddrStatus, data);
    repeat (WatchCycles) @(posedge clk);

    if (errors == 0) begin
      $display("TEST PASSED gate_reset");
    end else begin
      $display("TEST FAILED gate_reset: %0d errors", errors);
    end
    $finish;
  end

endmodule
