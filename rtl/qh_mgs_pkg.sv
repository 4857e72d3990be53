package qh_mgs_pkg;
  import qh_pkg::*;

  // a scalar float is mant * 2^(exp - 17), with mant[17] set unless the value is zero
  localparam int unsigned FloatMantWidth = 18;
  localparam int unsigned FloatExpWidth = 10;
  localparam int unsigned FloatIntWidth = 40;
  localparam int unsigned FloatWideWidth = 40;

  typedef struct packed {
    logic sign;
    logic signed [FloatExpWidth-1:0] exp;
    logic [FloatMantWidth-1:0] mant;
  } sfloat_t;

  typedef enum logic [2:0] {
    FpuI2f   = 3'd0,
    FpuMul   = 3'd1,
    FpuAdd   = 3'd2,
    FpuSub   = 3'd3,
    FpuRsqrt = 3'd4
  } fpu_op_e;

  // scalar registers of the sequencer
  localparam int unsigned RegWidth = 5;
  localparam int unsigned NumRegs = 1 << RegWidth;

  typedef enum logic [RegWidth-1:0] {
    RegLambda = 5'd0,
    RegNormPre = 5'd4,
    RegLambdaOld = 5'd8,
    RegDiff = 5'd12,
    RegTolerance = 5'd16,
    RegNorm = 5'd20,
    RegRoot = 5'd21,
    RegTrace = 5'd22,
    RegSum = 5'd23,
    RegNoiseSum = 5'd24,
    RegSigma = 5'd25,
    RegRankLimit = 5'd26,
    RegCollapse = 5'd27,
    RegTolFrac = 5'd28,
    RegAlpha = 5'd29,
    RegCollapseLimit = 5'd30,
    RegBasisLimit = 5'd31
  } reg_e;

  // solver parameter formats
  localparam int signed FractionExp = -16;
  localparam int signed AlphaExp = -8;

  // fixed products of the engine
  localparam int signed DotExp = 8;
  localparam int unsigned CoefShiftBase = 24;
  localparam int unsigned ScaleShiftBase = 4;
  localparam int unsigned WarmShift = 2;

  // basis column norm in dot units, from 32 elements of (2^14, 2^14)
  localparam int signed BasisNormExp = 26;
  localparam int unsigned BasisPart = 1 << 14;

  localparam sfloat_t FloatZero = '0;
  localparam sfloat_t FloatThreeHalves = '{sign: 1'b0, exp: 10'sd0, mant: 18'h30000};

  // 1/(32 - d) for d = 1 to 4, indexed by d - 1
  typedef sfloat_t [MaxRank-1:0] reciprocal_table_t;

  function automatic reciprocal_table_t noise_reciprocals();
    reciprocal_table_t table_value;
    for (int unsigned d = 1; d <= MaxRank; d++) begin
      table_value[d-1].sign = 1'b0;
      table_value[d-1].exp = -10'sd5;
      table_value[d-1].mant = FloatMantWidth'(((1 << (FloatMantWidth - 1 + 5)) + (NumInputs - d) / 2)
          / (NumInputs - d));
    end
    return table_value;
  endfunction

  localparam reciprocal_table_t NoiseReciprocal = noise_reciprocals();

  // order-preserving magnitude key
  function automatic logic [FloatExpWidth+FloatMantWidth:0] magnitude_key(
      logic signed [FloatExpWidth-1:0] exp, logic [FloatMantWidth-1:0] mant);
    return {mant != '0, ~exp[FloatExpWidth-1], exp[FloatExpWidth-2:0], mant};
  endfunction

  // a float in units of T as binary32 in units of R = T * 2^exponent
  localparam int unsigned Binary32SumWidth = FloatExpWidth + 2;

  function automatic logic signed [Binary32SumWidth-1:0] binary32_biased_exp(
      logic signed [FloatExpWidth-1:0] exp, logic [ExpWidth-1:0] exponent);
    return Binary32SumWidth'(exp) + Binary32SumWidth'(signed'({1'b0, exponent})) +
        Binary32SumWidth'(Binary32Bias);
  endfunction

  function automatic binary32_t to_binary32(sfloat_t value, logic [ExpWidth-1:0] exponent);
    binary32_t result;
    result = '0;
    if (value.mant != '0) begin
      result.sign = value.sign;
      result.exp  = Binary32ExpWidth'(binary32_biased_exp(value.exp, exponent));
      result.frac = {value.mant[FloatMantWidth-2:0], (Binary32FracWidth - FloatMantWidth + 1)'(0)};
    end
    return result;
  endfunction

  // column register index
  function automatic logic [RegWidth-1:0] reg_of(reg_e base, logic [VecColWidth-1:0] c);
    return base + RegWidth'(c);
  endfunction

  // sequencer states and counters
  localparam int unsigned GroupCount = NumInputs / 4;
  localparam int unsigned GroupWidth = $clog2(GroupCount);
  localparam int unsigned SubWidth = 4;

  typedef enum logic [5:0] {
    StIdle,
    StSetup,
    StSetupWait,
    StSetupLimit,
    StSetupDone,
    StWarm,
    StWarmData,
    StWarmLoad,
    StIter,
    StRepl,
    StReplLoad,
    StReplProj,
    StProjWait,
    StProjCoef,
    StProjAxpy,
    StNorm,
    StNormWait,
    StNormLimit,
    StNormConv,
    StTest,
    StRsqrt,
    StRsqrtWait,
    StScale,
    StReplZero,
    StMgsDot,
    StMgsNext,
    StMatvec,
    StMatvecWait,
    StRay,
    StRayNorm,
    StRayWait,
    StRayConv,
    StConv,
    StConvTest,
    StSum,
    StNoise,
    StSigma,
    StLimit,
    StRank,
    StStore,
    StStoreWait,
    StStoreWrite,
    StZero,
    StDone
  } mgs_state_e;

  function automatic logic [VecColWidth-1:0] lowest(logic [VecCols-1:0] mask);
    logic [VecColWidth-1:0] index;
    index = '0;
    for (int c = VecCols - 1; c >= 0; c--) begin
      if (mask[c]) begin
        index = VecColWidth'(c);
      end
    end
    return index;
  endfunction

endpackage
