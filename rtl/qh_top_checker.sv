module qh_top_checker
  import qh_pkg::*;
  import qh_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // window closes
    input logic                    close_valid,
    input slot_t                   close_slot,
    input logic     [NumSlots-1:0] closing_set,
    input logic                    outcome_valid,
    input outcome_e                outcome,

    // slot table and pending marks
    input logic [NumSlots-1:0] remap,
    input logic [NumSlots-1:0] mark_start,
    input logic [NumSlots-1:0] mark_close,
    input logic                mark_handover,
    input logic [NumSlots-1:0] carried_start,
    input logic [NumSlots-1:0] carried_close,

    // solve, projection and commit
    input logic  solver_busy,
    input slot_t solve_slot,
    input logic  proj_busy,
    input logic  commit_pending,
    input slot_t commit_slot,

    // beam path
    input logic                       beat_abort,
    input logic                       beat_sos,
    input logic                       out_start,
    input logic  [FifoCountWidth-1:0] fifo_count,
    input logic                       hold_valid,
    input spec_e                      spec_state,

    // covariance export
    input logic export_busy_skip,
    input logic export_timeout_skip,
    input logic stats_busy_skip,
    input logic stats_timeout_skip
);

  localparam logic [FifoCountWidth-1:0] FillAtLimit = FifoCountWidth'(AdmitLimit);

  // a short outcome is split by where its remap fell, inside the window or
  // between its last spectrum and the close
  typedef enum logic [2:0] {
    KindSolved,
    KindUnmapped,
    KindShort,
    KindStaleGen,
    KindClipped,
    KindOverrun,
    KindBlanked
  } close_kind_e;

  logic short_q;
  logic seen_q;
  close_kind_e last_q;
  close_kind_e kind;

  always_comb begin
    unique case (outcome)
      OutcomeUnmapped: kind = KindUnmapped;
      OutcomeShort: kind = short_q ? KindShort : KindStaleGen;
      OutcomeClipped: kind = KindClipped;
      OutcomeOverrun: kind = KindOverrun;
      OutcomeBlanked: kind = KindBlanked;
      default: kind = KindSolved;
    endcase
  end

  // A remap after the close mark also makes the scheduler's closing window
  // short, so the cause inside the window is kept here on its own.
  logic [NumSlots-1:0] inside_short_q;
  logic [NumSlots-1:0] close_clear;

  assign close_clear = close_valid ? NumSlots'(1) << close_slot : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inside_short_q <= '0;
      short_q        <= 1'b0;
      seen_q         <= 1'b0;
      last_q         <= KindSolved;
    end else begin
      inside_short_q <= (inside_short_q & ~close_clear) | closing_set;
      if (close_valid) begin
        short_q <= inside_short_q[close_slot];
      end
      if (outcome_valid) begin
        seen_q <= 1'b1;
        last_q <= kind;
      end
    end
  end

  logic next_close;
  assign next_close = outcome_valid && seen_q;

  // close outcomes
  c_close_solved :
  cover property (@(posedge clk) disable iff (!rst_n) outcome_valid && kind == KindSolved);
  c_close_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n) outcome_valid && kind == KindUnmapped);
  c_close_short :
  cover property (@(posedge clk) disable iff (!rst_n) outcome_valid && kind == KindShort);
  c_close_stale_gen :
  cover property (@(posedge clk) disable iff (!rst_n) outcome_valid && kind == KindStaleGen);
  c_close_clipped :
  cover property (@(posedge clk) disable iff (!rst_n) outcome_valid && kind == KindClipped);
  c_close_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) outcome_valid && kind == KindOverrun);
  c_close_blanked :
  cover property (@(posedge clk) disable iff (!rst_n) outcome_valid && kind == KindBlanked);

  // consecutive closes, any slots
  c_solved_then_solved :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindSolved && kind == KindSolved);
  c_solved_then_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindSolved && kind == KindUnmapped);
  c_solved_then_short :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindSolved && kind == KindShort);
  c_solved_then_stale_gen :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindSolved && kind == KindStaleGen);
  c_solved_then_clipped :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindSolved && kind == KindClipped);
  c_solved_then_overrun :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindSolved && kind == KindOverrun);
  c_solved_then_blanked :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindSolved && kind == KindBlanked);

  c_unmapped_then_solved :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindUnmapped && kind == KindSolved);
  c_unmapped_then_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindUnmapped && kind == KindUnmapped);
  c_unmapped_then_short :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindUnmapped && kind == KindShort);
  c_unmapped_then_stale_gen :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindUnmapped && kind == KindStaleGen);
  c_unmapped_then_clipped :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindUnmapped && kind == KindClipped);
  c_unmapped_then_overrun :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindUnmapped && kind == KindOverrun);
  c_unmapped_then_blanked :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindUnmapped && kind == KindBlanked);

  c_short_then_solved :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindShort && kind == KindSolved);
  c_short_then_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindShort && kind == KindUnmapped);
  c_short_then_short :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindShort && kind == KindShort);
  c_short_then_stale_gen :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindShort && kind == KindStaleGen);
  c_short_then_clipped :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindShort && kind == KindClipped);
  c_short_then_overrun :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindShort && kind == KindOverrun);
  c_short_then_blanked :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindShort && kind == KindBlanked);

  c_stale_gen_then_solved :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindStaleGen && kind == KindSolved);
  c_stale_gen_then_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindStaleGen && kind == KindUnmapped);
  c_stale_gen_then_short :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindStaleGen && kind == KindShort);
  c_stale_gen_then_stale_gen :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindStaleGen && kind == KindStaleGen);
  c_stale_gen_then_clipped :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindStaleGen && kind == KindClipped);
  c_stale_gen_then_overrun :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindStaleGen && kind == KindOverrun);
  c_stale_gen_then_blanked :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindStaleGen && kind == KindBlanked);

  c_clipped_then_solved :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindClipped && kind == KindSolved);
  c_clipped_then_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindClipped && kind == KindUnmapped);
  c_clipped_then_short :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindClipped && kind == KindShort);
  c_clipped_then_stale_gen :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindClipped && kind == KindStaleGen);
  c_clipped_then_clipped :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindClipped && kind == KindClipped);
  c_clipped_then_overrun :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindClipped && kind == KindOverrun);
  c_clipped_then_blanked :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindClipped && kind == KindBlanked);

  c_overrun_then_solved :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindOverrun && kind == KindSolved);
  c_overrun_then_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindOverrun && kind == KindUnmapped);
  c_overrun_then_short :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindOverrun && kind == KindShort);
  c_overrun_then_stale_gen :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindOverrun && kind == KindStaleGen);
  c_overrun_then_clipped :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindOverrun && kind == KindClipped);
  c_overrun_then_overrun :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindOverrun && kind == KindOverrun);
  c_overrun_then_blanked :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindOverrun && kind == KindBlanked);

  c_blanked_then_solved :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindBlanked && kind == KindSolved);
  c_blanked_then_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindBlanked && kind == KindUnmapped);
  c_blanked_then_short :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindBlanked && kind == KindShort);
  c_blanked_then_stale_gen :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindBlanked && kind == KindStaleGen);
  c_blanked_then_clipped :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindBlanked && kind == KindClipped);
  c_blanked_then_overrun :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindBlanked && kind == KindOverrun);
  c_blanked_then_blanked :
  cover property (@(posedge clk) disable iff (!rst_n)
      next_close && last_q == KindBlanked && kind == KindBlanked);

  // pending marks
  c_close_start_pending :
  cover property (@(posedge clk) disable iff (!rst_n) (mark_start & mark_close) != '0);
  c_close_start_carried :
  cover property (@(posedge clk) disable iff (!rst_n)
      mark_handover && (carried_start & carried_close) != '0);

  // remap against same-slot solve
  c_remap_solve :
  cover property (@(posedge clk) disable iff (!rst_n)
      remap[solve_slot] && solver_busy && !proj_busy);
  c_remap_projection :
  cover property (@(posedge clk) disable iff (!rst_n)
      remap[solve_slot] && proj_busy && !commit_pending);
  c_remap_commit_pending :
  cover property (@(posedge clk) disable iff (!rst_n) remap[commit_slot] && commit_pending);

  // pending commit under drops
  c_drop_commit_pending :
  cover property (@(posedge clk) disable iff (!rst_n) spec_state == SpecRefused && commit_pending);
  c_abort_sos_commit_pending :
  cover property (@(posedge clk) disable iff (!rst_n) beat_abort && beat_sos && commit_pending);
  c_abort_channel_commit_pending :
  cover property (@(posedge clk) disable iff (!rst_n) beat_abort && !beat_sos && commit_pending);

  // admission around the limit
  c_fill_below_hold_empty :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_start && fifo_count == FillAtLimit - 1'b1 && !hold_valid);
  c_fill_below_hold_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_start && fifo_count == FillAtLimit - 1'b1 && hold_valid);
  c_fill_at_hold_empty :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_start && fifo_count == FillAtLimit && !hold_valid);
  c_fill_at_hold_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_start && fifo_count == FillAtLimit && hold_valid);
  c_fill_above_hold_empty :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_start && fifo_count == FillAtLimit + 1'b1 && !hold_valid);
  c_fill_above_hold_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_start && fifo_count == FillAtLimit + 1'b1 && hold_valid);

  // covariance export skips
  c_export_skip_busy :
  cover property (@(posedge clk) disable iff (!rst_n) export_busy_skip);
  c_export_skip_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) export_timeout_skip);
  c_export_skip_both :
  cover property (@(posedge clk) disable iff (!rst_n) export_busy_skip && export_timeout_skip);

  // statistics record skips
  c_stats_skip_busy :
  cover property (@(posedge clk) disable iff (!rst_n) stats_busy_skip);
  c_stats_skip_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) stats_timeout_skip);

endmodule
