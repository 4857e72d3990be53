module qh_mvu_checker
  import qh_pkg::*;
  import qh_mvu_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         mgs_req,
    input logic         mgs_gnt,
    input vec_cmd_t     mgs_cmd,
    input logic         mgs_rsp_valid,
    input logic         proj_req,
    input logic         proj_gnt,
    input vec_cmd_t     proj_cmd,
    input logic         proj_rsp_valid,
    input logic         tri_rd_en,
    input tri_row_idx_t tri_rd_row,
    input logic         entry_pop,
    input logic         entries_ready,
    input logic         matvec_active,
    input logic         pair_en,
    input logic         pair_to_z,
    input logic         load_en,
    input logic         load_to_z,
    input logic         norm_valid,
    input logic         renorm_busy,

    // file read addresses against the micro-op
    input logic                                         issue,
    input logic                                         read_step,
    input logic                                         renorm_en,
    input vec_op_e                                      seq_op,
    input logic    [      VecCols-1:0][VecColWidth-1:0] seq_x_col,
    input logic    [      VecCols-1:0][VecColWidth-1:0] seq_y_col,
    input logic                                         seq_ext,
    input logic    [VecChunkWidth-1:0]                  seq_chunk,
    input logic    [  VecColWidth-1:0]                  seq_col,
    input logic    [    PairWidth-1:0]                  seq_pair,
    input logic    [  VecColWidth-1:0]                  file_v_col,
    input logic    [    PairWidth-1:0]                  file_v_pair,
    input logic    [  VecColWidth-1:0]                  file_z_col,
    input logic    [    PairWidth-1:0]                  file_z_pair
);

  localparam int unsigned OutstandingWidth = 3;
  localparam int unsigned MatvecLimit = 2400;
  localparam int unsigned MatvecCountWidth = $clog2(MatvecLimit + 1);
  localparam int unsigned MinShift = 4;
  localparam int unsigned MaxShift = 24;

  logic [OutstandingWidth-1:0] mgs_outstanding_q;
  logic [OutstandingWidth-1:0] proj_outstanding_q;
  logic [MatvecCountWidth-1:0] matvec_cycles_q;
  logic mgs_cmd_ok;
  logic proj_cmd_ok;
  logic [VecColWidth-1:0] expected_v_col;
  logic [PairWidth-1:0] expected_v_pair;
  logic [VecColWidth-1:0] expected_z_col;

  function automatic logic answers(vec_op_e op);
    return op == VecDot || op == VecXmq || op == VecRead || op == VecMatvec;
  endfunction

  function automatic logic shift_ok(logic [VecShiftWidth-1:0] shift);
    return shift >= VecShiftWidth'(MinShift) && shift <= VecShiftWidth'(MaxShift);
  endfunction

  // legal command
  // verilator lint_off UNUSEDSIGNAL
  // scalars and data are unconstrained
  function automatic logic legal(vec_cmd_t cmd);
    logic ok;
    ok = cmd.op inside {VecMatvec, VecDot, VecAxpy, VecScale, VecXmq, VecLoad, VecRead};
    if (cmd.op inside {VecMatvec, VecDot, VecAxpy, VecXmq} && cmd.mask == '0) begin
      ok = 1'b0;
    end
    for (int p = 0; p < VecCols; p++) begin
      if (cmd.op == VecDot && cmd.mask[p] && cmd.x_in_z[p] && (cmd.ext || cmd.x_col[p] != cmd.y_col[p])) begin
        ok = 1'b0;
      end
      if (cmd.op == VecAxpy && cmd.mask[p] && !shift_ok(cmd.shift[p])) begin
        ok = 1'b0;
      end
      for (int q = p + 1; q < VecCols; q++) begin
        if (cmd.op == VecAxpy && cmd.mask[p] && cmd.mask[q] && cmd.y_col[p] == cmd.y_col[q]) begin
          ok = 1'b0;
        end
      end
    end
    if ((cmd.op == VecScale || cmd.op == VecXmq) && !shift_ok(cmd.shift[0])) begin
      ok = 1'b0;
    end
    if ((cmd.op == VecXmq || (cmd.op == VecDot && cmd.ext))
        && cmd.chunk >= VecChunkWidth'(NumInputs / VecDataLen)) begin
      ok = 1'b0;
    end
    return ok;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign mgs_cmd_ok  = legal(mgs_cmd);
  assign proj_cmd_ok = legal(proj_cmd);

  // address of the present micro-op
  always_comb begin
    expected_v_col  = seq_col;
    expected_v_pair = seq_pair;
    expected_z_col  = seq_col;
    case (seq_op)
      VecDot: begin
        expected_v_col  = seq_x_col[seq_col];
        expected_v_pair = seq_ext ? {seq_chunk[1:0], seq_pair[1:0]} : seq_pair;
        expected_z_col  = seq_y_col[seq_col];
      end
      VecAxpy: begin
        expected_v_col = seq_x_col[seq_col];
        expected_z_col = seq_y_col[seq_col];
      end
      VecXmq:  expected_v_pair = {seq_chunk[1:0], seq_pair[1:0]};
      VecRead: begin
        expected_v_col  = seq_x_col[0];
        expected_v_pair = {seq_chunk, seq_pair[0]};
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mgs_outstanding_q  <= '0;
      proj_outstanding_q <= '0;
      matvec_cycles_q    <= '0;
    end else begin
      mgs_outstanding_q <= mgs_outstanding_q + OutstandingWidth'(mgs_gnt && answers(
          mgs_cmd.op
      )) - OutstandingWidth'(mgs_rsp_valid);
      proj_outstanding_q <= proj_outstanding_q + OutstandingWidth'(proj_gnt && answers(
          proj_cmd.op
      )) - OutstandingWidth'(proj_rsp_valid);
      matvec_cycles_q <= matvec_active && !mgs_gnt && !proj_gnt ? matvec_cycles_q + 1'b1 : '0;
    end
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !mgs_gnt && !proj_gnt && !mgs_rsp_valid && !proj_rsp_valid
      && !tri_rd_en);

  // command handshakes
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(mgs_gnt && proj_gnt));
  a_mgs_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) mgs_gnt |-> mgs_req);
  a_proj_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) proj_gnt |-> proj_req);
  a_mgs_held :
  assert property (@(posedge clk) disable iff (!rst_n) mgs_req && !mgs_gnt |=> mgs_req && $stable(
      mgs_cmd
  ));
  a_proj_held :
  assert property (@(posedge clk) disable iff (!rst_n) proj_req && !proj_gnt |=> proj_req && $stable(
      proj_cmd
  ));
  a_mgs_legal :
  assert property (@(posedge clk) disable iff (!rst_n) mgs_gnt |-> mgs_cmd_ok);
  a_proj_legal :
  assert property (@(posedge clk) disable iff (!rst_n) proj_gnt |-> proj_cmd_ok);

  // answers in order
  a_mgs_answer_owed :
  assert property (@(posedge clk) disable iff (!rst_n) mgs_rsp_valid |-> mgs_outstanding_q != '0);
  a_proj_answer_owed :
  assert property (@(posedge clk) disable iff (!rst_n) proj_rsp_valid |-> proj_outstanding_q != '0);
  a_mgs_few_owed :
  assert property (@(posedge clk) disable iff (!rst_n) mgs_outstanding_q < OutstandingWidth'(4));
  a_proj_few_owed :
  assert property (@(posedge clk) disable iff (!rst_n) proj_outstanding_q < OutstandingWidth'(5));
  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) !(mgs_rsp_valid && proj_rsp_valid));

  // triangle reads and queues
  a_triangle_row :
  assert property (@(posedge clk) disable iff (!rst_n) tri_rd_en |-> tri_rd_row < tri_row_idx_t'(TriRows));
  a_triangle_in_matvec :
  assert property (@(posedge clk) disable iff (!rst_n) tri_rd_en |-> matvec_active);
  a_pop_ready :
  assert property (@(posedge clk) disable iff (!rst_n) entry_pop |-> entries_ready);

  // one write port per file
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_en && pair_en && load_to_z == pair_to_z));

  // matvec isolation and bound
  a_matvec_alone :
  assert property (@(posedge clk) disable iff (!rst_n) norm_valid || renorm_busy |-> matvec_active && !pair_en);
  // The files register the address sent a cycle ahead, which must be the
  // address of the micro-op that uses the read.
  a_v_read_address :
  assert property (@(posedge clk) disable iff (!rst_n) issue || read_step |->
      file_v_col == expected_v_col && file_v_pair == expected_v_pair);
  a_z_read_address :
  assert property (@(posedge clk) disable iff (!rst_n) issue || renorm_en |->
      file_z_col == expected_z_col && file_z_pair == seq_pair);

  a_matvec_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) matvec_cycles_q < MatvecCountWidth'(MatvecLimit));

endmodule
