module qh_regs_counter
  import qh_pkg::*;
#(
    parameter int unsigned IncWidth = 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [  IncWidth-1:0] inc,
    input  logic                  clear,
    output logic [CountWidth-1:0] count
);

  logic [CountWidth-1:0] base;
  logic [  CountWidth:0] sum;

  // an event in the clear cycle counts from zero
  assign base = clear ? '0 : count;
  assign sum  = {1'b0, base} + (CountWidth + 1)'(inc);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else if (sum[CountWidth]) begin
      count <= '1;
    end else begin
      count <= sum[CountWidth-1:0];
    end
  end

endmodule
