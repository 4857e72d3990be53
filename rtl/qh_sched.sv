module qh_sched
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    qh_mark_if.sched      mark,
    qh_slotmap_if.monitor slotmap,
    qh_close_if.sched     close,
    qh_solve_if.sched     solve_req,
    qh_wproj_if.monitor   commit,
    qh_revert_if.sched    revert,
    qh_sched_csr_if.sched csr
);

  // slot status word fields
  typedef struct packed {
    channel_t channel;
    gen_t gen;
    logic outcome_seen;
    outcome_e last_outcome;
    logic [3:0] fail_count;
    logic active_bank;
    logic window_short;
    logic solving;
    logic close_pending;
    logic start_pending;
    logic window_open;
    logic use_projected;
    logic mapped;
  } status_word_t;

  // ingest samples the marks in the cycle after its boundary, so marks set
  // at a boundary ride on the capture of the spectrum that begins there
  logic [NumSlots-1:0] remap;

  assign remap = mark.boundary ? slotmap.remap : '0;

  // schedule and marks
  logic [NumSlots-1:0] window_open;
  logic [NumSlots-1:0] window_short;
  logic [NumSlots-1:0] closing_short;
  logic                restart;
  logic [        31:0] spectrum;

  qh_sched_window u_window (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (csr.enable),
      .n_int        (csr.n_int),
      .boundary     (mark.boundary),
      .remap        (remap),
      .handover     (mark.handover),
      .carried_start(mark.carried_start),
      .carried_close(mark.carried_close),
      .close_taken  (close.valid),
      .close_slot   (close.info.slot),
      .start_pending(mark.start),
      .close_pending(mark.close),
      .start_new    (mark.start_new),
      .close_new    (mark.close_new),
      .window_open  (window_open),
      .window_short (window_short),
      .closing_short(closing_short),
      .restart      (restart),
      .spectrum     (spectrum)
  );

  // close policy signals
  logic                    close_done;
  logic                    solve_start;
  logic                    outcome_valid;
  logic                    stale;
  logic     [NumSlots-1:0] revert_pulse;
  logic                    busy;
  slot_t                   busy_slot;
  logic     [         3:0] fail_count    [NumSlots];
  outcome_e                last_outcome  [NumSlots];
  logic     [NumSlots-1:0] outcome_seen;

  qh_sched_close u_close (
      .clk              (clk),
      .rst_n            (rst_n),
      .clip_limit       (csr.clip_limit),
      .blank_limit      (csr.blank_limit),
      .stale_limit      (csr.stale_limit),
      .solver_cfg       (csr.solver_cfg),
      .close_valid      (close.valid),
      .close_slot       (close.info.slot),
      .close_gen        (close.info.gen),
      .close_clip_count (close.info.clip_count),
      .close_blank_count(close.info.blank_count),
      .close_done       (close_done),
      .mapped           (slotmap.mapped),
      .channel          (slotmap.channel),
      .gen              (slotmap.gen),
      .remap            (remap),
      .closing_short    (closing_short),
      .solve_start      (solve_start),
      .solve_job        (solve_req.job),
      .solve_reading    (solve_req.reading),
      .commit_done      (commit.commit_done),
      .commit_applied   (commit.commit_applied),
      .outcome_valid    (outcome_valid),
      .outcome_slot     (csr.outcome_slot),
      .outcome          (csr.outcome),
      .stale            (stale),
      .stale_slot       (csr.stale_slot),
      .revert           (revert_pulse),
      .busy             (busy),
      .busy_slot        (busy_slot),
      .solve_remapped   (revert.solve_remapped),
      .fail_count       (fail_count),
      .last_outcome     (last_outcome),
      .outcome_seen     (outcome_seen)
  );

  assign close.done        = rst_n && close_done;
  assign solve_req.start   = rst_n && solve_start;
  assign csr.outcome_valid = rst_n && outcome_valid;
  assign csr.stale         = rst_n && stale;
  assign revert.revert     = rst_n ? revert_pulse : '0;
  assign csr.solver_busy   = busy;

  // status word of a slot
  function automatic status_word_t status_of(slot_t slot);
    return
    '{
        channel: slotmap.channel[slot],
        gen: slotmap.gen[slot],
        outcome_seen: outcome_seen[slot],
        last_outcome: last_outcome[slot],
        fail_count: fail_count[slot],
        active_bank: revert.active_bank[slot],
        window_short: window_short[slot],
        solving: busy && busy_slot == slot,
        close_pending: mark.close[slot],
        start_pending: mark.start[slot],
        window_open: window_open[slot],
        use_projected: revert.use_projected[slot],
        mapped: slotmap.mapped[slot]
    }
    ;
  endfunction

  // status read, one cycle late
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.status_word <= '0;
    end else begin
      csr.status_word <= status_of(csr.status_slot);
    end
  end

  // the record's copy is taken a cycle after the capture strobe, because the
  // latched bank bits of the new spectrum settle only at the end of that cycle
  logic stats_capture_q;
  logic [NumSlots-1:0][31:0] status_snapshot;
  logic [31:0] spectrum_snapshot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stats_capture_q <= 1'b0;
    end else begin
      stats_capture_q <= csr.stats_capture;
    end
  end

  always_ff @(posedge clk) begin
    if (stats_capture_q) begin
      for (int s = 0; s < NumSlots; s++) begin
        status_snapshot[s] <= status_of(slot_t'(s));
      end
      spectrum_snapshot <= spectrum;
    end
  end

  assign csr.stats_status   = status_snapshot[csr.stats_slot];
  assign csr.stats_spectrum = spectrum_snapshot;

endmodule
