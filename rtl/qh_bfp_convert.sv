module qh_bfp_convert
  import qh_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  tri_row_idx_t                in_row,
    input  acc_row_t                    in_data,
    input  logic         [ExpWidth-1:0] exponent,
    output logic                        out_valid,
    output tri_row_idx_t                out_row,
    output tri_row_t                    out_data
);

  // one rounding guard bit
  localparam int unsigned GuardWidth = MantWidth + 1;
  localparam int unsigned WideWidth = CovWidth + 1;
  localparam logic signed [GuardWidth-1:0] GuardMax = {1'b0, {(GuardWidth - 1) {1'b1}}};
  localparam logic signed [MantWidth-1:0] MantMax = {1'b0, {(MantWidth - 1) {1'b1}}};

  typedef logic signed [GuardWidth-1:0] guard_t;

  typedef struct packed {
    guard_t im;
    guard_t re;
  } guard_pair_t;

  function automatic guard_t scale(logic signed [CovWidth-1:0] value, logic [ExpWidth-1:0] shift);
    logic signed [WideWidth-1:0] wide;
    wide = {value, 1'b0};
    wide = wide >>> shift;
    return wide[GuardWidth-1:0];
  endfunction

  // round half up, saturating
  function automatic logic signed [MantWidth-1:0] round(guard_t value);
    if (value == GuardMax) begin
      return MantMax;
    end
    return MantWidth'((value + guard_t'(1)) >>> 1);
  endfunction

  logic valid1_q;
  logic valid2_q;
  tri_row_idx_t row1_q;
  tri_row_idx_t row2_q;
  guard_pair_t [TriRowEntries-1:0] scaled_q;
  tri_row_t mant_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
    end else begin
      valid1_q <= in_valid;
      valid2_q <= valid1_q;
    end
  end

  // exponent shift
  always_ff @(posedge clk) begin
    if (in_valid) begin
      row1_q <= in_row;
      for (int k = 0; k < TriRowEntries; k++) begin
        scaled_q[k].re <= scale(in_data[k].re, exponent);
        scaled_q[k].im <= scale(in_data[k].im, exponent);
      end
    end
  end

  // mantissa round
  always_ff @(posedge clk) begin
    if (valid1_q) begin
      row2_q <= row1_q;
      for (int k = 0; k < TriRowEntries; k++) begin
        mant_q[k].re <= round(scaled_q[k].re);
        mant_q[k].im <= round(scaled_q[k].im);
      end
    end
  end

  assign out_valid = valid2_q;
  assign out_row   = row2_q;
  assign out_data  = mant_q;

endmodule
