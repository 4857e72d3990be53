module qh_mvu_datapath
  import qh_pkg::*;
  import qh_mvu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // micro-op from the sequencer
    input lane_ctl_t [NumLanes-1:0] seq_ctl,
    input uop_meta_t                seq_meta,
    input src_a_e                   src_a,
    input src_b_e                   src_b,
    input src_c_e                   src_c,
    input mant_t                    scalar,
    input mant_t     [NumLanes-1:0] data,

    // operand sources
    input tri_entry_t [NumLanes-1:0] entry,
    input mant_t      [NumLanes-1:0] v_data,
    input mant_t      [NumLanes-1:0] z_data,

    // lane operands
    output lane_ctl_t [NumLanes-1:0] lane_ctl,
    output mant_t     [NumLanes-1:0] operand_a,
    output mant_t     [NumLanes-1:0] operand_b,
    input  vec_acc_t  [NumLanes-1:0] lane_result,
    input  logic      [NumLanes-1:0] lane_busy,

    // axpy and scale results
    output logic                    pair_en,
    output logic                    pair_to_z,
    output logic  [VecColWidth-1:0] pair_col,
    output logic  [  PairWidth-1:0] pair_index,
    output mant_t [   NumLanes-1:0] pair_data,
    input  logic                    load_to_z,
    output logic                    load_blocked,

    // matvec elements to the normalization
    output logic                        norm_in_valid,
    output logic     [ VecColWidth-1:0] norm_in_col,
    output logic     [VecElemWidth-1:0] norm_in_row,
    output vec_acc_t                    norm_in_value,

    // pipeline state
    output col_mask_t pend_v,
    output col_mask_t pend_z,
    input  logic      norm_busy,
    input  logic      tri_busy,
    output logic      inflight,

    // answers, mgs on port 0
    input  logic                                  read_step,
    input  logic                                  read_half,
    input  logic                                  read_done,
    input  logic                                  matvec_done,
    input  logic                                  seq_port,
    input  logic     [ VecCols-1:0][MagWidth-1:0] column_mag,
    output logic     [NumLanes-1:0]               rsp_valid,
    output vec_rsp_t                              rsp
);

  localparam logic signed [VecExpWidth-1:0] MatvecExpOffset =
      VecExpWidth'(ColumnTop + VecFracBits - MatvecShift);

  typedef logic signed [VecAccWidth-1:0] acc_part_t;
  typedef logic signed [MantWidth-1:0] part_t;

  function automatic part_t saturate(acc_part_t value);
    localparam acc_part_t Max = (1 <<< (MantWidth - 1)) - 1;
    localparam acc_part_t Min = -(1 <<< (MantWidth - 1));
    if (value > Max) begin
      return part_t'(Max);
    end
    if (value < Min) begin
      return part_t'(Min);
    end
    return value[MantWidth-1:0];
  endfunction

  function automatic col_mask_t written(logic valid, vec_op_e op, logic [VecColWidth-1:0] col,
                                        vec_op_e writer);
    return valid && op == writer ? col_mask_t'(1) << col : '0;
  endfunction

  function automatic vec_acc_t widen(mant_t value);
    vec_acc_t result;
    result.re = acc_part_t'(value.re);
    result.im = acc_part_t'(value.im);
    return result;
  endfunction

  mant_t [NumLanes-1:0] operand_c;
  uop_meta_t [MetaStages:1] meta_q;
  mant_t [NumLanes-1:0][LaneLatency-1:1] carry_q;
  vec_acc_t [NumLanes-1:0] minuend_q;
  logic lane_sum_q;
  logic difference_q;
  vec_acc_t lane_sum;
  vec_acc_t [NumLanes-1:0] difference;
  vec_acc_t [NumLanes-1:0] result;
  vec_acc_t [NumLanes-1:0] result_q;
  col_mask_t pend_v_next;
  col_mask_t pend_z_next;
  vec_rsp_t rsp_q;
  logic [NumLanes-1:0] rsp_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // last is folded into valid at the result stage
  uop_meta_t last_meta;
  // verilator lint_on UNUSEDSIGNAL

  // operand select
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_ctl[lane] = seq_ctl[lane];
      case (src_a)
        SrcAEntry: begin
          operand_a[lane] = entry[lane].value;
          lane_ctl[lane].conj = entry[lane].conj;
        end
        SrcAV:   operand_a[lane] = v_data[lane];
        SrcAZ:   operand_a[lane] = z_data[lane];
        default: operand_a[lane] = scalar;
      endcase
      case (src_b)
        SrcBV: operand_b[lane] = v_data[lane];
        SrcBZ: operand_b[lane] = z_data[lane];
        SrcBData: operand_b[lane] = data[lane];
        default: begin
          operand_b[lane].re = scalar.re;
          operand_b[lane].im = '0;
        end
      endcase
      case (src_c)
        SrcCZ: operand_c[lane] = z_data[lane];
        SrcCData: operand_c[lane] = data[lane];
        default: operand_c[lane] = '0;
      endcase
    end
  end

  // tags and third operand
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meta_q <= '0;
    end else begin
      meta_q[1] <= seq_meta;
      for (int s = 2; s < MetaStages; s++) begin
        meta_q[s] <= meta_q[s-1];
      end
      meta_q[MetaStages] <= meta_q[MetaStages-1];
      meta_q[MetaStages].valid <= meta_q[MetaStages-1].valid && meta_q[MetaStages-1].last;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      carry_q[lane][1] <= operand_c[lane];
      for (int s = 2; s < LaneLatency; s++) begin
        carry_q[lane][s] <= carry_q[lane][s-1];
      end
    end
  end

  // the result stage's operation and minuend are chosen a cycle ahead
  always_ff @(posedge clk) begin
    lane_sum_q   <= meta_q[LaneLatency-1].op inside {VecMatvec, VecDot};
    difference_q <= meta_q[LaneLatency-1].op inside {VecAxpy, VecXmq};
    for (int lane = 0; lane < NumLanes; lane++) begin
      minuend_q[lane] <= widen(carry_q[lane][LaneLatency-1]);
      if (meta_q[LaneLatency-1].op == VecXmq) begin
        minuend_q[lane].re <= widen(carry_q[lane][LaneLatency-1]).re <<< XmqDataShift;
        minuend_q[lane].im <= widen(carry_q[lane][LaneLatency-1]).im <<< XmqDataShift;
      end
    end
  end

  // the result select is an and-or so that yosys cannot share the adders behind
  // one operand multiplexer, which would put the operation decode in front of the
  // carry chain
  assign lane_sum.re = lane_result[0].re + lane_result[1].re;
  assign lane_sum.im = lane_result[0].im + lane_result[1].im;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      difference[lane].re = minuend_q[lane].re - lane_result[lane].re;
      difference[lane].im = minuend_q[lane].im - lane_result[lane].im;
      result[lane] = (difference[lane] & {$bits(vec_acc_t) {difference_q}}) |
          (lane_result[lane] & {$bits(vec_acc_t) {!difference_q && !(lane == 0 && lane_sum_q)}});
    end
    result[0] = result[0] | (lane_sum & {$bits(vec_acc_t) {lane_sum_q}});
  end

  always_ff @(posedge clk) begin
    result_q <= result;
  end

  assign last_meta = meta_q[MetaStages];

  // write back
  assign pair_en = last_meta.valid && (last_meta.op == VecAxpy || last_meta.op == VecScale);
  assign pair_to_z = last_meta.op == VecAxpy;
  assign pair_col = last_meta.col;
  assign pair_index = last_meta.elem[VecElemWidth-1:1];
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_pair
    assign pair_data[lane].re = saturate(result_q[lane].re);
    assign pair_data[lane].im = saturate(result_q[lane].im);
  end

  assign load_blocked  = pair_en && pair_to_z == load_to_z;

  assign norm_in_valid = last_meta.valid && last_meta.op == VecMatvec;
  assign norm_in_col   = last_meta.col;
  assign norm_in_row   = last_meta.elem;
  assign norm_in_value = result_q[0];

  // pending writes are registered from the micro-ops entering and moving down the
  // pipeline, which gives the same bits as a decode of the present stages but keeps
  // that decode out of the grant path
  always_comb begin
    pend_v_next = written(seq_meta.valid, seq_meta.op, seq_meta.col, VecScale);
    pend_z_next = written(seq_meta.valid, seq_meta.op, seq_meta.col, VecAxpy);
    for (int s = 1; s < MetaStages; s++) begin
      pend_v_next |= written(meta_q[s].valid, meta_q[s].op, meta_q[s].col, VecScale);
      pend_z_next |= written(meta_q[s].valid, meta_q[s].op, meta_q[s].col, VecAxpy);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_v <= '0;
      pend_z <= '0;
    end else begin
      pend_v <= pend_v_next;
      pend_z <= pend_z_next;
    end
  end

  // work in flight
  always_comb begin
    inflight = norm_busy || tri_busy || |lane_busy;
    for (int s = 1; s <= MetaStages; s++) begin
      inflight = inflight || meta_q[s].valid;
    end
  end

  // engine responses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= '0;
    end else begin
      rsp_valid_q <= '0;
      if (last_meta.valid && last_meta.final_op && (last_meta.op == VecDot || last_meta.op == VecXmq)) begin
        rsp_valid_q[last_meta.port] <= 1'b1;
      end
      if (read_done || matvec_done) begin
        rsp_valid_q[seq_port] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (last_meta.valid && last_meta.op == VecDot) begin
      rsp_q.value[last_meta.tag] <= result_q[0];
    end
    if (last_meta.valid && last_meta.op == VecXmq) begin
      rsp_q.value[{last_meta.tag, 1'b0}] <= result_q[0];
      rsp_q.value[{last_meta.tag, 1'b1}] <= result_q[1];
    end
    if (read_step) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        rsp_q.value[{1'b0, read_half, 1'(lane)}] <= widen(v_data[lane]);
      end
      for (int k = GroupLen; k < VecDataLen; k++) begin
        rsp_q.value[k] <= '0;
      end
    end
    if (matvec_done) begin
      for (int c = 0; c < VecCols; c++) begin
        rsp_q.exponent[c] <= VecExpWidth'(column_mag[c]) - MatvecExpOffset;
        rsp_q.zero[c] <= column_mag[c] == '0;
      end
    end
  end

  assign rsp_valid = rsp_valid_q & {NumLanes{rst_n}};
  assign rsp = rsp_q;

endmodule
