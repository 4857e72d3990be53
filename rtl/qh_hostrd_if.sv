interface qh_hostrd_if #(
    parameter int unsigned AddrWidth = 16
);
  logic req;
  logic [AddrWidth-1:0] addr;
  logic rvalid;
  logic [31:0] rdata;

  modport regs(output req, addr, input rvalid, rdata);
  modport mem(input req, addr, output rvalid, rdata);
endinterface
