module qh_mvu
  import qh_pkg::*;
  import qh_mvu_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          qh_tri_if.mvu    triangle,
          qh_vec_if.engine mgs_op,
          qh_vec_if.engine proj_op
);

  localparam int unsigned PortMgs = 0;
  localparam int unsigned PortProj = 1;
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

  // sequencer outputs
  logic [NumLanes-1:0] req;
  vec_cmd_t [NumLanes-1:0] cmd;
  logic [NumLanes-1:0] gnt;
  col_mask_t pend_v;
  col_mask_t pend_z;
  col_mask_t pend_v_next;
  col_mask_t pend_z_next;
  logic inflight;
  logic entries_ready;
  logic entry_pop;
  logic mv_start;
  col_mask_t mv_mask;
  lane_ctl_t [NumLanes-1:0] seq_ctl;
  uop_meta_t seq_meta;
  src_a_e src_a;
  src_b_e src_b;
  src_c_e src_c;
  logic [VecColWidth-1:0] v_col;
  logic [PairWidth-1:0] v_pair;
  logic [VecColWidth-1:0] z_col;
  logic [PairWidth-1:0] z_pair;
  mant_t scalar;
  mant_t [NumLanes-1:0] data;
  logic load_en;
  logic load_to_z;
  logic [VecColWidth-1:0] load_col;
  logic [VecChunkWidth-1:0] load_group;
  mant_t [GroupLen-1:0] load_data;
  logic renorm_en;
  logic renorm_busy;
  logic load_blocked;
  logic read_step;
  logic read_half;
  logic read_done;
  logic matvec_done;
  logic seq_port;
  logic tri_busy;

  // datapath
  tri_entry_t [NumLanes-1:0] entry;
  mant_t [NumLanes-1:0] v_data;
  mant_t [NumLanes-1:0] z_data;
  lane_ctl_t [NumLanes-1:0] lane_ctl;
  mant_t [NumLanes-1:0] operand_a;
  mant_t [NumLanes-1:0] operand_b;
  mant_t [NumLanes-1:0] operand_c;
  vec_acc_t [NumLanes-1:0] lane_result;
  logic [NumLanes-1:0] lane_busy;
  uop_meta_t [MetaStages:1] meta_q;
  mant_t [NumLanes-1:0][LaneLatency-1:1] carry_q;
  vec_acc_t [NumLanes-1:0] minuend_q;
  logic lane_sum_q;
  logic difference_q;
  vec_acc_t lane_sum;
  vec_acc_t [NumLanes-1:0] difference;
  vec_acc_t [NumLanes-1:0] result;
  vec_acc_t [NumLanes-1:0] result_q;
  mant_t [NumLanes-1:0] pair_data;
  logic pair_en;
  logic pair_to_z;
  logic norm_in_valid;
  logic norm_valid;
  logic [VecColWidth-1:0] norm_col;
  logic [VecElemWidth-1:0] norm_row;
  mant_t norm_mant;
  logic [ElemShiftWidth-1:0] norm_shift;
  logic [MagWidth-1:0] norm_mag;
  logic norm_busy;
  logic [VecCols-1:0][MagWidth-1:0] column_mag;
  // verilator lint_off UNUSEDSIGNAL
  // last is folded into valid at the result stage
  uop_meta_t last_meta;
  // verilator lint_on UNUSEDSIGNAL

  // responses
  vec_rsp_t rsp_q;
  logic [NumLanes-1:0] rsp_valid_q;

  assign req[PortMgs] = mgs_op.req;
  assign req[PortProj] = proj_op.req;
  assign cmd[PortMgs] = mgs_op.cmd;
  assign cmd[PortProj] = proj_op.cmd;
  assign mgs_op.gnt = gnt[PortMgs];
  assign proj_op.gnt = gnt[PortProj];

  qh_mvu_seq u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (req),
      .cmd          (cmd),
      .gnt          (gnt),
      .pend_v       (pend_v),
      .pend_z       (pend_z),
      .inflight     (inflight),
      .renorm_busy  (renorm_busy),
      .load_blocked (load_blocked),
      .entries_ready(entries_ready),
      .entry_pop    (entry_pop),
      .mv_start     (mv_start),
      .mv_mask      (mv_mask),
      .lane_ctl     (seq_ctl),
      .meta         (seq_meta),
      .src_a        (src_a),
      .src_b        (src_b),
      .src_c        (src_c),
      .v_col        (v_col),
      .v_pair       (v_pair),
      .z_col        (z_col),
      .z_pair       (z_pair),
      .scalar       (scalar),
      .data         (data),
      .load_en      (load_en),
      .load_to_z    (load_to_z),
      .load_col     (load_col),
      .load_group   (load_group),
      .load_data    (load_data),
      .renorm_en    (renorm_en),
      .read_step    (read_step),
      .read_half    (read_half),
      .read_done    (read_done),
      .matvec_done  (matvec_done),
      .port         (seq_port)
  );

  qh_mvu_tri u_tri (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mv_start),
      .pop    (entry_pop),
      .ready  (entries_ready),
      .entry  (entry),
      .rd_en  (triangle.rd_en),
      .rd_row (triangle.rd_row),
      .rd_data(triangle.rd_data),
      .busy   (tri_busy)
  );

  qh_mvu_file u_file (
      .clk        (clk),
      .rst_n      (rst_n),
      .v_col      (v_col),
      .v_pair     (v_pair),
      .v_data     (v_data),
      .z_col      (z_col),
      .z_pair     (z_pair),
      .z_data     (z_data),
      .load_en    (load_en),
      .load_to_z  (load_to_z),
      .load_col   (load_col),
      .load_group (load_group),
      .load_data  (load_data),
      .pair_en    (pair_en),
      .pair_to_z  (pair_to_z),
      .pair_col   (last_meta.col),
      .pair_index (last_meta.elem[VecElemWidth-1:1]),
      .pair_data  (pair_data),
      .mv_start   (mv_start),
      .mv_mask    (mv_mask),
      .norm_en    (norm_valid),
      .norm_col   (norm_col),
      .norm_row   (norm_row),
      .norm_mant  (norm_mant),
      .norm_shift (norm_shift),
      .norm_mag   (norm_mag),
      .renorm_en  (renorm_en),
      .renorm_busy(renorm_busy),
      .column_mag (column_mag)
  );

  // operands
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

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    qh_mvu_lane u_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_ctl    (lane_ctl[lane]),
        .in_a      (operand_a[lane]),
        .in_b      (operand_b[lane]),
        .out_result(lane_result[lane]),
        .busy      (lane_busy[lane])
    );
  end

  // micro-op tags and the third operand beside the lanes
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

  // Result stage: lane sum (matvec, dot), difference (axpy, xmq) or pass (scale). The and-or
  // select keeps yosys from sharing the adders behind one operand multiplexer, which would put
  // the operation decode in front of the carry chain.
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
  assign pair_en   = last_meta.valid && (last_meta.op == VecAxpy || last_meta.op == VecScale);
  assign pair_to_z = last_meta.op == VecAxpy;
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_pair
    assign pair_data[lane].re = saturate(result_q[lane].re);
    assign pair_data[lane].im = saturate(result_q[lane].im);
  end

  assign load_blocked  = pair_en && pair_to_z == load_to_z;

  assign norm_in_valid = last_meta.valid && last_meta.op == VecMatvec;

  qh_mvu_norm u_norm (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (norm_in_valid),
      .in_col   (last_meta.col),
      .in_row   (last_meta.elem),
      .in_value (result_q[0]),
      .out_valid(norm_valid),
      .out_col  (norm_col),
      .out_row  (norm_row),
      .out_mant (norm_mant),
      .out_shift(norm_shift),
      .out_mag  (norm_mag),
      .busy     (norm_busy)
  );

  // Pending writes are registered from the micro-ops entering and moving down the pipeline, which
  // equals a decode of the present stages but keeps that decode out of the grant path.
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

  // responses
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

  assign mgs_op.rsp_valid = rsp_valid_q[PortMgs] && rst_n;
  assign mgs_op.rsp = rsp_q;
  assign proj_op.rsp_valid = rsp_valid_q[PortProj] && rst_n;
  assign proj_op.rsp = rsp_q;

endmodule
