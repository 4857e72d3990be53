module qh_mvu_norm
  import qh_pkg::*;
  import qh_mvu_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic     [   VecColWidth-1:0] in_col,
    input  logic     [  VecElemWidth-1:0] in_row,
    input  vec_acc_t                      in_value,
    output logic                          out_valid,
    output logic     [   VecColWidth-1:0] out_col,
    output logic     [  VecElemWidth-1:0] out_row,
    output mant_t                         out_mant,
    output logic     [ElemShiftWidth-1:0] out_shift,
    output logic     [      MagWidth-1:0] out_mag,
    output logic                          busy
);

  localparam int unsigned KeepWidth = MantWidth + 1;
  localparam logic [MagWidth-1:0] MantMag = MagWidth'(MantWidth - 1);
  localparam logic signed [KeepWidth:0] RoundOne = 1;
  localparam logic signed [KeepWidth:0] RoundMax = (1 <<< (MantWidth - 1)) - 1;
  localparam logic signed [KeepWidth-1:0] KeepMax = (1 <<< (KeepWidth - 1)) - 1;

  typedef logic signed [VecAccWidth-1:0] acc_part_t;
  typedef logic signed [KeepWidth-1:0] keep_t;
  typedef logic signed [MantWidth-1:0] part_t;

  // pre-shift, keeping a round bit
  function automatic keep_t pre_shift(acc_part_t value, logic [ElemShiftWidth-1:0] shift);
    return keep_t'(shift == '0 ? value : value >>> (shift - 1'b1));
  endfunction

  function automatic part_t finish(keep_t value, logic [ElemShiftWidth-1:0] shift);
    if (shift == '0) begin
      return value[MantWidth-1:0];
    end
    // top value saturates
    if (value == KeepMax) begin
      return part_t'(RoundMax);
    end
    return part_t'(((KeepWidth + 1)'(value) + RoundOne) >>> 1);
  endfunction

  logic valid1_q;
  logic valid2_q;
  logic valid3_q;
  logic [VecColWidth-1:0] col1_q;
  logic [VecColWidth-1:0] col2_q;
  logic [VecColWidth-1:0] col3_q;
  logic [VecElemWidth-1:0] row1_q;
  logic [VecElemWidth-1:0] row2_q;
  logic [VecElemWidth-1:0] row3_q;
  vec_acc_t value1_q;
  logic [MagWidth-1:0] mag1_q;
  logic [MagWidth-1:0] mag2_q;
  logic [MagWidth-1:0] mag3_q;
  logic [ElemShiftWidth-1:0] shift2_q;
  logic [ElemShiftWidth-1:0] shift3_q;
  keep_t re2_q;
  keep_t im2_q;
  mant_t mant3_q;

  logic [MagWidth-1:0] mag1;
  logic [ElemShiftWidth-1:0] shift1;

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

  // magnitude bits

  always_ff @(posedge clk) begin
    if (in_valid) begin
      col1_q   <= in_col;
      row1_q   <= in_row;
      value1_q <= in_value;
      mag1_q   <= vec_magnitude_bits(in_value);
    end
  end

  // shift to eighteen bits
  assign mag1   = mag1_q;
  assign shift1 = mag1 > MantMag ? ElemShiftWidth'(mag1 - MantMag) : '0;

  always_ff @(posedge clk) begin
    if (valid1_q) begin
      col2_q   <= col1_q;
      row2_q   <= row1_q;
      mag2_q   <= mag1_q;
      shift2_q <= shift1;
      re2_q    <= pre_shift(value1_q.re, shift1);
      im2_q    <= pre_shift(value1_q.im, shift1);
    end
  end

  // round to mantissa
  always_ff @(posedge clk) begin
    if (valid2_q) begin
      col3_q     <= col2_q;
      row3_q     <= row2_q;
      mag3_q     <= mag2_q;
      shift3_q   <= shift2_q;
      mant3_q.re <= finish(re2_q, shift2_q);
      mant3_q.im <= finish(im2_q, shift2_q);
    end
  end

  assign out_valid = valid3_q;
  assign out_col   = col3_q;
  assign out_row   = row3_q;
  assign out_mant  = mant3_q;
  assign out_shift = shift3_q;
  assign out_mag   = mag3_q;
  assign busy      = valid1_q || valid2_q || valid3_q;

endmodule
