module qh_top
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // sample input
    input  logic                       s_axis_tvalid,
    output logic                       s_axis_tready,
    input  logic [AxisInDataWidth-1:0] s_axis_tdata,
    input  logic [AxisInUserWidth-1:0] s_axis_tuser,

    // beam output
    output logic                        m_axis_tvalid,
    input  logic                        m_axis_tready,
    output logic [AxisOutDataWidth-1:0] m_axis_tdata,
    output logic                        m_axis_tlast,
    output logic [AxisOutUserWidth-1:0] m_axis_tuser,

    // host control
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic [  AxilAddrWidth-1:0] s_axil_awaddr,
    input  logic [                2:0] s_axil_awprot,
    input  logic                       s_axil_wvalid,
    output logic                       s_axil_wready,
    input  logic [  AxilDataWidth-1:0] s_axil_wdata,
    input  logic [AxilDataWidth/8-1:0] s_axil_wstrb,
    output logic                       s_axil_bvalid,
    input  logic                       s_axil_bready,
    output logic [                1:0] s_axil_bresp,
    input  logic                       s_axil_arvalid,
    output logic                       s_axil_arready,
    input  logic [  AxilAddrWidth-1:0] s_axil_araddr,
    input  logic [                2:0] s_axil_arprot,
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,
    output logic [  AxilDataWidth-1:0] s_axil_rdata,
    output logic [                1:0] s_axil_rresp,

    // host memory
    output logic                      m_axi_awvalid,
    input  logic                      m_axi_awready,
    output logic [    AxiIdWidth-1:0] m_axi_awid,
    output logic [  AxiAddrWidth-1:0] m_axi_awaddr,
    output logic [               7:0] m_axi_awlen,
    output logic [               2:0] m_axi_awsize,
    output logic [               1:0] m_axi_awburst,
    output logic                      m_axi_awlock,
    output logic [               3:0] m_axi_awcache,
    output logic [               2:0] m_axi_awprot,
    output logic [               3:0] m_axi_awqos,
    output logic                      m_axi_wvalid,
    input  logic                      m_axi_wready,
    output logic [  AxiDataWidth-1:0] m_axi_wdata,
    output logic [AxiDataWidth/8-1:0] m_axi_wstrb,
    output logic                      m_axi_wlast,
    input  logic                      m_axi_bvalid,
    output logic                      m_axi_bready,
    input  logic [    AxiIdWidth-1:0] m_axi_bid,
    input  logic [               1:0] m_axi_bresp,
    output logic                      m_axi_arvalid,
    input  logic                      m_axi_arready,
    output logic [    AxiIdWidth-1:0] m_axi_arid,
    output logic [  AxiAddrWidth-1:0] m_axi_araddr,
    output logic [               7:0] m_axi_arlen,
    output logic [               2:0] m_axi_arsize,
    output logic [               1:0] m_axi_arburst,
    output logic                      m_axi_arlock,
    output logic [               3:0] m_axi_arcache,
    output logic [               2:0] m_axi_arprot,
    output logic [               3:0] m_axi_arqos,
    input  logic                      m_axi_rvalid,
    output logic                      m_axi_rready,
    input  logic [    AxiIdWidth-1:0] m_axi_rid,
    input  logic [  AxiDataWidth-1:0] m_axi_rdata,
    input  logic [               1:0] m_axi_rresp,
    input  logic                      m_axi_rlast,

    output logic irq
);

  // unit boundaries
  qh_beat_if beat_stream ();
  qh_slotmap_if slotmap ();
  qh_wread_if wread ();
  qh_mark_if mark ();
  qh_snap_if snap ();
  qh_close_if close ();
  qh_acc_rd_if bfp_acc ();
  qh_acc_rd_if export_acc ();
  qh_solve_if solve_req ();
  qh_matrix_if matrix ();
  qh_tri_if triangle ();
  qh_vec_if mgs_vec ();
  qh_vec_if proj_vec ();
  qh_subspace_if subspace ();
  qh_wproj_if wproj ();
  qh_revert_if stale_revert ();
  qh_wload_if wload ();
  qh_hostrd_if #(.AddrWidth(WstoreHostAddrWidth)) wstore_rd ();
  qh_hostrd_if #(.AddrWidth(QstoreHostAddrWidth)) qstore_rd ();
  qh_ingest_csr_if ingest_csr ();
  qh_bf_csr_if bf_csr ();
  qh_wstore_csr_if wstore_csr ();
  qh_sched_csr_if sched_csr ();
  qh_solver_csr_if solver_csr ();
  qh_dma_csr_if dma_csr ();
  qh_blank_if blank_tags ();
  qh_blank_csr_if blank_csr ();

  // beam path
  qh_ingest u_ingest (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .beat         (beat_stream),
      .slotmap      (slotmap),
      .mark         (mark),
      .snap         (snap),
      .blank        (blank_tags),
      .csr          (ingest_csr)
  );

  qh_blank u_blank (
      .clk    (clk),
      .rst_n  (rst_n),
      .beat   (beat_stream),
      .slotmap(slotmap),
      .blank  (blank_tags),
      .csr    (blank_csr)
  );

  qh_bf u_bf (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat         (beat_stream),
      .wread        (wread),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .csr          (bf_csr)
  );

  qh_wstore u_wstore (
      .clk    (clk),
      .rst_n  (rst_n),
      .wread  (wread),
      .slotmap(slotmap),
      .wproj  (wproj),
      .revert (stale_revert),
      .wload  (wload),
      .hostrd (wstore_rd),
      .csr    (wstore_csr)
  );

  // covariance path
  qh_acm u_acm (
      .clk       (clk),
      .rst_n     (rst_n),
      .snap      (snap),
      .close     (close),
      .bfp_acc   (bfp_acc),
      .export_acc(export_acc)
  );

  qh_sched u_sched (
      .clk      (clk),
      .rst_n    (rst_n),
      .mark     (mark),
      .slotmap  (slotmap),
      .close    (close),
      .solve_req(solve_req),
      .commit   (wproj),
      .revert   (stale_revert),
      .csr      (sched_csr)
  );

  qh_bfp u_bfp (
      .clk   (clk),
      .rst_n (rst_n),
      .close (close),
      .solve_req(solve_req),
      .acc   (bfp_acc),
      .matrix(matrix),
      .triangle(triangle)
  );

  // solver units
  qh_mvu u_mvu (
      .clk     (clk),
      .rst_n   (rst_n),
      .triangle(triangle),
      .mgs_op  (mgs_vec),
      .proj_op (proj_vec)
  );

  qh_mgs u_mgs (
      .clk     (clk),
      .rst_n   (rst_n),
      .matrix  (matrix),
      .vec     (mgs_vec),
      .subspace(subspace),
      .slotmap (slotmap),
      .hostrd  (qstore_rd),
      .csr     (solver_csr)
  );

  qh_proj u_proj (
      .clk     (clk),
      .rst_n   (rst_n),
      .subspace(subspace),
      .vec     (proj_vec),
      .wproj   (wproj),
      .csr     (solver_csr)
  );

  // host side
  qh_dma u_dma (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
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
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .wload        (wload),
      .close        (close),
      .acc          (export_acc),
      .csr          (dma_csr)
  );

  qh_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq),
      .ingest_csr    (ingest_csr),
      .bf_csr        (bf_csr),
      .wstore_csr    (wstore_csr),
      .sched_csr     (sched_csr),
      .solver_csr    (solver_csr),
      .dma_csr       (dma_csr),
      .blank_csr     (blank_csr),
      .wstore_rd     (wstore_rd),
      .qstore_rd     (qstore_rd)
  );

endmodule
