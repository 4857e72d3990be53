module qh_mgs_fpu
  import qh_pkg::*;
  import qh_mgs_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  fpu_op_e                         in_op,
    input  sfloat_t                         in_a,
    input  sfloat_t                         in_b,
    input  logic        [FloatIntWidth-1:0] in_int,
    input  logic                            in_int_signed,
    input  logic signed [FloatExpWidth-1:0] in_int_exp,
    input  logic        [     RegWidth-1:0] in_dst,
    output logic                            out_valid,
    output logic        [     RegWidth-1:0] out_dst,
    output sfloat_t                         out_result
);

  localparam int unsigned LowWidth = 9;
  localparam int unsigned PartialWidth = FloatMantWidth + LowWidth;
  localparam int unsigned ProductWidth = 2 * FloatMantWidth;
  localparam int unsigned GuardWidth = FloatMantWidth + 2;
  localparam int unsigned SumWidth = GuardWidth + 1;
  localparam int unsigned ZeroCountWidth = $clog2(FloatWideWidth + 1);
  localparam int unsigned SeedIndexWidth = 6;
  localparam int unsigned SeedWidth = 10;
  localparam int unsigned NewtonSteps = 2;
  localparam int unsigned StepWidth = 3;

  typedef logic signed [FloatExpWidth-1:0] exp_t;
  typedef logic [FloatWideWidth-1:0] wide_t;

  // newton step y * (3/2 - h * y * y) for y = 1/sqrt(f), with h = f/2
  typedef enum logic [1:0] {
    NewtonSquare = 2'd0,
    NewtonScale  = 2'd1,
    NewtonDiff   = 2'd2,
    NewtonUpdate = 2'd3
  } newton_e;

  typedef struct packed {
    logic valid;
    logic internal;
    fpu_op_e op;
    logic [RegWidth-1:0] dst;
    logic sign;
    exp_t top_exp;
  } stage_t;

  function automatic logic [ZeroCountWidth-1:0] leading_zeros(wide_t value);
    logic [ZeroCountWidth-1:0] count;
    count = ZeroCountWidth'(FloatWideWidth);
    for (int b = 0; b < FloatWideWidth; b++) begin
      if (value[b]) begin
        count = ZeroCountWidth'(FloatWideWidth - 1 - b);
      end
    end
    return count;
  endfunction

  stage_t s1_q;
  stage_t s2_q;
  stage_t s3_q;
  // verilator lint_off UNUSEDSIGNAL
  // the operation is decoded by stage 3
  stage_t s4_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [PartialWidth-1:0] low1_q;
  logic [PartialWidth-1:0] high1_q;
  logic [GuardWidth-1:0] greater1_q;
  logic [GuardWidth-1:0] lesser1_q;
  exp_t greater_exp1_q;
  exp_t lesser_exp1_q;
  logic subtract1_q;
  wide_t int1_q;
  logic [GuardWidth-1:0] greater2_q;
  logic [GuardWidth-1:0] lesser2_q;
  logic subtract2_q;
  wide_t wide2_q;
  wide_t wide3_q;
  wide_t wide4_q;
  logic [ZeroCountWidth-1:0] zeros4_q;
  logic out_valid_q;
  logic out_internal_q;
  logic [RegWidth-1:0] out_dst_q;
  sfloat_t out_q;

  // newton sequence
  logic newton_active_q;
  newton_e newton_step_q;
  logic [StepWidth-1:0] newton_round_q;
  logic newton_wait_q;
  sfloat_t half_q;
  sfloat_t root_q;
  sfloat_t temp_q;
  exp_t scale_exp_q;
  logic [RegWidth-1:0] newton_dst_q;
  logic [SeedWidth-1:0] seed;
  logic newton_issue;
  logic newton_done;

  logic [ProductWidth-1:0] product;
  logic [SumWidth-1:0] sum;
  logic [FloatMantWidth-1:0] normalized;

  // operation entering the pipeline
  logic go;
  fpu_op_e op;
  sfloat_t a;
  sfloat_t b;
  logic internal;

  // first stage inputs
  sfloat_t b_eff;
  logic a_bigger;
  sfloat_t greater;
  sfloat_t lesser;
  logic [FloatExpWidth:0] gap;
  logic [FloatIntWidth-1:0] int_mag;

  qh_rsqrt_seed u_seed (
      .index({in_a.exp[0], in_a.mant[FloatMantWidth-2-:SeedIndexWidth-1]}),
      .seed (seed)
  );

  // operand select, newton first
  always_comb begin
    go = in_valid && in_op != FpuRsqrt;
    op = in_op;
    a = in_a;
    b = in_b;
    internal = 1'b0;
    if (newton_issue) begin
      go = 1'b1;
      internal = 1'b1;
      case (newton_step_q)
        NewtonSquare: begin
          op = FpuMul;
          a  = root_q;
          b  = root_q;
        end
        NewtonScale: begin
          op = FpuMul;
          a  = half_q;
          b  = temp_q;
        end
        NewtonDiff: begin
          op = FpuSub;
          a  = FloatThreeHalves;
          b  = temp_q;
        end
        default: begin
          op = FpuMul;
          a  = root_q;
          b  = temp_q;
        end
      endcase
    end
  end

  // stage 1 partial products, order
  assign b_eff = op == FpuSub ? '{sign: !b.sign, exp: b.exp, mant: b.mant} : b;
  assign a_bigger = magnitude_key(a.exp, a.mant) >= magnitude_key(b_eff.exp, b_eff.mant);
  assign greater = a_bigger ? a : b_eff;
  assign lesser = a_bigger ? b_eff : a;
  assign int_mag = in_int_signed && in_int[31] ? FloatIntWidth'(-in_int[31:0]) :
      in_int_signed ? FloatIntWidth'(in_int[31:0]) : in_int;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
      s4_q <= '0;
    end else begin
      s1_q.valid <= go;
      s1_q.internal <= internal;
      s1_q.op <= op;
      s1_q.dst <= in_dst;
      case (op)
        FpuMul: begin
          s1_q.sign <= a.sign ^ b.sign;
          s1_q.top_exp <= a.exp + b.exp + exp_t'(1);
        end
        FpuAdd, FpuSub: begin
          s1_q.sign <= greater.sign;
          s1_q.top_exp <= greater.exp + exp_t'(1);
        end
        default: begin
          s1_q.sign <= in_int_signed && in_int[31];
          s1_q.top_exp <= in_int_exp + exp_t'(FloatWideWidth - 1);
        end
      endcase
      s2_q <= s1_q;
      s3_q <= s2_q;
      s4_q <= s3_q;
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      low1_q <= PartialWidth'(a.mant * b.mant[LowWidth-1:0]);
      high1_q <= PartialWidth'(a.mant * b.mant[FloatMantWidth-1:LowWidth]);
      greater1_q <= {greater.mant, 2'b00};
      lesser1_q <= {lesser.mant, 2'b00};
      greater_exp1_q <= greater.exp;
      lesser_exp1_q <= lesser.exp;
      subtract1_q <= greater.sign != lesser.sign;
      int1_q <= int_mag;
    end
  end

  // stage 2 product and alignment
  assign gap = (FloatExpWidth + 1)'(greater_exp1_q) - (FloatExpWidth + 1)'(lesser_exp1_q);
  assign product = {high1_q, {LowWidth{1'b0}}} + ProductWidth'(low1_q);
  always_ff @(posedge clk) begin
    if (s1_q.valid) begin
      case (s1_q.op)
        FpuMul:  wide2_q <= {product, {(FloatWideWidth - ProductWidth) {1'b0}}};
        default: wide2_q <= int1_q;
      endcase
      greater2_q  <= greater1_q;
      lesser2_q   <= gap > (FloatExpWidth + 1)'(GuardWidth) ? '0 : lesser1_q >> gap;
      subtract2_q <= subtract1_q;
    end
  end

  // stage 3 sum
  assign sum = subtract2_q ? SumWidth'(greater2_q) - SumWidth'(lesser2_q) :
      SumWidth'(greater2_q) + SumWidth'(lesser2_q);
  always_ff @(posedge clk) begin
    if (s2_q.valid) begin
      case (s2_q.op)
        FpuAdd, FpuSub: begin
          wide3_q <= {sum, {(FloatWideWidth - SumWidth) {1'b0}}};
        end
        default: wide3_q <= wide2_q;
      endcase
    end
  end

  // stage 4 leading zeros
  always_ff @(posedge clk) begin
    if (s3_q.valid) begin
      wide4_q  <= wide3_q;
      zeros4_q <= leading_zeros(wide3_q);
    end
  end

  // stage 5 normalize
  assign normalized = FloatMantWidth'((wide4_q << zeros4_q) >> (FloatWideWidth - FloatMantWidth));
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_internal_q <= 1'b0;
    end else begin
      out_valid_q <= s4_q.valid;
      out_internal_q <= s4_q.internal;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_q.valid) begin
      out_dst_q <= s4_q.dst;
      if (wide4_q == '0) begin
        out_q <= FloatZero;
      end else begin
        out_q.sign <= s4_q.sign;
        out_q.exp  <= s4_q.top_exp - exp_t'(zeros4_q);
        out_q.mant <= normalized;
      end
    end
  end

  // newton seed and two rounds
  assign newton_issue = newton_active_q && !newton_wait_q;
  assign newton_done = out_valid_q && out_internal_q && newton_step_q == NewtonUpdate
      && newton_round_q == StepWidth'(NewtonSteps - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      newton_active_q <= 1'b0;
      newton_wait_q   <= 1'b0;
      newton_step_q   <= NewtonSquare;
      newton_round_q  <= '0;
    end else begin
      if (in_valid && in_op == FpuRsqrt) begin
        newton_active_q <= 1'b1;
        newton_wait_q   <= 1'b0;
        newton_step_q   <= NewtonSquare;
        newton_round_q  <= '0;
      end else begin
        if (newton_issue) begin
          newton_wait_q <= 1'b1;
        end
        if (out_valid_q && out_internal_q) begin
          newton_wait_q <= 1'b0;
          newton_step_q <= newton_e'(newton_step_q + 1'b1);
          if (newton_step_q == NewtonUpdate) begin
            newton_round_q <= newton_round_q + 1'b1;
          end
          if (newton_done) begin
            newton_active_q <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_op == FpuRsqrt) begin
      half_q <= '{sign: 1'b0, exp: exp_t'(in_a.exp[0]) - exp_t'(1), mant: in_a.mant};
      root_q <= '{
          sign: 1'b0,
          exp: -exp_t'(1),
          mant: {seed, {(FloatMantWidth - SeedWidth) {1'b0}}}
      };
      scale_exp_q <= in_a.exp >>> 1;
      newton_dst_q <= in_dst;
    end else if (out_valid_q && out_internal_q) begin
      if (newton_step_q == NewtonUpdate) begin
        root_q <= out_q;
      end else begin
        temp_q <= out_q;
      end
    end
  end

  assign out_valid = out_valid_q && (!out_internal_q || newton_done);
  assign out_dst = out_internal_q ? newton_dst_q : out_dst_q;
  assign out_result = out_internal_q ?
      '{sign: 1'b0, exp: out_q.exp - scale_exp_q, mant: out_q.mant}
      : out_q;

endmodule
