module qh_acm_store
  import qh_pkg::*;
#(
    parameter int unsigned Depth = NumSlots * TriRows
) (
    input  logic                         clk,
    input  logic                         pass_re,
    input  logic     [$clog2(Depth)-1:0] pass_raddr,
    input  logic                         port_re,
    input  logic     [$clog2(Depth)-1:0] port_raddr,
    output acc_row_t                     ram_rdata,
    input  logic                         ram_we,
    input  logic     [$clog2(Depth)-1:0] ram_waddr,
    input  acc_row_t                     ram_wdata
);

  localparam int unsigned AccRowWidth = $bits(acc_row_t);

  typedef logic [$clog2(Depth)-1:0] acc_addr_t;

  logic ram_re;
  acc_addr_t ram_raddr;

  // the lanes stall for a port read, so pass_re is low whenever port_re is high
  assign ram_re = pass_re || port_re;
  assign ram_raddr = port_re ? port_raddr : pass_raddr;

  qh_ram_1r1w #(
      .Width(AccRowWidth),
      .Depth(Depth)
  ) u_ram (
      .clk  (clk),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

endmodule
