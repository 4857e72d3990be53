module qh_regs
  import qh_pkg::*;
  import qh_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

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

    output logic irq,

    qh_ingest_csr_if.regs ingest_csr,
    qh_bf_csr_if.regs     bf_csr,
    qh_wstore_csr_if.regs wstore_csr,
    qh_sched_csr_if.regs  sched_csr,
    qh_solver_csr_if.regs solver_csr,
    qh_dma_csr_if.regs    dma_csr,
    qh_blank_csr_if.regs  blank_csr,
    qh_hostrd_if.regs     wstore_rd,
    qh_hostrd_if.regs     qstore_rd
);

  slot_result_t [     NumSlots-1:0] slot_result;
  logic                             stats_capture;
  logic         [BankSlotWidth-1:0] stats_bank_slot;
  logic         [              1:0] stats_part;
  logic         [ AxiDataWidth-1:0] result_data     [ResultBanks];

  qh_regs_control u_control (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (s_axil_awprot),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arprot  (s_axil_arprot),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .irq            (irq),
      .ingest_csr     (ingest_csr),
      .bf_csr         (bf_csr),
      .wstore_csr     (wstore_csr),
      .sched_csr      (sched_csr),
      .solver_csr     (solver_csr),
      .dma_csr        (dma_csr),
      .blank_csr      (blank_csr),
      .wstore_rd      (wstore_rd),
      .qstore_rd      (qstore_rd),
      .slot_result    (slot_result),
      .stats_capture  (stats_capture),
      .stats_bank_slot(stats_bank_slot),
      .stats_part     (stats_part),
      .result_data    (result_data)
  );

  for (genvar b = 0; b < ResultBanks; b++) begin : g_results
    qh_regs_results #(
        .Bank(b)
    ) u_results (
        .clk             (clk),
        .rst_n           (rst_n),
        .solve_done      (solver_csr.solve_done),
        .solve_slot      (solver_csr.solve_slot),
        .solve_rank      (solver_csr.solve_rank),
        .solve_iterations(solver_csr.solve_iterations),
        .solve_kept      (solver_csr.solve_kept),
        .solve_lambda    (solver_csr.solve_lambda),
        .solve_sigma     (solver_csr.solve_sigma),
        .slot_result     (slot_result[b*BankSlots+:BankSlots]),
        .stats_capture   (stats_capture),
        .stats_slot      (stats_bank_slot),
        .stats_part      (stats_part),
        .stats_data      (result_data[b])
    );
  end

endmodule
