module qh_sched_checker
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       enable,
    input logic        [NumSlots-1:0] mark_start,
    input logic        [NumSlots-1:0] mark_close,
    input logic        [NumSlots-1:0] mark_start_new,
    input logic        [NumSlots-1:0] mark_close_new,
    input logic                       mark_handover,
    input logic        [NumSlots-1:0] carried_start,
    input logic        [NumSlots-1:0] carried_close,
    input logic                       close_valid,
    input slot_t                      close_slot,
    input snap_count_t                close_snap_count,
    input snap_count_t                close_blank_count,
    input snap_count_t                blank_limit,
    input logic                       close_done,
    input logic                       solve_start,
    input slot_t                      solve_slot,
    input logic                       commit_done,
    input logic                       commit_applied,
    input logic                       boundary,
    input logic        [NumSlots-1:0] remap,
    input outcome_e                   outcome,
    input logic                       outcome_valid,
    input slot_t                      outcome_slot,
    input logic                       stale,
    input logic        [         3:0] stale_limit,
    input logic        [NumSlots-1:0] revert,
    input logic                       busy,
    input logic                       restart,
    input logic        [NumSlots-1:0] window_open,
    input logic                       advance,
    input logic        [        31:0] spectrum,
    input slot_t                      status_slot,
    input logic        [        31:0] status_word,
    input logic        [NumSlots-1:0] use_projected,
    input logic        [NumSlots-1:0] active_bank
);

  localparam int unsigned OwedWidth = 8;
  localparam int unsigned DoneTimeout = 4096;
  localparam int unsigned StatusUseProjected = 1;
  localparam int unsigned StatusActiveBank = 7;

  // unreleased closes
  logic [OwedWidth-1:0] owed;
  logic [         15:0] owed_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed     <= '0;
      owed_age <= '0;
    end else begin
      owed <= owed + OwedWidth'(close_valid) - OwedWidth'(close_done);
      if (close_done || owed == '0) begin
        owed_age <= '0;
      end else begin
        owed_age <= owed_age + 1'b1;
      end
    end
  end

  // one outcome per close
  close_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
    close_valid |=> outcome_valid && outcome_slot == $past(
      close_slot
  ));

  // bounded release of closes
  done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) close_done |-> owed != '0);

  done_progress :
  assert property (@(posedge clk) disable iff (!rst_n) owed_age < 16'(DoneTimeout));

  // one solve at a time
  start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) solve_start |-> !$past(busy));

  busy_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(busy) |-> solve_start);

  start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) solve_start |=> !solve_start);

  commit_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) commit_done |-> busy);

  solving_slot_stable :
  assert property (@(posedge clk) disable iff (!rst_n) busy && !solve_start |-> $stable(
      solve_slot
  ));

  // stale events
  stale_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) stale |-> stale_limit != '0 || $past(
      stale_limit != '0
  ));

  revert_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(revert));

  revert_with_stale :
  assert property (@(posedge clk) disable iff (!rst_n) (revert != '0) == stale);

  // status word bank bits
  logic status_valid;
  logic status_use;
  logic status_bank;

  always_ff @(posedge clk) begin
    status_valid <= rst_n;
    status_use   <= use_projected[status_slot];
    status_bank  <= active_bank[status_slot];
  end

  status_bank_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_valid |-> status_word[StatusActiveBank] == status_bank &&
      status_word[StatusUseProjected] == status_use);

  // slot marks, which also fall after a one-cycle reset
  for (genvar s = 0; s < NumSlots; s++) begin : g_mark
    start_cleared :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        mark_start[s]
    ) |-> $past(
        !rst_n || mark_handover && carried_start[s] || restart
    ));

    close_cleared :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        mark_close[s]
    ) |-> $past(
        !rst_n || mark_handover && carried_close[s]
    ));

    start_new_pending :
    assert property (@(posedge clk) disable iff (!rst_n) mark_start_new[s] |-> mark_start[s]);

    close_new_pending :
    assert property (@(posedge clk) disable iff (!rst_n) mark_close_new[s] |-> mark_close[s]);

    start_enabled :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(mark_start[s]) |-> $past(enable));

    close_opened :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        mark_close[s]
    ) |-> $past(
        window_open[s]
    ) && $past(
        enable
    ));
  end

  // remaps after a window's close mark, counted here without the generation
  logic [NumSlots-1:0] close_waiting;
  logic [NumSlots-1:0] close_remapped;
  logic [NumSlots-1:0] close_taken;
  logic [NumSlots-1:0] remap_now;
  logic                solve_remapped;

  assign close_taken = close_valid ? NumSlots'(1) << close_slot : '0;
  assign remap_now   = boundary ? remap : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_waiting  <= '0;
      close_remapped <= '0;
    end else begin
      close_waiting <= (close_waiting | mark_close_new) & ~close_taken;
      close_remapped <= (close_remapped | (remap_now & (close_waiting | mark_close_new)))
          & ~close_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      solve_remapped <= 1'b0;
    end else begin
      solve_remapped <= (solve_start ? 1'b0 : solve_remapped) || (busy && remap_now[solve_slot]);
    end
  end

  close_remap_not_solved :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid && (close_remapped[close_slot] || remap_now[close_slot]) |=>
      outcome != OutcomeSolved);

  commit_remap_not_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_done && commit_applied |-> !solve_remapped);

  // blanked windows, judged at the close and seen with the outcome
  logic over_limit_q;
  logic at_limit_q;
  logic all_blanked_q;

  always_ff @(posedge clk) begin
    if (close_valid) begin
      over_limit_q  <= close_blank_count > blank_limit;
      at_limit_q    <= close_blank_count == blank_limit && close_blank_count != '0;
      all_blanked_q <= close_snap_count == '0 && close_blank_count != '0;
    end
  end

  blanked_over_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      outcome_valid && outcome == OutcomeBlanked |-> over_limit_q);

  c_sched_blanked_outcome :
  cover property (@(posedge clk) disable iff (!rst_n) outcome_valid && outcome == OutcomeBlanked);
  c_sched_blanked_at_limit_solved :
  cover property (@(posedge clk) disable iff (!rst_n)
      outcome_valid && at_limit_q && outcome == OutcomeSolved);
  c_sched_blanked_window_solved :
  cover property (@(posedge clk) disable iff (!rst_n)
      outcome_valid && all_blanked_q && outcome == OutcomeSolved);
  c_sched_blanked_window_blanked :
  cover property (@(posedge clk) disable iff (!rst_n)
      outcome_valid && all_blanked_q && outcome == OutcomeBlanked);

  // spectrum number
  spectrum_restart :
  assert property (@(posedge clk) disable iff (!rst_n) restart |=> spectrum == '0);
  spectrum_advance :
  assert property (@(posedge clk) disable iff (!rst_n) advance |=> spectrum == $past(
      spectrum
  ) + 32'd1);
  spectrum_held :
  assert property (@(posedge clk) disable iff (!rst_n) !restart && !advance |=> $stable(spectrum));

endmodule
