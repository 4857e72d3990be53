module qh_mgs_coef
  import qh_pkg::*;
  import qh_mgs_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      in_valid,
    input  vec_acc_t [VecCols-1:0]                    in_value,
    output logic                                      out_valid,
    output mant_t    [VecCols-1:0]                    out_coef,
    output logic     [VecCols-1:0][VecShiftWidth-1:0] out_shift
);

  localparam int unsigned MagWidth = 6;
  localparam int unsigned KeepWidth = MantWidth + 1;
  localparam int unsigned CoefShiftWidth = 4;
  localparam logic [MagWidth-1:0] MantMag = MagWidth'(MantWidth - 1);
  localparam logic signed [KeepWidth:0] RoundOne = 1;
  localparam logic signed [KeepWidth-1:0] KeepMax = (1 <<< (KeepWidth - 1)) - 1;
  localparam logic signed [MantWidth-1:0] MantMax = (1 <<< (MantWidth - 1)) - 1;

  typedef logic signed [VecAccWidth-1:0] acc_part_t;
  typedef logic signed [KeepWidth-1:0] keep_t;
  typedef logic signed [MantWidth-1:0] part_t;

  typedef struct packed {
    keep_t im;
    keep_t re;
  } keep_pair_t;

  // guard bit for rounding
  function automatic keep_t keep(acc_part_t value, logic [CoefShiftWidth-1:0] shift);
    return shift == '0 ? keep_t'(value <<< 1) : keep_t'(value >>> (shift - 1'b1));
  endfunction

  // round and saturate
  function automatic part_t settle(keep_t value);
    if (value == KeepMax) begin
      return MantMax;
    end
    return part_t'(((KeepWidth + 1)'(value) + RoundOne) >>> 1);
  endfunction

  logic valid1_q;
  logic valid2_q;
  logic valid3_q;
  vec_acc_t [VecCols-1:0] value1_q;
  logic [VecCols-1:0][CoefShiftWidth-1:0] shift1_q;
  keep_pair_t [VecCols-1:0] kept2_q;
  logic [VecCols-1:0][VecShiftWidth-1:0] product_shift2_q;
  mant_t [VecCols-1:0] coef3_q;
  logic [VecCols-1:0][VecShiftWidth-1:0] product_shift3_q;
  logic [VecCols-1:0][CoefShiftWidth-1:0] shift;

  always_comb begin
    for (int p = 0; p < VecCols; p++) begin
      logic [MagWidth-1:0] mag;
      mag = vec_magnitude_bits(in_value[p]);
      shift[p] = mag > MantMag ? CoefShiftWidth'(mag - MantMag) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
      valid3_q <= 1'b0;
    end else begin
      valid1_q <= in_valid;
      valid2_q <= valid1_q;
      valid3_q <= valid2_q;
    end
  end

  // shift, then round
  always_ff @(posedge clk) begin
    if (in_valid) begin
      value1_q <= in_value;
      shift1_q <= shift;
    end
    if (valid1_q) begin
      for (int p = 0; p < VecCols; p++) begin
        kept2_q[p].re <= keep(value1_q[p].re, shift1_q[p]);
        kept2_q[p].im <= keep(value1_q[p].im, shift1_q[p]);
        product_shift2_q[p] <= VecShiftWidth'(CoefShiftBase) - VecShiftWidth'(shift1_q[p]);
      end
    end
    if (valid2_q) begin
      product_shift3_q <= product_shift2_q;
      for (int p = 0; p < VecCols; p++) begin
        coef3_q[p].re <= settle(kept2_q[p].re);
        coef3_q[p].im <= settle(kept2_q[p].im);
      end
    end
  end

  assign out_valid = valid3_q;
  assign out_coef  = coef3_q;
  assign out_shift = product_shift3_q;

endmodule
