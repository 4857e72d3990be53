module qh_fifo_checker #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push,
    input logic                       full,
    input logic                       pop,
    input logic [          Width-1:0] rdata,
    input logic                       empty,
    input logic [$clog2(Depth+1)-1:0] count
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  // usage
  a_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("qh_fifo: push while full");

  a_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("qh_fifo: pop while empty");

  // occupancy
  if (2 ** CountWidth - 1 > Depth) begin : g_count_range
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(Depth));
  end

  a_empty_count :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (count == '0));

  a_full_count :
  assert property (@(posedge clk) disable iff (!rst_n) full == (count == CountWidth'(Depth)));

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |=> count == $past(
      count
  ) + 1'b1);

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !empty && !pop |=> !empty && rdata == $past(
      rdata
  ));

endmodule
