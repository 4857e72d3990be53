module qh_regs_axil
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // host port
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic [  AxilAddrWidth-1:0] s_axil_awaddr,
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
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,
    output logic [  AxilDataWidth-1:0] s_axil_rdata,
    output logic [                1:0] s_axil_rresp,

    // write command, answered by wr_done
    output logic                       wr_valid,
    output logic [  AxilAddrWidth-1:0] wr_addr,
    output logic [  AxilDataWidth-1:0] wr_data,
    output logic [AxilDataWidth/8-1:0] wr_strb,
    input  logic                       wr_done,
    input  logic                       wr_error,

    // read command, answered by rd_done; rd_addr holds until the next read
    output logic                     rd_valid,
    output logic [AxilAddrWidth-1:0] rd_addr,
    input  logic                     rd_done,
    input  logic                     rd_error,
    input  logic [AxilDataWidth-1:0] rd_data
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  logic                       aw_held;
  logic [  AxilAddrWidth-1:0] aw_addr;
  logic                       w_held;
  logic [  AxilDataWidth-1:0] w_data;
  logic [AxilDataWidth/8-1:0] w_strb;
  logic                       wr_busy;
  logic                       wr_issue;
  logic                       rd_busy;
  logic                       bvalid_q;
  logic                       rvalid_q;

  // ready outputs
  assign s_axil_awready = rst_n && !aw_held;
  assign s_axil_wready  = rst_n && !w_held;
  assign s_axil_arready = rst_n && !rd_busy;
  assign s_axil_bvalid  = rst_n && bvalid_q;
  assign s_axil_rvalid  = rst_n && rvalid_q;

  // write address and data, either order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held <= 1'b1;
      end else if (wr_issue) begin
        aw_held <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held <= 1'b1;
      end else if (wr_issue) begin
        w_held <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr <= s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
  end

  // one write carried out at a time
  assign wr_issue = aw_held && w_held && !wr_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_busy      <= 1'b0;
      wr_valid     <= 1'b0;
      bvalid_q     <= 1'b0;
      s_axil_bresp <= RespOkay;
    end else begin
      wr_valid <= wr_issue;
      if (wr_issue) begin
        wr_busy <= 1'b1;
      end else if (bvalid_q && s_axil_bready) begin
        wr_busy <= 1'b0;
      end
      if (wr_done) begin
        bvalid_q <= 1'b1;
        s_axil_bresp <= wr_error ? RespSlverr : RespOkay;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_issue) begin
      wr_addr <= aw_addr;
      wr_data <= w_data;
      wr_strb <= w_strb;
    end
  end

  // read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_busy      <= 1'b0;
      rd_valid     <= 1'b0;
      rd_addr      <= '0;
      rvalid_q     <= 1'b0;
      s_axil_rresp <= RespOkay;
      s_axil_rdata <= '0;
    end else begin
      rd_valid <= s_axil_arvalid && s_axil_arready;
      if (s_axil_arvalid && s_axil_arready) begin
        rd_busy <= 1'b1;
        rd_addr <= s_axil_araddr;
      end else if (rvalid_q && s_axil_rready) begin
        rd_busy <= 1'b0;
      end
      if (rd_done) begin
        rvalid_q <= 1'b1;
        s_axil_rresp <= rd_error ? RespSlverr : RespOkay;
        s_axil_rdata <= rd_error ? '0 : rd_data;
      end else if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

endmodule
