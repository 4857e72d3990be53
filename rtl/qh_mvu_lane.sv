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

  localparam int unsigned RowWidth = MantWidth + 2;
  localparam int unsigned RowCount = BoothDigits + 1;

  typedef logic signed [MantWidth-1:0] part_t;
  typedef logic signed [RowWidth-1:0] row_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [VecAccWidth-1:0] acc_part_t;
  typedef logic [2**VecShiftWidth-2:0] round_bit_t;

  typedef struct packed {
    product_t sum;
    product_t carry;
  } carry_save_t;

  // rr = a.re * b.re, ii = a.im * b.im, ri = a.re * b.im, ir = a.im * b.re
  typedef struct packed {
    carry_save_t rr;
    carry_save_t ii;
    carry_save_t ri;
    carry_save_t ir;
  } partial_set_t;

  typedef struct packed {
    acc_part_t rr;
    acc_part_t ii;
    acc_part_t ri;
    acc_part_t ir;
  } scaled_set_t;

  // radix-4 booth digit
  typedef struct packed {
    logic neg;
    logic two;
    logic one;
  } digit_t;

  typedef digit_t [BoothDigits-1:0] recoded_t;

  function automatic recoded_t recode(part_t b);
    recoded_t result;
    logic [MantWidth:0] bits;
    bits = {b, 1'b0};
    for (int j = 0; j < BoothDigits; j++) begin
      result[j].one = bits[2*j+1] ^ bits[2*j];
      result[j].two = bits[2*j+:3] == 3'b011 || bits[2*j+:3] == 3'b100;
      result[j].neg = bits[2*j+2];
    end
    return result;
  endfunction

  // booth partial product row
  function automatic row_t booth_row(part_t a, digit_t digit);
    row_t magnitude;
    magnitude = digit.one ? row_t'(a) : digit.two ? row_t'(a) <<< 1 : '0;
    return digit.neg ? ~magnitude : magnitude;
  endfunction

  // round bit, decoded early
  function automatic round_bit_t round_bit(logic [VecShiftWidth-1:0] shift);
    if (shift == '0) begin
      return '0;
    end
    return round_bit_t'(1) << (shift - 1'b1);
  endfunction

  // three rows to two
  function automatic carry_save_t compress(product_t x, product_t y, product_t z);
    carry_save_t result;
    result.sum   = x ^ y ^ z;
    result.carry = ((x & y) | (x & z) | (y & z)) << 1;
    return result;
  endfunction

  // the booth rows are reduced to carry-save form in five full-adder levels, and
  // the carry-propagate add is left to the next stage
  function automatic carry_save_t booth_mul(part_t a, recoded_t b);
    product_t [RowCount-1:0] rows;
    carry_save_t [6:0] level;
    rows[BoothDigits] = '0;
    for (int j = 0; j < BoothDigits; j++) begin
      rows[j] = product_t'(booth_row(a, b[j])) <<< (2 * j);
      rows[BoothDigits][2*j] = b[j].neg;
    end
    level[0] = compress(rows[0], rows[1], rows[2]);
    level[1] = compress(rows[3], rows[4], rows[5]);
    level[2] = compress(rows[6], rows[7], rows[8]);
    level[3] = compress(level[0].sum, level[0].carry, level[1].sum);
    level[4] = compress(level[1].carry, level[2].sum, level[2].carry);
    level[5] = compress(level[3].sum, level[3].carry, level[4].sum);
    level[6] = compress(level[5].sum, level[5].carry, level[4].carry);
    return compress(level[6].sum, level[6].carry, rows[BoothDigits]);
  endfunction

  // whole rounded product, shifted down
  function automatic acc_part_t scale_down(carry_save_t partial, round_bit_t round_bits,
                                           logic [VecShiftWidth-1:0] shift);
    product_t product;
    product = partial.sum + partial.carry + product_t'(round_bits);
    return acc_part_t'(product >>> shift);
  endfunction

  lane_ctl_t ctl1_q;
  lane_ctl_t ctl2_q;
  lane_ctl_t ctl3_q;
  // verilator lint_off UNUSEDSIGNAL
  // the last stage uses only the accumulator fields
  lane_ctl_t ctl4_q;
  // verilator lint_on UNUSEDSIGNAL
  mant_t a1_q;
  recoded_t b_re1_q;
  recoded_t b_im1_q;
  partial_set_t partial2_q;
  round_bit_t round_bit2_q;
  scaled_set_t scaled3_q;
  vec_acc_t complex4_q;
  vec_acc_t addend4_q;
  vec_acc_t acc_q[VecCols];
  vec_acc_t result_q;
  vec_acc_t sum;
  logic forward;

  // control pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl1_q <= '0;
      ctl2_q <= '0;
      ctl3_q <= '0;
      ctl4_q <= '0;
    end else begin
      ctl1_q <= in_ctl;
      ctl2_q <= ctl1_q;
      ctl3_q <= ctl2_q;
      ctl4_q <= ctl3_q;
    end
  end

  // operands, b recoded
  always_ff @(posedge clk) begin
    a1_q <= in_a;
    b_re1_q <= recode(in_b.re);
    b_im1_q <= recode(in_b.im);
  end

  // partial products
  always_ff @(posedge clk) begin
    partial2_q.rr <= booth_mul(a1_q.re, b_re1_q);
    partial2_q.ii <= booth_mul(a1_q.im, b_im1_q);
    partial2_q.ri <= booth_mul(a1_q.re, b_im1_q);
    partial2_q.ir <= booth_mul(a1_q.im, b_re1_q);
    round_bit2_q  <= round_bit(ctl1_q.shift);
  end

  // whole products, shifted
  always_ff @(posedge clk) begin
    scaled3_q.rr <= scale_down(partial2_q.rr, round_bit2_q, ctl2_q.shift);
    scaled3_q.ii <= scale_down(partial2_q.ii, round_bit2_q, ctl2_q.shift);
    scaled3_q.ri <= scale_down(partial2_q.ri, round_bit2_q, ctl2_q.shift);
    scaled3_q.ir <= scale_down(partial2_q.ir, round_bit2_q, ctl2_q.shift);
  end

  // complex product and conjugate
  always_ff @(posedge clk) begin
    if (ctl3_q.conj) begin
      complex4_q.re <= scaled3_q.rr + scaled3_q.ii;
      complex4_q.im <= scaled3_q.ri - scaled3_q.ir;
    end else begin
      complex4_q.re <= scaled3_q.rr - scaled3_q.ii;
      complex4_q.im <= scaled3_q.ri + scaled3_q.ir;
    end
  end

  // the accumulator of a tag is selected a cycle ahead, and the sum being written
  // is forwarded when the next micro-op uses the same tag, to keep the tag select
  // out of the adder's cycle
  assign forward = ctl4_q.valid && ctl4_q.accumulate && ctl4_q.tag == ctl3_q.tag;

  always_ff @(posedge clk) begin
    if (!ctl3_q.accumulate || ctl3_q.first) begin
      addend4_q <= '0;
    end else if (forward) begin
      addend4_q <= sum;
    end else begin
      addend4_q <= acc_q[ctl3_q.tag];
    end
  end

  // accumulate by tag
  assign sum.re = addend4_q.re + complex4_q.re;
  assign sum.im = addend4_q.im + complex4_q.im;

  always_ff @(posedge clk) begin
    result_q <= sum;
    if (ctl4_q.valid && ctl4_q.accumulate) begin
      acc_q[ctl4_q.tag] <= sum;
    end
  end

  assign out_result = result_q;
  assign busy = ctl1_q.valid || ctl2_q.valid || ctl3_q.valid || ctl4_q.valid;

endmodule
