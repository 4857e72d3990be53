// stands in for the platform model under Verilator, which cannot read its
// udp table
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
