interface qh_sched_csr_if;
  import qh_pkg::*;

  logic enable;
  nint_t n_int;
  snap_count_t clip_limit;
  snap_count_t blank_limit;
  logic [3:0] stale_limit;
  solver_cfg_t solver_cfg;

  // one outcome per window close
  logic outcome_valid;
  slot_t outcome_slot;
  outcome_e outcome;

  // slot reached its stale limit
  logic stale;
  slot_t stale_slot;

  // solve start to commit outcome
  logic solver_busy;

  slot_t status_slot;
  logic [31:0] status_word;

  // statistics record capture
  logic stats_capture;
  slot_t stats_slot;
  logic [31:0] stats_status;
  logic [31:0] stats_spectrum;

  modport regs(
      output enable, n_int, clip_limit, blank_limit, stale_limit, solver_cfg, status_slot,
      output stats_capture, stats_slot,
      input outcome_valid, outcome_slot, outcome, stale, stale_slot, solver_busy, status_word,
      input stats_status, stats_spectrum
  );
  modport sched(
      input enable, n_int, clip_limit, blank_limit, stale_limit, solver_cfg, status_slot,
      input stats_capture, stats_slot,
      output outcome_valid, outcome_slot, outcome, stale, stale_slot, solver_busy, status_word,
      output stats_status, stats_spectrum
  );
endinterface
