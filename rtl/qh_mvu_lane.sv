module qh_mvu_lane
  import qh_pkg::*;
  import qh_mvu_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  lane_ctl_t in_ctl,
    input  mant_t     in_a,
    input  mant_t     in_b,
    output vec_acc_t  out_result,
    output logic      busy
);

  typedef logic signed [MantWidth-1:0] part_t;
  typedef logic signed [PartialWidth-1:0] partial_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [VecAccWidth-1:0] acc_part_t;

  // one real product as two partial products
  typedef struct packed {
    partial_t high;
    partial_t low;
  } split_t;

  // rr = a.re * b.re, ii = a.im * b.im, ri = a.re * b.im, ir = a.im * b.re
  typedef struct packed {
    split_t rr;
    split_t ii;
    split_t ri;
    split_t ir;
  } split_set_t;

  typedef struct packed {
    product_t rr;
    product_t ii;
    product_t ri;
    product_t ir;
  } product_set_t;

  typedef struct packed {
    acc_part_t rr;
    acc_part_t ii;
    acc_part_t ri;
    acc_part_t ir;
  } scaled_set_t;

  // low partial product carries the rounding constant of the later shift
  function automatic split_t split_mul(part_t a, part_t b, logic [VecShiftWidth-1:0] shift);
    split_t result;
    logic signed [HighWidth-1:0] b_high;
    logic signed [LowWidth:0] b_low;
    partial_t round_bit;
    b_high = b[MantWidth-1:LowWidth];
    b_low = {1'b0, b[LowWidth-1:0]};
    round_bit = shift == '0 ? '0 : partial_t'(1) <<< (shift - 1'b1);
    result.high = partial_t'(a * b_high);
    result.low = partial_t'(a * b_low) + round_bit;
    return result;
  endfunction

  function automatic product_t join_halves(split_t value);
    logic signed [ProductWidth-LowWidth-1:0] upper;
    upper = (ProductWidth - LowWidth)'(value.high) + (ProductWidth - LowWidth)'(value.low >>> LowWidth);
    return {upper, value.low[LowWidth-1:0]};
  endfunction

  function automatic acc_part_t scale_down(product_t value, logic [VecShiftWidth-1:0] shift);
    return acc_part_t'(value >>> shift);
  endfunction

  lane_ctl_t ctl1_q;
  lane_ctl_t ctl2_q;
  lane_ctl_t ctl3_q;
  lane_ctl_t ctl4_q;
  // verilator lint_off UNUSEDSIGNAL
  // the last stage uses only the accumulator fields
  lane_ctl_t ctl5_q;
  // verilator lint_on UNUSEDSIGNAL
  mant_t a1_q;
  mant_t b1_q;
  split_set_t split2_q;
  product_set_t product3_q;
  scaled_set_t scaled4_q;
  vec_acc_t complex5_q;
  vec_acc_t acc_q[VecCols];
  vec_acc_t result_q;
  vec_acc_t sum;

  // control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl1_q <= '0;
      ctl2_q <= '0;
      ctl3_q <= '0;
      ctl4_q <= '0;
      ctl5_q <= '0;
    end else begin
      ctl1_q <= in_ctl;
      ctl2_q <= ctl1_q;
      ctl3_q <= ctl2_q;
      ctl4_q <= ctl3_q;
      ctl5_q <= ctl4_q;
    end
  end

  // operands
  always_ff @(posedge clk) begin
    if (in_ctl.valid) begin
      a1_q <= in_a;
      b1_q <= in_b;
    end
  end

  // partial products
  always_ff @(posedge clk) begin
    if (ctl1_q.valid) begin
      split2_q.rr <= split_mul(a1_q.re, b1_q.re, ctl1_q.shift);
      split2_q.ii <= split_mul(a1_q.im, b1_q.im, ctl1_q.shift);
      split2_q.ri <= split_mul(a1_q.re, b1_q.im, ctl1_q.shift);
      split2_q.ir <= split_mul(a1_q.im, b1_q.re, ctl1_q.shift);
    end
  end

  // whole products
  always_ff @(posedge clk) begin
    if (ctl2_q.valid) begin
      product3_q.rr <= join_halves(split2_q.rr);
      product3_q.ii <= join_halves(split2_q.ii);
      product3_q.ri <= join_halves(split2_q.ri);
      product3_q.ir <= join_halves(split2_q.ir);
    end
  end

  // product shift
  always_ff @(posedge clk) begin
    if (ctl3_q.valid) begin
      scaled4_q.rr <= scale_down(product3_q.rr, ctl3_q.shift);
      scaled4_q.ii <= scale_down(product3_q.ii, ctl3_q.shift);
      scaled4_q.ri <= scale_down(product3_q.ri, ctl3_q.shift);
      scaled4_q.ir <= scale_down(product3_q.ir, ctl3_q.shift);
    end
  end

  // complex product, conj selects conj(a) * b
  always_ff @(posedge clk) begin
    if (ctl4_q.valid) begin
      if (ctl4_q.conj) begin
        complex5_q.re <= scaled4_q.rr + scaled4_q.ii;
        complex5_q.im <= scaled4_q.ri - scaled4_q.ir;
      end else begin
        complex5_q.re <= scaled4_q.rr - scaled4_q.ii;
        complex5_q.im <= scaled4_q.ri + scaled4_q.ir;
      end
    end
  end

  // accumulate by tag
  always_comb begin
    sum = complex5_q;
    if (ctl5_q.accumulate && !ctl5_q.first) begin
      sum.re = acc_q[ctl5_q.tag].re + complex5_q.re;
      sum.im = acc_q[ctl5_q.tag].im + complex5_q.im;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl5_q.valid) begin
      result_q <= sum;
      if (ctl5_q.accumulate) begin
        acc_q[ctl5_q.tag] <= sum;
      end
    end
  end

  assign out_result = result_q;
  assign busy = ctl1_q.valid || ctl2_q.valid || ctl3_q.valid || ctl4_q.valid || ctl5_q.valid;

endmodule
