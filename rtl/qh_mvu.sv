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

  // sequencer signals
  logic [NumLanes-1:0] req;
  vec_cmd_t [NumLanes-1:0] cmd;
  logic [NumLanes-1:0] gnt;
  col_mask_t pend_v;
  col_mask_t pend_z;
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
  logic [VecColWidth-1:0] next_v_col;
  logic [PairWidth-1:0] next_v_pair;
  logic [VecColWidth-1:0] next_z_col;
  logic [PairWidth-1:0] next_z_pair;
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

  // datapath signals
  tri_entry_t [NumLanes-1:0] entry;
  mant_t [NumLanes-1:0] v_data;
  mant_t [NumLanes-1:0] z_data;
  lane_ctl_t [NumLanes-1:0] lane_ctl;
  mant_t [NumLanes-1:0] operand_a;
  mant_t [NumLanes-1:0] operand_b;
  vec_acc_t [NumLanes-1:0] lane_result;
  logic [NumLanes-1:0] lane_busy;
  logic pair_en;
  logic pair_to_z;
  logic [VecColWidth-1:0] pair_col;
  logic [PairWidth-1:0] pair_index;
  mant_t [NumLanes-1:0] pair_data;
  logic norm_in_valid;
  logic [VecColWidth-1:0] norm_in_col;
  logic [VecElemWidth-1:0] norm_in_row;
  vec_acc_t norm_in_value;
  logic norm_valid;
  logic [VecColWidth-1:0] norm_col;
  logic [VecElemWidth-1:0] norm_row;
  mant_t norm_mant;
  logic [ElemShiftWidth-1:0] norm_shift;
  logic [MagWidth-1:0] norm_mag;
  logic norm_busy;
  logic [VecCols-1:0][MagWidth-1:0] column_mag;
  logic [NumLanes-1:0] rsp_valid;
  vec_rsp_t rsp;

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
      .next_v_col   (next_v_col),
      .next_v_pair  (next_v_pair),
      .next_z_col   (next_z_col),
      .next_z_pair  (next_z_pair),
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
      .next_v_col (next_v_col),
      .next_v_pair(next_v_pair),
      .v_data     (v_data),
      .next_z_col (next_z_col),
      .next_z_pair(next_z_pair),
      .z_data     (z_data),
      .load_en    (load_en),
      .load_to_z  (load_to_z),
      .load_col   (load_col),
      .load_group (load_group),
      .load_data  (load_data),
      .pair_en    (pair_en),
      .pair_to_z  (pair_to_z),
      .pair_col   (pair_col),
      .pair_index (pair_index),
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

  qh_mvu_datapath u_datapath (
      .clk          (clk),
      .rst_n        (rst_n),
      .seq_ctl      (seq_ctl),
      .seq_meta     (seq_meta),
      .src_a        (src_a),
      .src_b        (src_b),
      .src_c        (src_c),
      .scalar       (scalar),
      .data         (data),
      .entry        (entry),
      .v_data       (v_data),
      .z_data       (z_data),
      .lane_ctl     (lane_ctl),
      .operand_a    (operand_a),
      .operand_b    (operand_b),
      .lane_result  (lane_result),
      .lane_busy    (lane_busy),
      .pair_en      (pair_en),
      .pair_to_z    (pair_to_z),
      .pair_col     (pair_col),
      .pair_index   (pair_index),
      .pair_data    (pair_data),
      .load_to_z    (load_to_z),
      .load_blocked (load_blocked),
      .norm_in_valid(norm_in_valid),
      .norm_in_col  (norm_in_col),
      .norm_in_row  (norm_in_row),
      .norm_in_value(norm_in_value),
      .pend_v       (pend_v),
      .pend_z       (pend_z),
      .norm_busy    (norm_busy),
      .tri_busy     (tri_busy),
      .inflight     (inflight),
      .read_step    (read_step),
      .read_half    (read_half),
      .read_done    (read_done),
      .matvec_done  (matvec_done),
      .seq_port     (seq_port),
      .column_mag   (column_mag),
      .rsp_valid    (rsp_valid),
      .rsp          (rsp)
  );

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

  qh_mvu_norm u_norm (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (norm_in_valid),
      .in_col   (norm_in_col),
      .in_row   (norm_in_row),
      .in_value (norm_in_value),
      .out_valid(norm_valid),
      .out_col  (norm_col),
      .out_row  (norm_row),
      .out_mant (norm_mant),
      .out_shift(norm_shift),
      .out_mag  (norm_mag),
      .busy     (norm_busy)
  );

  assign mgs_op.rsp_valid = rsp_valid[PortMgs];
  assign mgs_op.rsp = rsp;
  assign proj_op.rsp_valid = rsp_valid[PortProj];
  assign proj_op.rsp = rsp;

endmodule
