module qh_regs_events
  import qh_pkg::*;
  import qh_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // events from the units
    input logic             frame_err,
    input frame_err_e       frame_err_kind,
    input logic             acm_overrun,
    input logic             drop,
    input logic             aborted,
    input logic             sent,
    input logic             commit_applied,
    input logic             commit_discarded,
    input logic             group_done,
    input logic             outcome_valid,
    input outcome_e         outcome,
    input logic             stale,
    input slot_t            stale_slot,
    input logic             solve_done,
    input logic       [3:0] sat_count,
    input logic             export_done,
    input logic             export_skipped,
    input logic             export_truncated,
    input logic             write_error,
    input logic             ring_error,
    input logic             stats_done,
    input logic             stats_skipped,
    input logic             window_timeout,
    input logic             blanked,
    input logic             reseed,

    // register writes
    input logic             wen,
    input reg_word_t        ap_word,
    input logic      [31:0] ap_data,

    // statistics record
    input  logic                    stats_capture,
    input  logic [             3:0] stats_pair,
    output logic [2*CountWidth-1:0] stats_data,

    // state for reads
    output logic [CountWidth-1:0] counter_value[NumCounters],
    output logic [   NumIrqs-1:0] irq_status,
    output logic [   NumIrqs-1:0] irq_enable,
    output logic [  NumSlots-1:0] stale_slots,
    output logic                  ring_error_q,
    output logic                  irq
);

  // events, registered once on arrival
  logic             frame_err_q;
  frame_err_e       frame_kind_q;
  logic             acm_overrun_q;
  logic             drop_q;
  logic             aborted_q;
  logic             sent_q;
  logic             applied_q;
  logic             discarded_q;
  logic             group_done_q;
  logic             outcome_valid_q;
  outcome_e         outcome_q;
  logic             stale_q;
  slot_t            stale_slot_q;
  logic             solve_done_q;
  logic       [3:0] sat_count_q;
  logic             export_done_q;
  logic             export_skipped_q;
  logic             export_truncated_q;
  logic             write_error_q;
  logic             stats_done_q;
  logic             stats_skipped_q;
  logic             window_timeout_q;
  logic             blanked_q;
  logic             reseed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_err_q        <= 1'b0;
      acm_overrun_q      <= 1'b0;
      drop_q             <= 1'b0;
      aborted_q          <= 1'b0;
      sent_q             <= 1'b0;
      applied_q          <= 1'b0;
      discarded_q        <= 1'b0;
      group_done_q       <= 1'b0;
      outcome_valid_q    <= 1'b0;
      stale_q            <= 1'b0;
      solve_done_q       <= 1'b0;
      sat_count_q        <= '0;
      export_done_q      <= 1'b0;
      export_skipped_q   <= 1'b0;
      export_truncated_q <= 1'b0;
      write_error_q      <= 1'b0;
      ring_error_q       <= 1'b0;
      stats_done_q       <= 1'b0;
      stats_skipped_q    <= 1'b0;
      window_timeout_q   <= 1'b0;
      blanked_q          <= 1'b0;
      reseed_q           <= 1'b0;
    end else begin
      frame_err_q        <= frame_err;
      acm_overrun_q      <= acm_overrun;
      drop_q             <= drop;
      aborted_q          <= aborted;
      sent_q             <= sent;
      applied_q          <= commit_applied;
      discarded_q        <= commit_discarded;
      group_done_q       <= group_done;
      outcome_valid_q    <= outcome_valid;
      stale_q            <= stale;
      solve_done_q       <= solve_done;
      sat_count_q        <= sat_count;
      export_done_q      <= export_done;
      export_skipped_q   <= export_skipped;
      export_truncated_q <= export_truncated;
      write_error_q      <= write_error;
      ring_error_q       <= ring_error;
      stats_done_q       <= stats_done;
      stats_skipped_q    <= stats_skipped;
      window_timeout_q   <= window_timeout;
      blanked_q          <= blanked;
      reseed_q           <= reseed;
    end
  end

  always_ff @(posedge clk) begin
    frame_kind_q <= frame_err_kind;
    outcome_q    <= outcome;
    stale_slot_q <= stale_slot;
  end

  // event counters
  logic [SatCountWidth-1:0] counter_inc[NumCounters];

  always_comb begin
    for (int i = 0; i < NumCounters; i++) begin
      counter_inc[i] = '0;
    end
    counter_inc[CntFrameEarlySos] = SatCountWidth'(frame_err_q && frame_kind_q == FrameErrEarlySos);
    counter_inc[CntFrameMissingSos]  = SatCountWidth'(frame_err_q && frame_kind_q == FrameErrMissingSos);
    counter_inc[CntFrameChannel] = SatCountWidth'(frame_err_q && frame_kind_q == FrameErrChannel);
    counter_inc[CntAcmOverrun] = SatCountWidth'(acm_overrun_q);
    counter_inc[CntSpectraDropped] = SatCountWidth'(drop_q);
    counter_inc[CntSpectraAborted] = SatCountWidth'(aborted_q);
    counter_inc[CntSpectraSent] = SatCountWidth'(sent_q);
    counter_inc[CntCommitsApplied] = SatCountWidth'(applied_q);
    counter_inc[CntCommitsDiscarded] = SatCountWidth'(discarded_q);
    counter_inc[CntOutcomeSolved] = SatCountWidth'(outcome_valid_q && outcome_q == OutcomeSolved);
    counter_inc[CntOutcomeUnmapped]  = SatCountWidth'(outcome_valid_q && outcome_q == OutcomeUnmapped);
    counter_inc[CntOutcomeShort] = SatCountWidth'(outcome_valid_q && outcome_q == OutcomeShort);
    counter_inc[CntOutcomeClipped] = SatCountWidth'(outcome_valid_q && outcome_q == OutcomeClipped);
    counter_inc[CntOutcomeOverrun] = SatCountWidth'(outcome_valid_q && outcome_q == OutcomeOverrun);
    counter_inc[CntSaturations] = sat_count_q;
    counter_inc[CntExportDone] = SatCountWidth'(export_done_q);
    counter_inc[CntExportSkipped] = SatCountWidth'(export_skipped_q);
    counter_inc[CntExportTruncated] = SatCountWidth'(export_truncated_q);
    counter_inc[CntWriteErrors] = SatCountWidth'(write_error_q);
    counter_inc[CntRingErrors] = SatCountWidth'(ring_error_q);
    counter_inc[CntWeightGroups] = SatCountWidth'(group_done_q);
    counter_inc[CntSolvesDone] = SatCountWidth'(solve_done_q);
    counter_inc[CntStaleEvents] = SatCountWidth'(stale_q);
    counter_inc[CntStatsDone] = SatCountWidth'(stats_done_q);
    counter_inc[CntStatsSkipped] = SatCountWidth'(stats_skipped_q);
    counter_inc[CntBlanked] = SatCountWidth'(blanked_q);
    counter_inc[CntBlankReseeds] = SatCountWidth'(reseed_q);
    counter_inc[CntOutcomeBlanked] = SatCountWidth'(outcome_valid_q && outcome_q == OutcomeBlanked);
  end

  for (genvar i = 0; i < NumCounters; i++) begin : g_counter
    qh_regs_counter #(
        .IncWidth(SatCountWidth)
    ) u_counter (
        .clk  (clk),
        .rst_n(rst_n),
        .inc  (counter_inc[i]),
        .clear(wen && ap_word[9:5] == GroupCounter && ap_word[4:0] == 5'(i)),
        .count(counter_value[i])
    );
  end

  // interrupts
  logic [ NumIrqs-1:0] irq_event;
  logic [ NumIrqs-1:0] irq_clear;
  logic [NumSlots-1:0] stale_set;
  logic [NumSlots-1:0] stale_clear;

  always_comb begin
    irq_event                   = '0;
    irq_event[IrqRingError]     = ring_error_q;
    irq_event[IrqWriteError]    = write_error_q;
    irq_event[IrqStale]         = stale_q;
    irq_event[IrqDrop]          = drop_q;
    irq_event[IrqFrameError]    = frame_err_q;
    irq_event[IrqSolveDone]     = solve_done_q;
    irq_event[IrqWindowTimeout] = window_timeout_q;
  end

  assign irq_clear   = (wen && ap_word == WordIrqStatus) ? ap_data[NumIrqs-1:0] : '0;
  assign stale_set   = stale_q ? NumSlots'(1) << stale_slot_q : '0;
  assign stale_clear = (wen && ap_word == WordStaleSlots) ? ap_data : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status  <= '0;
      irq_enable  <= '0;
      stale_slots <= '0;
      irq         <= 1'b0;
    end else begin
      irq_status  <= (irq_status & ~irq_clear) | irq_event;
      stale_slots <= (stale_slots & ~stale_clear) | stale_set;
      if (wen && ap_word == WordIrqEnable) begin
        irq_enable <= ap_data[NumIrqs-1:0];
      end
      irq <= |(irq_status & irq_enable);
    end
  end

  // copy for the statistics record, each group padded with a zero word to whole pairs
  localparam int unsigned FirstWords = 2 * ((StatsFirstCounters + 1) / 2);
  localparam int unsigned BlankWords = 2 * ((BlankCounters + 1) / 2);
  localparam int unsigned SnapshotWords = FirstWords + BlankWords;

  logic [  NumCounters-1:0][CountWidth-1:0] counter_snapshot;
  logic [SnapshotWords-1:0][CountWidth-1:0] snapshot_words;

  always_ff @(posedge clk) begin
    if (stats_capture) begin
      for (int i = 0; i < NumCounters; i++) begin
        counter_snapshot[i] <= counter_value[i];
      end
    end
  end

  assign snapshot_words = {
    (BlankWords * CountWidth)'(counter_snapshot[NumCounters-1:StatsFirstCounters]),
    (FirstWords * CountWidth)'(counter_snapshot[StatsFirstCounters-1:0])
  };
  assign stats_data = {snapshot_words[{stats_pair, 1'b1}], snapshot_words[{stats_pair, 1'b0}]};

endmodule
