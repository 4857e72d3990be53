module qh_mgs_ctrl
  import qh_pkg::*;
  import qh_mgs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // solve start, parameters already decoded
    input logic                      start,
    input logic                      matrix_zero,
    input logic  [    VecColWidth:0] columns,
    input logic  [              7:0] max_iter,
    input logic  [             15:0] tolerance,
    input logic  [             15:0] collapse,
    input logic  [             15:0] alpha,
    input logic  [     ExpWidth-1:0] exponent,
    input logic  [FloatIntWidth-1:0] trace,
    input slot_t                     slot,

    // vector engine
    output logic     vec_req,
    output vec_cmd_t vec_cmd,
    input  logic     vec_gnt,
    input  logic     vec_rsp_valid,
    input  vec_rsp_t vec_rsp,

    // warm-start store
    output logic                       store_en,
    output logic                       store_we,
    output logic [QstoreAddrWidth-1:0] store_addr,
    output logic [QstoreWordWidth-1:0] store_wdata,
    input  logic [QstoreWordWidth-1:0] store_rdata,
    input  logic [        VecCols-1:0] warm_valid,
    input  logic                       gen_ok,
    input  logic                       slot_remap,
    output logic                       valid_wr,
    output logic [        VecCols-1:0] valid_data,

    // solve result
    output logic                  done,
    output logic    [VecCols-1:0] rank_mask,
    output rank_t                 rank,
    output logic    [        7:0] iterations,
    output logic    [VecCols-1:0] kept,
    output sfloat_t [VecCols-1:0] lambda,
    output sfloat_t               sigma
);

  mgs_state_e state_q;
  logic repl_q;
  logic [VecColWidth-1:0] last_col_q;
  logic [VecCols-1:0] col_mask_q;
  logic [7:0] max_iter_q;
  logic [7:0] iter_q;
  logic zero_q;
  slot_t slot_q;
  logic store_ok_q;
  logic [VecCols-1:0] dropped_q;
  logic [VecCols-1:0] fresh_q;
  logic [VecCols-1:0] kept_q;
  logic [VecCols-1:0] sources_q;
  logic [VecCols-1:0] rank_mask_q;
  logic [VecColWidth-1:0] col_q;
  logic [VecColWidth-1:0] source_q;
  logic [GroupWidth-1:0] group_q;
  logic [SubWidth-1:0] sub_q;

  logic [VecCols-1:0] later_mask;
  logic [VecCols-1:0] above_mask;
  logic [VecCols-1:0] repl_left;
  logic [VecCols-1:0] store_left;
  logic last_iter;
  logic last_group;
  logic scalar_idle;
  logic collapsed;
  logic converged;
  logic [VecCols-1:0] rank_now;
  logic [FloatMantWidth-1:0] root_mant;
  logic signed [FloatExpWidth-1:0] root_exp;
  logic coef_valid;
  sfloat_t sigma_reg;

  qh_mgs_scalar u_scalar (
      .clk          (clk),
      .rst_n        (rst_n),
      .state        (state_q),
      .start        (start),
      .sub          (sub_q),
      .col          (col_q),
      .last_col     (last_col_q),
      .repl         (repl_q),
      .kept         (kept_q),
      .fresh        (fresh_q),
      .tolerance    (tolerance),
      .collapse     (collapse),
      .alpha        (alpha),
      .exponent     (exponent),
      .trace        (trace),
      .vec_rsp_valid(vec_rsp_valid),
      .vec_rsp      (vec_rsp),
      .idle         (scalar_idle),
      .collapsed    (collapsed),
      .converged    (converged),
      .rank_now     (rank_now),
      .root_mant    (root_mant),
      .root_exp     (root_exp),
      .result_lambda(lambda),
      .result_sigma (sigma_reg)
  );

  qh_mgs_cmd u_cmd (
      .clk          (clk),
      .rst_n        (rst_n),
      .state        (state_q),
      .col          (col_q),
      .source       (source_q),
      .group        (group_q),
      .repl         (repl_q),
      .sources      (sources_q),
      .col_mask     (col_mask_q),
      .later_mask   (later_mask),
      .store_left   (store_left),
      .root_mant    (root_mant),
      .root_exp     (root_exp),
      .vec_req      (vec_req),
      .vec_cmd      (vec_cmd),
      .vec_rsp_valid(vec_rsp_valid),
      .vec_rsp      (vec_rsp),
      .coef_valid   (coef_valid),
      .store_rdata  (store_rdata),
      .store_wdata  (store_wdata)
  );

  // column masks
  always_comb begin
    later_mask = '0;
    above_mask = '0;
    for (int c = 0; c < VecCols; c++) begin
      later_mask[c] = col_mask_q[c] && VecColWidth'(c) > col_q;
      above_mask[c] = col_mask_q[c] && VecColWidth'(c) >= col_q;
    end
  end

  assign repl_left  = dropped_q & above_mask;
  assign store_left = kept_q & above_mask;
  assign last_group = group_q == GroupWidth'(GroupCount - 1);
  assign last_iter  = iter_q >= max_iter_q;

  // warm-start store access
  always_comb begin
    store_en   = 1'b0;
    store_we   = 1'b0;
    store_addr = {slot_q, col_q, group_q};
    if (state_q == StWarm && above_mask != '0 && warm_valid[col_q]) begin
      store_en = 1'b1;
    end
    if (state_q == StStoreWrite) begin
      store_en = 1'b1;
      store_we = store_ok_q && !slot_remap;
    end
  end

  // the generation compare is registered to keep it off the Q-store enable, and stays low for the
  // rest of the solve once it fails. The slot's remap bit blocks the write in the cycle it lags by.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_ok_q <= 1'b0;
    end else if (state_q == StIdle) begin
      store_ok_q <= gen_ok;
    end else if (!gen_ok) begin
      store_ok_q <= 1'b0;
    end
  end

  // solve sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= StIdle;
      repl_q <= 1'b0;
      last_col_q <= '0;
      col_mask_q <= '0;
      max_iter_q <= '0;
      iter_q <= '0;
      dropped_q <= '0;
      fresh_q <= '0;
      kept_q <= '0;
      sources_q <= '0;
      rank_mask_q <= '0;
      col_q <= '0;
      source_q <= '0;
      group_q <= '0;
      sub_q <= '0;
      zero_q <= 1'b0;
    end else begin
      case (state_q)
        StIdle: begin
          if (start) begin
            state_q <= StSetup;
            last_col_q <= columns == '0 ? '0 : columns > (VecColWidth + 1)'(VecCols) ?
                VecColWidth'(VecCols - 1) : VecColWidth'(columns - 1'b1);
            col_mask_q <= columns == '0 ? VecCols'(1) : columns > (VecColWidth + 1)'(VecCols) ?
                '1 : VecCols'((1 << columns) - 1);
            max_iter_q <= max_iter == '0 ? 8'd1 : max_iter;
            iter_q <= '0;
            zero_q <= matrix_zero;
            dropped_q <= '1;
            fresh_q <= '1;
            kept_q <= '0;
            rank_mask_q <= '0;
            sub_q <= '0;
          end
        end

        // parameters as floats
        StSetup: begin
          sub_q <= sub_q + 1'b1;
          if (sub_q == SubWidth'(3)) begin
            state_q <= StSetupWait;
          end
        end
        StSetupWait: begin
          if (scalar_idle) begin
            state_q <= StSetupLimit;
          end
        end
        StSetupLimit: state_q <= StSetupDone;
        StSetupDone: begin
          if (scalar_idle) begin
            state_q <= zero_q ? StZero : StWarm;
            col_q   <= '0;
            group_q <= '0;
          end
        end

        // warm start words
        StWarm: begin
          if (above_mask == '0) begin
            state_q <= StIter;
          end else if (warm_valid[col_q]) begin
            dropped_q[col_q] <= 1'b0;
            state_q <= StWarmData;
          end else begin
            // a remap can clear the bit in mid-column, and a part-loaded column must start as dropped
            dropped_q[col_q] <= 1'b1;
            group_q <= '0;
            col_q <= col_q + 1'b1;
            if (col_q == last_col_q) begin
              state_q <= StIter;
            end
          end
        end
        StWarmData: state_q <= StWarmLoad;
        StWarmLoad: begin
          if (vec_gnt) begin
            group_q <= group_q + 1'b1;
            state_q <= StWarm;
            if (last_group) begin
              col_q <= col_q + 1'b1;
              if (col_q == last_col_q) begin
                state_q <= StIter;
              end
            end
          end
        end

        // replace dropped columns, then R V
        StIter: begin
          iter_q  <= iter_q + 1'b1;
          col_q   <= '0;
          repl_q  <= 1'b1;
          state_q <= StRepl;
        end
        StRepl: begin
          group_q <= '0;
          if (repl_left == '0) begin
            repl_q  <= 1'b0;
            state_q <= StMatvec;
          end else begin
            col_q <= lowest(repl_left);
            sources_q <= ~dropped_q & col_mask_q & ~(VecCols'(1) << lowest(repl_left));
            state_q <= StReplLoad;
          end
        end
        StReplLoad: begin
          if (vec_gnt) begin
            group_q <= group_q + 1'b1;
            if (last_group) begin
              state_q <= StReplProj;
            end
          end
        end
        StReplProj: begin
          if (sources_q == '0) begin
            state_q <= StNorm;
          end else if (vec_gnt) begin
            source_q <= lowest(sources_q);
            sources_q[lowest(sources_q)] <= 1'b0;
            state_q <= StProjWait;
          end
        end
        StReplZero: begin
          if (vec_gnt) begin
            group_q <= group_q + 1'b1;
            if (last_group) begin
              col_q   <= col_q + 1'b1;
              state_q <= col_q == last_col_q ? StMatvec : StRepl;
              repl_q  <= col_q != last_col_q;
            end
          end
        end

        // column projections
        StProjWait: begin
          if (vec_rsp_valid) begin
            state_q <= StProjCoef;
          end
        end
        StProjCoef: begin
          if (coef_valid) begin
            state_q <= StProjAxpy;
          end
        end
        StProjAxpy: begin
          if (vec_gnt) begin
            state_q <= repl_q ? StReplProj : StMgsNext;
          end
        end

        // normalize each column
        StNorm: begin
          if (!repl_q && col_q == '0) begin
            state_q <= StNormLimit;
          end else if (vec_gnt) begin
            state_q <= StNormWait;
          end
        end
        StNormWait: begin
          if (vec_rsp_valid) begin
            state_q <= StNormLimit;
          end
        end
        StNormLimit: state_q <= StNormConv;
        StNormConv: begin
          if (scalar_idle) begin
            state_q <= StTest;
          end
        end
        StTest: begin
          if (collapsed) begin
            if (repl_q) begin
              group_q <= '0;
              state_q <= StReplZero;
            end else begin
              dropped_q[col_q] <= 1'b1;
              kept_q[col_q] <= 1'b0;
              state_q <= StMgsNext;
            end
          end else begin
            state_q <= StRsqrt;
          end
        end
        StRsqrt: state_q <= StRsqrtWait;
        StRsqrtWait: begin
          if (scalar_idle) begin
            state_q <= StScale;
          end
        end
        StScale: begin
          if (vec_gnt) begin
            if (repl_q) begin
              dropped_q[col_q] <= 1'b0;
              fresh_q[col_q] <= 1'b1;
              col_q <= col_q + 1'b1;
              if (col_q == last_col_q) begin
                repl_q  <= 1'b0;
                state_q <= StMatvec;
              end else begin
                state_q <= StRepl;
              end
            end else begin
              kept_q[col_q] <= 1'b1;
              dropped_q[col_q] <= 1'b0;
              state_q <= later_mask != '0 ? StMgsDot : StMgsNext;
            end
          end
        end
        StMgsDot: begin
          if (vec_gnt) begin
            state_q <= StProjWait;
          end
        end
        StMgsNext: begin
          if (col_q == last_col_q) begin
            sub_q   <= '0;
            state_q <= StConv;
          end else begin
            col_q   <= col_q + 1'b1;
            state_q <= StNorm;
          end
        end

        // matvec and rayleigh quotients
        StMatvec: begin
          if (vec_gnt) begin
            state_q <= StMatvecWait;
          end
        end
        StMatvecWait: begin
          if (vec_rsp_valid) begin
            state_q <= StRay;
          end
        end
        StRay: begin
          if (vec_gnt) begin
            state_q <= StRayNorm;
          end
        end
        StRayNorm: begin
          if (vec_gnt) begin
            sub_q   <= '0;
            state_q <= StRayWait;
          end
        end
        StRayWait: begin
          if (vec_rsp_valid) begin
            sub_q <= sub_q + 1'b1;
            if (sub_q != '0) begin
              sub_q   <= '0;
              state_q <= StRayConv;
            end
          end
        end
        StRayConv: begin
          if (sub_q < SubWidth'(2 * VecCols)) begin
            sub_q <= sub_q + 1'b1;
          end else if (scalar_idle) begin
            col_q   <= '0;
            kept_q  <= '0;
            state_q <= StNorm;
          end
        end

        // convergence test
        StConv: begin
          if (sub_q < SubWidth'(2 * VecCols)) begin
            sub_q <= sub_q + 1'b1;
          end else if (scalar_idle) begin
            state_q <= StConvTest;
          end
        end
        StConvTest: begin
          fresh_q <= ~kept_q;
          if (converged || last_iter) begin
            sub_q   <= '0;
            state_q <= StSum;
          end else begin
            state_q <= StIter;
          end
        end

        // noise estimate and rank
        StSum: begin
          if (scalar_idle) begin
            if (sub_q < SubWidth'(VecCols)) begin
              sub_q <= sub_q + 1'b1;
            end else begin
              state_q <= StNoise;
            end
          end
        end
        StNoise: state_q <= StSigma;
        StSigma: begin
          if (scalar_idle) begin
            state_q <= StLimit;
          end
        end
        StLimit: begin
          if (scalar_idle) begin
            state_q <= StRank;
          end
        end
        StRank: begin
          if (scalar_idle) begin
            rank_mask_q <= rank_now;
            col_q <= '0;
            group_q <= '0;
            state_q <= gen_ok ? StStore : StDone;
          end
        end

        // store warm start
        StStore: begin
          if (store_left == '0) begin
            state_q <= StDone;
          end else if (vec_gnt) begin
            col_q   <= lowest(store_left);
            state_q <= StStoreWait;
          end
        end
        StStoreWait: begin
          if (vec_rsp_valid) begin
            state_q <= StStoreWrite;
          end
        end
        StStoreWrite: begin
          group_q <= group_q + 1'b1;
          state_q <= StStore;
          if (last_group) begin
            col_q <= col_q + 1'b1;
            if (col_q == last_col_q) begin
              state_q <= StDone;
            end
          end
        end

        StZero:  state_q <= StDone;
        StDone:  state_q <= StIdle;
        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == StIdle && start) begin
      slot_q <= slot;
    end
  end

  // warm-start valid write
  always_comb begin
    valid_wr   = 1'b0;
    valid_data = '0;
    if (state_q == StZero) begin
      valid_wr = 1'b1;
    end
    // store_ok_q as well, since 256 remaps during the solve bring the generation back
    if (state_q == StDone && store_ok_q && gen_ok && !zero_q) begin
      valid_wr   = 1'b1;
      valid_data = kept_q;
    end
  end

  assign done = state_q == StDone;
  assign rank_mask = rank_mask_q;
  assign iterations = iter_q;
  assign kept = kept_q;

  // a zero matrix skips the noise estimate, so its register still holds an older solve
  assign sigma = zero_q ? FloatZero : sigma_reg;

  always_comb begin
    rank = '0;
    for (int c = 0; c < VecCols; c++) begin
      rank = rank + rank_t'(rank_mask_q[c]);
    end
  end

endmodule
