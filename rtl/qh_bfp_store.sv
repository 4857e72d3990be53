module qh_bfp_store
  import qh_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         wr_en,
    input  tri_row_idx_t wr_row,
    input  tri_row_t     wr_data,
    input  logic         rd_en,
    input  tri_row_idx_t rd_row,
    output tri_row_t     rd_data
);

  // last row in flops
  localparam int unsigned RamRows = TriRows - 1;
  localparam int unsigned RamAddrWidth = $clog2(RamRows);
  localparam tri_row_idx_t FlopRow = tri_row_idx_t'(RamRows);

  logic ram_re;
  logic ram_we;
  tri_row_t ram_rdata;
  tri_row_t last_row_q;
  logic rd_valid_q;
  logic rd_last_q;
  tri_row_t rd_data_q;

  assign ram_we = wr_en && wr_row != FlopRow;
  assign ram_re = rd_en && rd_row != FlopRow;

  qh_ram_1r1w #(
      .Width($bits(tri_row_t)),
      .Depth(RamRows)
  ) u_ram (
      .clk  (clk),
      .re   (ram_re),
      .raddr(rd_row[RamAddrWidth-1:0]),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(wr_row[RamAddrWidth-1:0]),
      .wdata(wr_data)
  );

  always_ff @(posedge clk) begin
    if (wr_en && wr_row == FlopRow) begin
      last_row_q <= wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      rd_last_q  <= 1'b0;
    end else begin
      rd_valid_q <= rd_en;
      rd_last_q  <= rd_row == FlopRow;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid_q) begin
      rd_data_q <= rd_last_q ? last_row_q : ram_rdata;
    end
  end

  assign rd_data = rd_data_q;

endmodule
