module qh_mgs_cmd
  import qh_pkg::*;
  import qh_mgs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // sequencer state
    input mgs_state_e                       state,
    input logic        [   VecColWidth-1:0] col,
    input logic        [   VecColWidth-1:0] source,
    input logic        [    GroupWidth-1:0] group,
    input logic                             repl,
    input logic        [       VecCols-1:0] sources,
    input logic        [       VecCols-1:0] col_mask,
    input logic        [       VecCols-1:0] later_mask,
    input logic        [       VecCols-1:0] store_left,
    input logic        [FloatMantWidth-1:0] root_mant,
    input logic signed [ FloatExpWidth-1:0] root_exp,

    // vector engine
    output logic     vec_req,
    output vec_cmd_t vec_cmd,
    input  logic     vec_rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // only the values are used
    input  vec_rsp_t vec_rsp,
    // verilator lint_on UNUSEDSIGNAL
    output logic     coef_valid,

    // warm-start store words
    input  logic [QstoreWordWidth-1:0] store_rdata,
    output logic [QstoreWordWidth-1:0] store_wdata
);

  // start columns of (+-2^14, +-2^14), the signs of element i from bit i of the words
  localparam logic [VecCols-1:0][NumInputs-1:0] BasisRe = {
    32'h165667B1, 32'hC2B2AE35, 32'h7F4A7C15, 32'h9E3779B9
  };
  localparam logic [VecCols-1:0][NumInputs-1:0] BasisIm = {
    32'hFD7046C5, 32'hD3A2646C, 32'h85EBCA77, 32'h27D4EB2F
  };

  typedef logic signed [MantWidth-1:0] part_t;
  typedef logic signed [WarmWidth-1:0] warm_part_t;

  function automatic part_t from_warm(logic [WarmWidth-1:0] value);
    return part_t'(warm_part_t'(value)) <<< WarmShift;
  endfunction

  // an 18-bit value can only carry past the top, at its two largest values
  function automatic warm_part_t to_warm(logic signed [VecAccWidth-1:0] value);
    if (value >= VecAccWidth'(((1 << (WarmWidth - 1)) << WarmShift) - (1 << (WarmShift - 1)))) begin
      return warm_part_t'((1 << (WarmWidth - 1)) - 1);
    end
    return warm_part_t'((value + VecAccWidth'(1 << (WarmShift - 1))) >>> WarmShift);
  endfunction

  logic coef_in_valid;
  mant_t [VecCols-1:0] coef;
  logic [VecCols-1:0][VecShiftWidth-1:0] coef_shift;
  mant_t [VecCols-1:0] coef_q;
  logic [VecCols-1:0][VecShiftWidth-1:0] coef_shift_q;
  logic [QstoreWordWidth-1:0] word_q;

  // projection coefficients
  assign coef_in_valid = state == StProjWait && vec_rsp_valid;

  qh_mgs_coef u_coef (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (coef_in_valid),
      .in_value (vec_rsp.value[VecCols-1:0]),
      .out_valid(coef_valid),
      .out_coef (coef),
      .out_shift(coef_shift)
  );

  always_ff @(posedge clk) begin
    if (state == StProjCoef && coef_valid) begin
      coef_q <= coef;
      coef_shift_q <= coef_shift;
    end
    if (state == StWarmData) begin
      word_q <= store_rdata;
    end
    if (state == StStoreWait && vec_rsp_valid) begin
      for (int e = 0; e < 4; e++) begin
        word_q[e*32+:WarmWidth] <= to_warm(vec_rsp.value[e].re);
        word_q[e*32+WarmWidth+:WarmWidth] <= to_warm(vec_rsp.value[e].im);
      end
    end
  end

  assign store_wdata = word_q;

  // vector commands
  always_comb begin
    vec_req = 1'b0;
    vec_cmd = '0;
    case (state)
      StWarmLoad: begin
        vec_req = 1'b1;
        vec_cmd.op = VecLoad;
        vec_cmd.x_col[0] = col;
        vec_cmd.chunk = VecChunkWidth'(group);
        for (int e = 0; e < 4; e++) begin
          vec_cmd.data[e].re = from_warm(word_q[e*32+:WarmWidth]);
          vec_cmd.data[e].im = from_warm(word_q[e*32+WarmWidth+:WarmWidth]);
        end
      end
      StReplLoad, StReplZero: begin
        vec_req = 1'b1;
        vec_cmd.op = VecLoad;
        vec_cmd.to_z = state == StReplLoad;
        vec_cmd.x_col[0] = col;
        vec_cmd.chunk = VecChunkWidth'(group);
        for (int e = 0; e < 4; e++) begin
          if (state == StReplLoad) begin
            vec_cmd.data[e].re = BasisRe[col][{group, 2'(e)}] ? -part_t'(BasisPart) : part_t'(BasisPart);
            vec_cmd.data[e].im = BasisIm[col][{group, 2'(e)}] ? -part_t'(BasisPart) : part_t'(BasisPart);
          end
        end
      end
      StReplProj: begin
        vec_req = sources != '0;
        vec_cmd.op = VecDot;
        vec_cmd.mask = VecCols'(1) << col;
        vec_cmd.x_col[col] = lowest(sources);
        vec_cmd.y_col[col] = col;
      end
      StMgsDot: begin
        vec_req = 1'b1;
        vec_cmd.op = VecDot;
        vec_cmd.mask = later_mask;
        for (int c = 0; c < VecCols; c++) begin
          vec_cmd.x_col[c] = col;
          vec_cmd.y_col[c] = VecColWidth'(c);
        end
      end
      StProjAxpy: begin
        vec_req = 1'b1;
        vec_cmd.op = VecAxpy;
        vec_cmd.scalar = coef_q;
        vec_cmd.shift = coef_shift_q;
        if (repl) begin
          vec_cmd.mask = VecCols'(1) << col;
          vec_cmd.x_col[col] = source;
          vec_cmd.y_col[col] = col;
        end else begin
          vec_cmd.mask = later_mask;
          for (int c = 0; c < VecCols; c++) begin
            vec_cmd.x_col[c] = col;
            vec_cmd.y_col[c] = VecColWidth'(c);
          end
        end
      end
      StNorm: begin
        vec_req = repl || col != '0;
        vec_cmd.op = VecDot;
        vec_cmd.mask = VecCols'(1) << col;
        vec_cmd.x_in_z = VecCols'(1) << col;
        vec_cmd.x_col[col] = col;
        vec_cmd.y_col[col] = col;
      end
      StScale: begin
        vec_req = 1'b1;
        vec_cmd.op = VecScale;
        vec_cmd.x_col[0] = col;
        vec_cmd.scalar[0].re = part_t'(root_mant >> 1);
        vec_cmd.shift[0] = VecShiftWidth'(FloatExpWidth'(ScaleShiftBase) - root_exp);
      end
      StMatvec: begin
        vec_req = 1'b1;
        vec_cmd.op = VecMatvec;
        vec_cmd.mask = col_mask;
      end
      StRay, StRayNorm: begin
        vec_req = 1'b1;
        vec_cmd.op = VecDot;
        vec_cmd.mask = col_mask;
        vec_cmd.x_in_z = state == StRayNorm ? col_mask : '0;
        for (int c = 0; c < VecCols; c++) begin
          vec_cmd.x_col[c] = VecColWidth'(c);
          vec_cmd.y_col[c] = VecColWidth'(c);
        end
      end
      StStore: begin
        vec_req = store_left != '0;
        vec_cmd.op = VecRead;
        vec_cmd.x_col[0] = lowest(store_left);
        vec_cmd.chunk = VecChunkWidth'(group);
      end
      default: ;
    endcase
  end

endmodule
