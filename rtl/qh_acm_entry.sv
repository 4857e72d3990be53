module qh_acm_entry
  import qh_pkg::*;
(
    input  logic                            clk,
    input  logic                            load,
    input  logic    [$clog2(NumInputs)-1:0] index_i,
    input  logic    [$clog2(NumInputs)-1:0] index_j,
    input  sample_t [        NumInputs-1:0] vector,
    input  logic                            write_only,
    input  cov_t                            acc,
    output cov_t                            sum,
    output logic    [         CovWidth-1:0] magnitude
);

  localparam int unsigned ProdWidth = 2 * SampleWidth;
  localparam int unsigned PairWidth = ProdWidth + 1;

  typedef struct packed {
    logic signed [ProdWidth-1:0] re_re;
    logic signed [ProdWidth-1:0] im_im;
    logic signed [ProdWidth-1:0] im_re;
    logic signed [ProdWidth-1:0] re_im;
  } product_t;

  typedef struct packed {
    logic signed [PairWidth-1:0] im;
    logic signed [PairWidth-1:0] re;
  } pair_t;

  sample_t operand_a_q;
  sample_t operand_b_q;
  product_t product_q;
  pair_t pair_q;
  cov_t acc_q;
  cov_t sum_q;

  // operand select
  always_ff @(posedge clk) begin
    if (load) begin
      operand_a_q <= vector[index_i];
      operand_b_q <= vector[index_j];
    end
  end

  // s0 partial products
  always_ff @(posedge clk) begin
    product_q.re_re <= operand_a_q.re * operand_b_q.re;
    product_q.im_im <= operand_a_q.im * operand_b_q.im;
    product_q.im_re <= operand_a_q.im * operand_b_q.re;
    product_q.re_im <= operand_a_q.re * operand_b_q.im;
  end

  // s1 x_i * conj(x_j)
  always_ff @(posedge clk) begin
    pair_q.re <= PairWidth'(product_q.re_re) + PairWidth'(product_q.im_im);
    pair_q.im <= PairWidth'(product_q.im_re) - PairWidth'(product_q.re_im);
    acc_q <= acc;
  end

  // s2 accumulate or first write
  always_ff @(posedge clk) begin
    if (write_only) begin
      sum_q.re <= CovWidth'(pair_q.re);
      sum_q.im <= CovWidth'(pair_q.im);
    end else begin
      sum_q.re <= acc_q.re + CovWidth'(pair_q.re);
      sum_q.im <= acc_q.im + CovWidth'(pair_q.im);
    end
  end

  // s3 magnitude bits
  assign sum = sum_q;
  assign magnitude = (sum_q.re[CovWidth-1] ? -sum_q.re : sum_q.re)
                   | (sum_q.im[CovWidth-1] ? -sum_q.im : sum_q.im);

endmodule
