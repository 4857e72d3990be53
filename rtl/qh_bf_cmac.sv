module qh_bf_cmac
  import qh_pkg::*;
  import qh_bf_pkg::*;
(
    input logic clk,

    // operands, registered by the array
    input logic signed [    WeightWidth-1:0] weight_re,
    input logic signed [    WeightWidth-1:0] weight_im,
    input logic signed [WeightDiffWidth-1:0] weight_diff,
    input logic signed [    SampleWidth-1:0] sample_re,
    input logic signed [SampleTermWidth-1:0] sample_diff,
    input logic signed [SampleTermWidth-1:0] sample_sum,

    // conj(w) x, two cycles later
    output lane_sum_t product
);

  // k1 = xr (wr - wi), k2 = wr (xi - xr), k3 = wi (xr + xi), so that
  // re = k1 + k3 = wr xr + wi xi and im = k1 + k2 = wr xi - wi xr
  logic signed [ProductWidth-1:0] k1;
  logic signed [ProductWidth-1:0] k2;
  logic signed [ProductWidth-1:0] k3;

  // three multiplies
  always_ff @(posedge clk) begin
    k1 <= ProductWidth'(sample_re) * ProductWidth'(weight_diff);
    k2 <= ProductWidth'(weight_re) * ProductWidth'(sample_diff);
    k3 <= ProductWidth'(weight_im) * ProductWidth'(sample_sum);
  end

  // recombine the products
  always_ff @(posedge clk) begin
    product.re <= LaneWidth'(k1) + LaneWidth'(k3);
    product.im <= LaneWidth'(k1) + LaneWidth'(k2);
  end

endmodule
