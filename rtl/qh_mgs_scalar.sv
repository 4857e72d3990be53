module qh_mgs_scalar
  import qh_pkg::*;
  import qh_mgs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // sequencer state
    input mgs_state_e                   state,
    input logic                         start,
    input logic       [   SubWidth-1:0] sub,
    input logic       [VecColWidth-1:0] col,
    input logic       [VecColWidth-1:0] last_col,
    input logic                         repl,
    input logic       [    VecCols-1:0] kept,
    input logic       [    VecCols-1:0] fresh,

    // parameters of the solve
    input logic [             15:0] tolerance,
    input logic [             15:0] collapse,
    input logic [             15:0] alpha,
    input logic [     ExpWidth-1:0] exponent,
    input logic [FloatIntWidth-1:0] trace,

    // engine results
    input logic     vec_rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the zero flags repeat what the column norms show
    input vec_rsp_t vec_rsp,
    // verilator lint_on UNUSEDSIGNAL

    // solve decisions
    output logic                             idle,
    output logic                             collapsed,
    output logic                             converged,
    output logic        [       VecCols-1:0] rank_now,
    output logic        [FloatMantWidth-1:0] root_mant,
    output logic signed [ FloatExpWidth-1:0] root_exp,

    // results for the statistics record
    output sfloat_t [VecCols-1:0] result_lambda,
    output sfloat_t               result_sigma
);

  localparam int unsigned PendWidth = 4;
  localparam sfloat_t BasisNorm = '{sign: 1'b0, exp: 10'(BasisNormExp), mant: 18'h20000};

  logic [15:0] tolerance_q;
  logic [15:0] collapse_q;
  logic [15:0] alpha_q;
  logic [ExpWidth-1:0] exponent_q;
  logic [FloatIntWidth-1:0] trace_q;
  logic [PendWidth-1:0] pending_q;
  logic [VecCols-1:0][VecExpWidth-1:0] col_exp_q;
  vec_acc_t [VecCols-1:0] rayleigh_q;
  vec_acc_t [VecCols-1:0] acc_q;
  sfloat_t reg_q[NumRegs];

  logic fpu_valid;
  fpu_op_e fpu_op;
  sfloat_t fpu_a;
  sfloat_t fpu_b;
  logic [FloatIntWidth-1:0] fpu_int;
  logic fpu_int_signed;
  logic signed [FloatExpWidth-1:0] fpu_int_exp;
  logic [RegWidth-1:0] fpu_dst;
  logic fpu_valid_q;
  fpu_op_e fpu_op_q;
  sfloat_t fpu_a_q;
  sfloat_t fpu_b_q;
  logic [FloatIntWidth-1:0] fpu_int_q;
  logic fpu_int_signed_q;
  logic signed [FloatExpWidth-1:0] fpu_int_exp_q;
  logic [RegWidth-1:0] fpu_dst_q;
  logic fpu_out_valid;
  logic [RegWidth-1:0] fpu_out_dst;
  sfloat_t fpu_out;
  logic signed [FloatExpWidth-1:0] limit_exp;
  logic [FloatMantWidth-1:0] limit_mant;

  qh_mgs_fpu u_fpu (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (fpu_valid_q),
      .in_op        (fpu_op_q),
      .in_a         (fpu_a_q),
      .in_b         (fpu_b_q),
      .in_int       (fpu_int_q),
      .in_int_signed(fpu_int_signed_q),
      .in_int_exp   (fpu_int_exp_q),
      .in_dst       (fpu_dst_q),
      .out_valid    (fpu_out_valid),
      .out_dst      (fpu_out_dst),
      .out_result   (fpu_out)
  );

  // parameters and engine results
  always_ff @(posedge clk) begin
    if (state == StIdle && start) begin
      tolerance_q <= tolerance;
      collapse_q  <= collapse;
      alpha_q     <= alpha;
      exponent_q  <= exponent;
      trace_q     <= trace;
    end
    if (state == StMatvecWait && vec_rsp_valid) begin
      col_exp_q <= vec_rsp.exponent;
    end
    if (state == StRayWait && vec_rsp_valid) begin
      if (sub == '0) begin
        rayleigh_q <= vec_rsp.value[VecCols-1:0];
      end else begin
        acc_q <= vec_rsp.value[VecCols-1:0];
      end
    end
  end

  // collapse test and scale
  assign limit_exp = repl ? reg_q[RegBasisLimit].exp : reg_q[RegCollapseLimit].exp;
  assign limit_mant = repl ? reg_q[RegBasisLimit].mant : reg_q[RegCollapseLimit].mant;
  assign collapsed = reg_q[RegNorm].mant == '0 || magnitude_key(
      reg_q[RegNorm].exp, reg_q[RegNorm].mant
  ) <= magnitude_key(
      limit_exp, limit_mant
  );
  assign root_mant = reg_q[RegRoot].mant;
  assign root_exp = reg_q[RegRoot].exp;

  always_comb begin
    for (int c = 0; c < VecCols; c++) begin
      result_lambda[c] = reg_q[reg_of(RegLambda, VecColWidth'(c))];
    end
  end
  assign result_sigma = reg_q[RegSigma];

  // convergence over kept columns
  always_comb begin
    converged = |kept;
    for (int c = 0; c < VecCols; c++) begin
      logic [RegWidth-1:0] diff;
      logic [RegWidth-1:0] limit;
      diff  = reg_of(RegDiff, VecColWidth'(c));
      limit = reg_of(RegTolerance, VecColWidth'(c));
      if (kept[c] && (fresh[c] || magnitude_key(
              reg_q[diff].exp, reg_q[diff].mant
          ) >= magnitude_key(
              reg_q[limit].exp, reg_q[limit].mant
          ))) begin
        converged = 1'b0;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < VecCols; c++) begin
      sfloat_t lambda;
      lambda = reg_q[reg_of(RegLambda, VecColWidth'(c))];
      rank_now[c] = kept[c] && !lambda.sign && lambda.mant != '0 &&
          magnitude_key(lambda.exp, lambda.mant) >
          magnitude_key(reg_q[RegRankLimit].exp, reg_q[RegRankLimit].mant);
    end
  end

  // scalar operations
  always_comb begin
    fpu_valid = 1'b0;
    fpu_op = FpuI2f;
    fpu_a = FloatZero;
    fpu_b = FloatZero;
    fpu_int = '0;
    fpu_int_signed = 1'b1;
    fpu_int_exp = '0;
    fpu_dst = RegNorm;
    case (state)
      StSetup: begin
        fpu_valid = 1'b1;
        fpu_int_signed = 1'b0;
        case (sub[1:0])
          2'd0: begin
            fpu_int = FloatIntWidth'(collapse_q);
            fpu_int_exp = FloatExpWidth'(FractionExp);
            fpu_dst = RegCollapse;
          end
          2'd1: begin
            fpu_int = FloatIntWidth'(tolerance_q);
            fpu_int_exp = FloatExpWidth'(FractionExp);
            fpu_dst = RegTolFrac;
          end
          2'd2: begin
            fpu_int = FloatIntWidth'(alpha_q);
            fpu_int_exp = FloatExpWidth'(AlphaExp);
            fpu_dst = RegAlpha;
          end
          default: begin
            fpu_int = trace_q;
            fpu_int_exp = -FloatExpWidth'(exponent_q);
            fpu_dst = RegTrace;
          end
        endcase
      end
      StSetupLimit: begin
        fpu_valid = 1'b1;
        fpu_op = FpuMul;
        fpu_a = reg_q[RegCollapse];
        fpu_b = BasisNorm;
        fpu_dst = RegBasisLimit;
      end
      StNormWait: begin
        fpu_valid = vec_rsp_valid;
        fpu_int   = FloatIntWidth'(signed'(vec_rsp.value[col].re));
        fpu_dst   = RegNorm;
      end
      StNormLimit: begin
        fpu_valid = !repl;
        fpu_op = FpuMul;
        fpu_a = reg_q[RegCollapse];
        fpu_b = reg_q[reg_of(RegNormPre, col)];
        fpu_dst = RegCollapseLimit;
      end
      StRsqrt: begin
        fpu_valid = 1'b1;
        fpu_op = FpuRsqrt;
        fpu_a = reg_q[RegNorm];
        fpu_dst = RegRoot;
      end
      StRayConv: begin
        fpu_valid = sub < SubWidth'(2 * VecCols);
        if (sub[2]) begin
          fpu_int = FloatIntWidth'(signed'(acc_q[sub[1:0]].re));
          fpu_dst = reg_of(RegNormPre, sub[1:0]);
        end else begin
          fpu_int = FloatIntWidth'(signed'(rayleigh_q[sub[1:0]].re));
          fpu_int_exp = FloatExpWidth'(signed'(col_exp_q[sub[1:0]])) - FloatExpWidth'(DotExp);
          fpu_dst = reg_of(RegLambda, sub[1:0]);
        end
      end
      StConv: begin
        fpu_valid = sub < SubWidth'(2 * VecCols);
        if (sub[2]) begin
          fpu_op = FpuMul;
          fpu_a = reg_q[RegTolFrac];
          fpu_b.exp = reg_q[reg_of(RegLambda, sub[1:0])].exp;
          fpu_b.mant = reg_q[reg_of(RegLambda, sub[1:0])].mant;
          fpu_dst = reg_of(RegTolerance, sub[1:0]);
        end else begin
          fpu_op  = FpuSub;
          fpu_a   = reg_q[reg_of(RegLambda, sub[1:0])];
          fpu_b   = reg_q[reg_of(RegLambdaOld, sub[1:0])];
          fpu_dst = reg_of(RegDiff, sub[1:0]);
        end
      end
      StSum: begin
        fpu_valid = pending_q == '0 && sub < SubWidth'(VecCols) && kept[sub[1:0]];
        fpu_op = FpuAdd;
        fpu_a = reg_q[RegSum];
        fpu_b = reg_q[reg_of(RegLambda, sub[1:0])];
        fpu_dst = RegSum;
      end
      StNoise: begin
        fpu_valid = 1'b1;
        fpu_op = FpuSub;
        fpu_a = reg_q[RegTrace];
        fpu_b = reg_q[RegSum];
        fpu_dst = RegNoiseSum;
      end
      StSigma: begin
        fpu_valid = pending_q == '0;
        fpu_op = FpuMul;
        fpu_a = reg_q[RegNoiseSum].sign ? FloatZero : reg_q[RegNoiseSum];
        fpu_b = NoiseReciprocal[last_col];
        fpu_dst = RegSigma;
      end
      StLimit: begin
        fpu_valid = pending_q == '0;
        fpu_op = FpuMul;
        fpu_a = reg_q[RegAlpha];
        fpu_b = reg_q[RegSigma];
        fpu_dst = RegRankLimit;
      end
      default: ;
    endcase
  end

  // operands are registered ahead of the multiplier to keep the state decode
  // out of its cycle, and pending counts the operation from here
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fpu_valid_q <= 1'b0;
    end else begin
      fpu_valid_q <= fpu_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fpu_valid) begin
      fpu_op_q <= fpu_op;
      fpu_a_q <= fpu_a;
      fpu_b_q <= fpu_b;
      fpu_int_q <= fpu_int;
      fpu_int_signed_q <= fpu_int_signed;
      fpu_int_exp_q <= fpu_int_exp;
      fpu_dst_q <= fpu_dst;
    end
  end

  // scalar registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + PendWidth'(fpu_valid) - PendWidth'(fpu_out_valid);
    end
  end

  assign idle = pending_q == '0;

  always_ff @(posedge clk) begin
    if (fpu_out_valid) begin
      reg_q[fpu_out_dst] <= fpu_out;
    end
    if (state == StNorm && !repl && col == '0) begin
      reg_q[RegNorm] <= reg_q[RegNormPre];
    end
    if (state == StConvTest) begin
      reg_q[RegSum] <= FloatZero;
      for (int c = 0; c < VecCols; c++) begin
        reg_q[reg_of(RegLambdaOld, VecColWidth'(c))] <= reg_q[reg_of(RegLambda, VecColWidth'(c))];
      end
    end
  end

endmodule
