module qh_proj_checker
  import qh_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              subspace_valid,
    input logic              proj_busy,
    input logic              lock_req,
    input channel_t          lock_channel,
    input logic              lock_gnt,
    input logic              unlock,
    input logic              q_req,
    input beat_t             q_beat,
    input logic              q_gnt,
    input logic              q_rvalid,
    input logic              p_req,
    input slot_t             p_slot,
    input beat_t             p_beat,
    input weight_row_t       p_wdata,
    input logic              p_gnt,
    input logic              bshift_wr,
    input logic              commit_req,
    input logic              commit_quiescent,
    input logic              commit_done,
    input logic              vec_req,
    input logic              vec_gnt,
    input vec_cmd_t          vec_cmd,
    input logic        [3:0] sat_count
);

  localparam int unsigned ReadCountWidth = 4;
  localparam int unsigned Passes = 3;

  logic locked_q;
  logic committing_q;
  logic [ReadCountWidth-1:0] reads_q;
  logic [ReadCountWidth-1:0] rows_q;
  logic [ReadCountWidth-1:0] owed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_q     <= 1'b0;
      committing_q <= 1'b0;
      reads_q      <= '0;
      rows_q       <= '0;
      owed_q       <= '0;
    end else begin
      owed_q <= owed_q + ReadCountWidth'(q_req && q_gnt) - ReadCountWidth'(q_rvalid);
      if (lock_gnt) begin
        locked_q <= 1'b1;
      end else if (unlock) begin
        locked_q <= 1'b0;
      end
      if (commit_req) begin
        committing_q <= 1'b1;
      end else if (commit_done) begin
        committing_q <= 1'b0;
      end
      if (subspace_valid) begin
        reads_q <= '0;
        rows_q  <= '0;
      end else begin
        if (q_req && q_gnt) begin
          reads_q <= reads_q + 1'b1;
        end
        if (p_req && p_gnt) begin
          rows_q <= rows_q + 1'b1;
        end
      end
    end
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !lock_req && !unlock && !q_req && !p_req && !bshift_wr
      && !commit_req && !vec_req && !proj_busy);

  // one subspace at a time
  a_subspace_idle :
  assert property (@(posedge clk) disable iff (!rst_n) subspace_valid |-> !proj_busy);
  a_busy_after_subspace :
  assert property (@(posedge clk) disable iff (!rst_n) subspace_valid |=> proj_busy);
  a_busy_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) committing_q |-> proj_busy);

  // requests hold until granted
  a_lock_held :
  assert property (@(posedge clk) disable iff (!rst_n) lock_req && !lock_gnt |=> lock_req && $stable(
      lock_channel
  ));
  a_q_held :
  assert property (@(posedge clk) disable iff (!rst_n) q_req && !q_gnt |=> q_req && $stable(
      q_beat
  ));
  a_p_held :
  assert property (@(posedge clk) disable iff (!rst_n) p_req && !p_gnt |=> p_req && $stable(
      p_beat
  ) && $stable(
      p_slot
  ) && $stable(
      p_wdata
  ));
  a_vec_held :
  assert property (@(posedge clk) disable iff (!rst_n) vec_req && !vec_gnt |=> vec_req && $stable(
      vec_cmd
  ));

  // lock around quiescent reads
  a_read_locked :
  assert property (@(posedge clk) disable iff (!rst_n) q_req |-> locked_q);
  a_row_owed :
  assert property (@(posedge clk) disable iff (!rst_n) q_rvalid |-> owed_q != '0);
  a_unlock_locked :
  assert property (@(posedge clk) disable iff (!rst_n) unlock |-> locked_q);
  a_lock_once :
  assert property (@(posedge clk) disable iff (!rst_n) lock_req |-> !locked_q);
  a_commit_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) commit_req |-> !locked_q && !lock_req);
  a_unlock_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      unlock |-> reads_q == '0 || reads_q == ReadCountWidth'(Passes * BeatsPerChannel));

  // commit request
  a_commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) commit_req |=> !commit_req);
  a_commit_once :
  assert property (@(posedge clk) disable iff (!rst_n) commit_req |-> !committing_q);
  a_commit_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_req |-> (commit_quiescent && rows_q == '0)
      || (!commit_quiescent && rows_q == ReadCountWidth'(BeatsPerChannel)));
  a_bank_shift_last :
  assert property (@(posedge clk) disable iff (!rst_n) bshift_wr |-> rows_q == ReadCountWidth'(BeatsPerChannel));
  a_saturations :
  assert property (@(posedge clk) disable iff (!rst_n) sat_count <= 4'(InputsPerBeat));

endmodule
