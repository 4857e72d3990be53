module tb_qh_sched;
  import qh_pkg::*;

  localparam int unsigned Seed = 32'd20240611;
  localparam int unsigned WatchdogCycles = 600000;
  localparam int unsigned ReadCycles = 33;
  localparam int unsigned ReadDelay = 2;

  typedef struct {
    int first;
    int last;
  } window_t;

  typedef struct {
    close_info_t info;
    bit solved;
  } sent_close_t;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  qh_mark_if mark ();
  qh_slotmap_if slotmap ();
  qh_close_if close ();
  qh_solve_if solve_req ();
  qh_wproj_if wproj ();
  qh_revert_if revert ();
  qh_sched_csr_if csr ();

  qh_sched u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .mark     (mark),
      .slotmap  (slotmap),
      .close    (close),
      .solve_req(solve_req),
      .commit   (wproj),
      .revert   (revert),
      .csr      (csr)
  );

  // stimulus knobs, changed only on the falling edge
  bit run_boundaries;
  int gap_min;
  int gap_max;
  int short_gap_pct;
  int abort_pct;
  int acm_busy_pct;
  int clip_pct;
  int blank_pct;
  int commit_latency;
  bit acm_wait_done;
  bit check_order;
  bit [NumSlots-1:0] table_request_valid;
  bit [NumSlots-1:0] table_request_map;
  channel_t table_request_channel[NumSlots];
  bit sweep_request;
  bit [NumSlots-1:0] use_seen;
  bit [NumSlots-1:0] bank_seen;
  bit sweep_busy;

  // table as driven
  bit [NumSlots-1:0] tb_mapped;
  channel_t tb_channel[NumSlots];
  gen_t tb_gen[NumSlots];

  // reference model state
  int cycle;
  int boundary_count;
  int latch_boundary;
  bit latch_now;
  bit latch_handover;
  bit latch_enable;
  nint_t latch_n_int;
  int gap_left;
  int last_gap;

  bit model_running;
  bit model_restart_request;
  bit enable_prev;
  int model_restart_at;
  int model_n;
  int model_p;
  nint_t model_n_active;
  bit [NumSlots-1:0] exp_start;
  bit [NumSlots-1:0] exp_close;
  bit [NumSlots-1:0] exp_start_new;
  bit [NumSlots-1:0] exp_close_new;
  bit [NumSlots-1:0] open_window;
  int window_first[NumSlots];
  window_t closing[NumSlots][$];
  int remap_log[NumSlots][$];

  // ingest and acm models
  bit capturing;
  bit capture_aborted;
  int capture_cycles;
  bit [NumSlots-1:0] capture_start;
  bit [NumSlots-1:0] capture_close;
  bit [NumSlots-1:0] capture_valid;
  bit [NumSlots-1:0] capture_clip;
  bit [NumSlots-1:0] capture_blank;
  gen_t capture_gen[NumSlots];
  bit done_half;
  bit [NumSlots-1:0] done_start;
  bit [NumSlots-1:0] done_close;
  bit [NumSlots-1:0] done_valid;
  bit [NumSlots-1:0] done_clip;
  bit [NumSlots-1:0] done_blank;
  gen_t done_gen[NumSlots];
  bit acm_window[NumSlots];
  gen_t acm_gen[NumSlots];
  int acm_count[NumSlots];
  int acm_clip[NumSlots];
  int acm_blank[NumSlots];
  close_info_t close_queue[$];
  sent_close_t sent_closes[$];
  int close_spacing;
  int closes_sent;
  int dones_seen;

  // solve, read and commit models
  bit model_busy;
  slot_t model_busy_slot;
  gen_t model_busy_gen;
  bit busy_remapped;
  int read_start_at;
  int read_end_at;
  int commit_at;
  bit expect_outcome;
  slot_t expect_slot;
  outcome_e expect_kind;
  bit expect_start;
  solve_job_t expect_job;
  bit [NumSlots-1:0] decision_mapped;
  bit [NumSlots-1:0] remap_now;
  bit [NumSlots-1:0] remap_prev;
  int fail_count[NumSlots];
  outcome_e last_outcome[NumSlots];
  bit outcome_seen[NumSlots];

  // statistics per phase
  int outcome_total[6];
  int stale_total[NumSlots];
  int short_closes[NumSlots];
  int first_spectrum_closes[NumSlots];
  int first_spectrum_short[NumSlots];
  int last_close_slot;
  int pending_kept;
  int renewed_kept;
  int sweep_slot;
  int sweep_stage;
  int same_gen_short;
  int same_gen_discarded;
  int all_blanked_closes;
  int clipped_and_blanked;
  int at_blank_limit;

  function automatic int roll(int pct);
    return int'($urandom_range(99, 0)) < pct;
  endfunction

  // any remap after the window's first boundary, up to the present one
  function automatic bit remapped_after(int slot, int first);
    foreach (remap_log[slot][i]) begin
      if (remap_log[slot][i] > first) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit window_short(int slot, window_t window);
    foreach (remap_log[slot][i]) begin
      if (remap_log[slot][i] > window.first && remap_log[slot][i] <= window.last) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // schedule reference, written from the window definition
  task automatic schedule_step(int boundary_index);
    int spectrum;
    int offset;
    if (!latch_enable) begin
      model_running = 1'b0;
    end
    if (latch_enable && (model_restart_request || latch_n_int != model_n_active)) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (open_window[s]) begin
          exp_start[s]   = 1'b0;
          open_window[s] = 1'b0;
        end
      end
      model_restart_request = 1'b0;
      model_running = 1'b1;
      model_restart_at = boundary_index;
      model_n_active = latch_n_int;
      model_n = int'(latch_n_int);
      model_p = model_n / NumSlots;
      last_close_slot = -1;
    end
    if (!model_running) return;
    spectrum = boundary_index - model_restart_at;
    for (int s = 0; s < NumSlots; s++) begin
      offset = spectrum - s * model_p;
      if (offset >= 0 && offset % model_n == 0) begin
        exp_start[s] = 1'b1;
        exp_start_new[s] = 1'b1;
        open_window[s] = 1'b1;
        window_first[s] = boundary_index;
      end
      if (offset + 1 >= model_n && (offset + 1) % model_n == 0 && open_window[s]) begin
        exp_close[s] = 1'b1;
        exp_close_new[s] = 1'b1;
        open_window[s] = 1'b0;
        closing[s].push_back('{first: window_first[s], last: boundary_index});
      end
    end
  endtask

  // acm: a close with a start goes first, a blanked snapshot only counts
  task automatic acm_close(int s);
    close_info_t info;
    info = '0;
    info.slot = slot_t'(s);
    info.gen = acm_gen[s];
    info.snap_count = snap_count_t'(acm_count[s]);
    info.clip_count = snap_count_t'(acm_clip[s]);
    info.blank_count = snap_count_t'(acm_blank[s]);
    if (acm_count[s] == 0 && acm_blank[s] != 0) all_blanked_closes++;
    close_queue.push_back(info);
    acm_window[s] = 1'b0;
  endtask

  task automatic acm_take_half();
    for (int s = 0; s < NumSlots; s++) begin
      if (done_close[s] && done_start[s]) acm_close(s);
      if (done_start[s]) begin
        acm_window[s] = 1'b1;
        acm_gen[s] = done_gen[s];
        acm_count[s] = 0;
        acm_clip[s] = 0;
        acm_blank[s] = 0;
      end
      if (done_valid[s] && acm_window[s]) begin
        if (done_blank[s]) begin
          acm_blank[s]++;
        end else begin
          acm_count[s]++;
          if (done_clip[s]) acm_clip[s]++;
        end
      end
      if (done_close[s] && !done_start[s]) acm_close(s);
    end
  endtask

  // outcome seen at the port, decided one cycle earlier
  task automatic take_outcome(slot_t slot, outcome_e kind);
    int base;
    bit raise;
    outcome_total[kind]++;
    last_outcome[slot] = kind;
    outcome_seen[slot] = 1'b1;
    raise = kind != OutcomeUnmapped && kind != OutcomeSolved && decision_mapped[slot] &&
        !remap_prev[slot];
    base = fail_count[slot];
    if (raise) begin
      fail_count[slot] = base == 15 ? 15 : base + 1;
    end
    if (raise && csr.stale_limit != 0 && fail_count[slot] == int'(csr.stale_limit) &&
        base != int'(csr.stale_limit)) begin
      if (!csr.stale || csr.stale_slot != slot || revert.revert != NumSlots'(1) << slot) begin
        $fatal(1, "cycle %0d: stale expected for slot %0d", cycle, slot);
      end
      stale_total[slot]++;
    end else if (csr.stale || revert.revert != '0) begin
      $fatal(1, "cycle %0d: unexpected stale event", cycle);
    end
  endtask

  // main model, one pass a cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      mark.boundary <= 1'b0;
      mark.handover <= 1'b0;
      mark.carried_start <= '0;
      mark.carried_close <= '0;
      slotmap.remap <= '0;
      close.valid <= 1'b0;
      close.info <= '0;
      solve_req.reading <= 1'b0;
      wproj.commit_done <= 1'b0;
      wproj.commit_applied <= 1'b0;
      wproj.commit_req <= 1'b0;
      wproj.commit_slot <= '0;
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      remap_prev = remap_now;
      remap_now  = slotmap.remap;

      // a remap of the solving slot after its close voids the commit
      if (model_busy) begin
        if (revert.solve_remapped !== busy_remapped) begin
          $fatal(1, "cycle %0d: solve_remapped %0b, expected %0b", cycle, revert.solve_remapped,
                 busy_remapped);
        end
        if (remap_now[model_busy_slot]) busy_remapped = 1'b1;
      end

      // outcome and solve start of a close taken last cycle
      if (csr.outcome_valid) begin
        if (expect_outcome) begin
          if (csr.outcome_slot != expect_slot || csr.outcome != expect_kind) begin
            $fatal(1, "cycle %0d: outcome slot %0d kind %0d, expected slot %0d kind %0d", cycle,
                   csr.outcome_slot, csr.outcome, expect_slot, expect_kind);
          end
        end else begin
          $fatal(1, "cycle %0d: outcome for slot %0d without a close", cycle, csr.outcome_slot);
        end
        take_outcome(csr.outcome_slot, csr.outcome);
      end else begin
        if (expect_outcome) $fatal(1, "cycle %0d: close without an outcome", cycle);
        if (csr.stale || revert.revert != '0) $fatal(1, "cycle %0d: stale without outcome", cycle);
      end
      if (solve_req.start != expect_start) begin
        $fatal(1, "cycle %0d: solve start %0b, expected %0b", cycle, solve_req.start, expect_start);
      end
      if (expect_start && solve_req.job != expect_job) begin
        $fatal(1, "cycle %0d: solve job differs", cycle);
      end
      expect_outcome = 1'b0;
      expect_start   = 1'b0;
      if (csr.solver_busy != model_busy) begin
        $fatal(1, "cycle %0d: solver busy %0b, expected %0b", cycle, csr.solver_busy, model_busy);
      end

      // releases come in close order, a solved one after its rows are read
      if (close.done) begin
        if (sent_closes.size() == 0) $fatal(1, "cycle %0d: release without a close", cycle);
        if (sent_closes[0].solved && cycle <= read_end_at) begin
          $fatal(1, "cycle %0d: release before the solver read the rows", cycle);
        end
        void'(sent_closes.pop_front());
        dones_seen++;
      end

      // failure counts drop on a remap and on an applied commit
      for (int s = 0; s < NumSlots; s++) begin
        if (remap_now[s]) fail_count[s] = 0;
      end
      decision_mapped = tb_mapped;

      // enable edge for the restart rule
      if (csr.enable && !enable_prev) model_restart_request = 1'b1;
      enable_prev   = csr.enable;

      // Marks are latched the cycle after a boundary. The hand-over at that
      // boundary cleared its carried marks in the same cycle as the new marks
      // were set, and a mark set again there is kept for the new capture.
      exp_start_new = '0;
      exp_close_new = '0;
      if (latch_now) begin
        if (latch_handover) begin
          exp_start &= ~mark.carried_start;
          exp_close &= ~mark.carried_close;
        end else if ((exp_start | exp_close) != '0) begin
          pending_kept++;
        end
        schedule_step(latch_boundary);
      end
      if (mark.start != exp_start || mark.close != exp_close) begin
        $fatal(1, "cycle %0d: marks start %h close %h, expected %h %h", cycle, mark.start,
               mark.close, exp_start, exp_close);
      end
      if (mark.start_new != exp_start_new || mark.close_new != exp_close_new) begin
        $fatal(1, "cycle %0d: new marks start %h close %h, expected %h %h", cycle, mark.start_new,
               mark.close_new, exp_start_new, exp_close_new);
      end
      if (latch_now) begin
        if (capturing) begin
          capture_start = mark.start & ~(latch_handover ? mark.carried_start & ~mark.start_new : '0);
          capture_close = mark.close & ~(latch_handover ? mark.carried_close & ~mark.close_new : '0);
          capture_valid = tb_mapped;
          for (int s = 0; s < NumSlots; s++) begin
            capture_gen[s]   = tb_gen[s];
            capture_clip[s]  = roll(clip_pct);
            capture_blank[s] = blank_pct != 0 && roll(blank_pct);
          end
          if (latch_handover && (mark.carried_start & mark.start_new) != '0) renewed_kept++;
        end
        latch_now = 1'b0;
      end
      if (capturing) capture_cycles++;

      // the unit samples this boundary and its hand-over at this edge
      if (mark.boundary) begin
        latch_now = 1'b1;
        latch_boundary = boundary_count;
        latch_handover = mark.handover;
        latch_enable = csr.enable;
        latch_n_int = csr.n_int;
      end

      // close decision reference
      if (close.valid) begin
        window_t window;
        slot_t slot;
        outcome_e kind;
        slot = close.info.slot;
        if (closing[slot].size() == 0)
          $fatal(1, "cycle %0d: close of slot %0d not due", cycle, slot);
        window = closing[slot].pop_front();
        if (!tb_mapped[slot]) begin
          kind = OutcomeUnmapped;
        end else if (remapped_after(slot, window.first)) begin
          kind = OutcomeShort;
          short_closes[slot]++;
          if (close.info.gen == tb_gen[slot]) same_gen_short++;
        end else if (close.info.clip_count > csr.clip_limit) begin
          kind = OutcomeClipped;
          if (close.info.blank_count > csr.blank_limit) clipped_and_blanked++;
        end else if (close.info.blank_count > csr.blank_limit) begin
          kind = OutcomeBlanked;
        end else if (model_busy) begin
          kind = OutcomeOverrun;
        end else begin
          kind = OutcomeSolved;
        end
        if (close.info.blank_count == csr.blank_limit && kind == OutcomeSolved) at_blank_limit++;
        if (remap_log[slot].size() != 0 && window.first == remap_log[slot][$]) begin
          first_spectrum_closes[slot]++;
          if (kind == OutcomeShort) first_spectrum_short[slot]++;
        end
        if (window.first > model_restart_at) begin
          if (check_order && last_close_slot >= 0 &&
              int'(slot) != (last_close_slot + 1) % NumSlots) begin
            $fatal(1, "cycle %0d: close of slot %0d after slot %0d", cycle, slot, last_close_slot);
          end
          last_close_slot = int'(slot);
        end
        expect_outcome = 1'b1;
        expect_slot = slot;
        expect_kind = kind;
        sent_closes.push_back('{info: close.info, solved: kind == OutcomeSolved});
        if (kind == OutcomeSolved) begin
          expect_start = 1'b1;
          expect_job = '{
              slot: slot,
              gen: close.info.gen,
              channel: tb_channel[slot],
              loaded: 1'b1,
              cfg: csr.solver_cfg
          };
          model_busy = 1'b1;
          model_busy_slot = slot;
          model_busy_gen = close.info.gen;
          busy_remapped = 1'b0;
          read_start_at = cycle + 1 + ReadDelay;
          read_end_at = read_start_at + ReadCycles;
          commit_at = cycle + 1 + commit_latency;
        end
      end

      // solver reads its rows, then commits
      solve_req.reading <= (cycle + 1 >= read_start_at) && (cycle + 1 < read_end_at);
      wproj.commit_done <= 1'b0;
      wproj.commit_applied <= 1'b0;
      if (wproj.commit_done) begin
        model_busy = 1'b0;
      end
      if (model_busy && cycle + 1 == commit_at) begin
        wproj.commit_done <= 1'b1;
        wproj.commit_slot <= model_busy_slot;
        wproj.commit_applied <= tb_mapped[model_busy_slot] && !busy_remapped;
        if (busy_remapped && tb_gen[model_busy_slot] == model_busy_gen) same_gen_discarded++;
      end
      if (wproj.commit_done && wproj.commit_applied) begin
        fail_count[wproj.commit_slot] = 0;
      end

      // present the next close
      close.valid <= 1'b0;
      if (close.valid) begin
        closes_sent++;
        close_spacing = int'($urandom_range(3, 1));
      end else if (close_spacing > 0) begin
        close_spacing--;
      end
      if (!close.valid && close_spacing == 0 && close_queue.size() != 0 &&
          (!acm_wait_done || closes_sent == dones_seen)) begin
        close.valid <= 1'b1;
        close.info  <= close_queue.pop_front();
      end

      // boundary generator and slot table
      mark.boundary <= 1'b0;
      mark.handover <= 1'b0;
      slotmap.remap <= '0;
      if (run_boundaries && gap_left == 0) begin
        bit [NumSlots-1:0] remap;
        remap = '0;
        boundary_count++;
        for (int s = 0; s < NumSlots; s++) begin
          if (table_request_valid[s] &&
              (tb_mapped[s] != table_request_map[s] ||
               (table_request_map[s] && tb_channel[s] != table_request_channel[s]))) begin
            remap[s] = 1'b1;
            tb_mapped[s] = table_request_map[s];
            tb_channel[s] = table_request_channel[s];
            tb_gen[s] = tb_gen[s] + 1'b1;
            remap_log[s].push_back(boundary_count);
          end
        end
        table_request_valid = '0;
        mark.boundary <= 1'b1;

        // finish the capture, hand over with the boundary, start the next
        if (capturing && !capture_aborted && capture_cycles >= 3) begin
          done_half  = 1'b1;
          done_start = capture_start;
          done_close = capture_close;
          done_valid = capture_valid;
          done_clip  = capture_clip;
          done_blank = capture_blank;
          done_gen   = capture_gen;
        end
        capturing = 1'b0;
        if (done_half && roll(acm_busy_pct)) begin
          // acm still busy: no capture, the half waits
        end else begin
          if (done_half) begin
            mark.handover <= 1'b1;
            mark.carried_start <= done_start;
            mark.carried_close <= done_close;
            acm_take_half();
            done_half = 1'b0;
          end
          capturing = 1'b1;
          capture_aborted = roll(abort_pct);
          capture_cycles = 0;
          capture_start = '0;
          capture_close = '0;
        end
        slotmap.remap <= remap;
        if (roll(short_gap_pct)) begin
          gap_left = int'($urandom_range(1, 0));
        end else begin
          gap_left = int'($urandom_range(gap_max, gap_min));
        end
      end else if (gap_left > 0) begin
        gap_left--;
      end
      for (int s = 0; s < NumSlots; s++) begin
        slotmap.mapped[s]  <= tb_mapped[s];
        slotmap.channel[s] <= tb_channel[s];
        slotmap.gen[s]     <= tb_gen[s];
      end

      // status sweep, two cycles from index to word
      if (sweep_request && !sweep_busy) begin
        sweep_busy  = 1'b1;
        sweep_slot  = 0;
        sweep_stage = 0;
      end
      if (sweep_busy) begin
        if (sweep_stage >= 2) begin
          int s;
          logic [31:0] word;
          s = sweep_slot - 2;
          word = {
            tb_channel[s],
            tb_gen[s],
            outcome_seen[s],
            last_outcome[s],
            4'(fail_count[s]),
            bank_seen[s],
            open_window[s] ? window_short(
              s, '{first: window_first[s], last: boundary_count}
            ) : csr.status_word[6],
            model_busy && model_busy_slot == slot_t'(s),
            exp_close[s],
            exp_start[s],
            open_window[s],
            use_seen[s],
            tb_mapped[s]
          };
          if (!tb_mapped[s]) word[31:24] = csr.status_word[31:24];
          if (csr.status_word != word) begin
            $fatal(1, "cycle %0d: status of slot %0d is %h, expected %h", cycle, s,
                   csr.status_word, word);
          end
        end
        if (sweep_slot < NumSlots) csr.status_slot <= slot_t'(sweep_slot);
        sweep_slot++;
        sweep_stage++;
        if (sweep_slot == NumSlots + 2) sweep_busy = 1'b0;
      end

      // bank bits change at random, and a word shows them as they were in
      // the cycle after its index
      use_seen  = revert.use_projected;
      bank_seen = revert.active_bank;
      if (roll(10)) begin
        revert.use_projected <= $urandom();
        revert.active_bank   <= $urandom();
      end
    end
  end

  // watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no result after %0d cycles", WatchdogCycles);
  end

  task automatic wait_spectra(int count);
    int target;
    target = boundary_count + count;
    while (boundary_count < target) @(negedge clk);
  endtask

  task automatic settle();
    @(negedge clk);
    run_boundaries = 1'b0;
    while (latch_now || close_queue.size() != 0 || closes_sent != dones_seen || model_busy ||
           close.valid)
      @(negedge clk);
    repeat (40) @(negedge clk);
  endtask

  // wait until the mark for the next spectrum has just been set
  task automatic wait_start_issued(int slot);
    bit previous;
    previous = exp_start[slot];
    forever begin
      @(negedge clk);
      if (exp_start[slot] && !previous) break;
      previous = exp_start[slot];
    end
  endtask

  // wait for a quiet point just before the boundary that begins the slot's
  // next window, less `early` spectra
  task automatic wait_before_start(int slot, int early);
    int target;
    int offset;
    target = boundary_count + 2 + early;
    forever begin
      offset = target - model_restart_at - slot * model_p;
      if (offset >= 0 && offset % model_n == 0) break;
      target++;
    end
    target -= early;
    while (boundary_count < target - 1) @(negedge clk);
    quiet_point();
    if (boundary_count != target - 1) $fatal(1, "missed the boundary before %0d", target);
  endtask

  task automatic sweep();
    @(negedge clk);
    sweep_request = 1'b1;
    @(negedge clk);
    sweep_request = 1'b0;
    while (sweep_busy) @(negedge clk);
  endtask

  task automatic clear_stats();
    foreach (outcome_total[i]) outcome_total[i] = 0;
    foreach (short_closes[s]) begin
      short_closes[s] = 0;
      first_spectrum_closes[s] = 0;
      first_spectrum_short[s] = 0;
    end
    pending_kept = 0;
    renewed_kept = 0;
    same_gen_short = 0;
    same_gen_discarded = 0;
    all_blanked_closes = 0;
    clipped_and_blanked = 0;
    at_blank_limit = 0;
  endtask

  // a table change for one slot, taken at the next boundary
  task automatic request_table(int slot, bit map, channel_t channel);
    table_request_valid[slot] = 1'b1;
    table_request_map[slot] = map;
    table_request_channel[slot] = channel;
  endtask

  // a new channel for the slot at each of the next boundaries
  task automatic remap_each_boundary(int slot, int count);
    for (int i = 0; i < count; i++) begin
      request_table(slot, 1'b1, tb_channel[slot] == 8'd250 ? 8'd251 : 8'd250);
      wait_spectra(1);
    end
  endtask

  task automatic resume();
    @(negedge clk);
    run_boundaries = 1'b1;
  endtask

  // change a register in the middle of a spectrum, clear of the boundary pipeline
  task automatic quiet_point();
    do @(negedge clk); while (!(gap_left >= 3 && !latch_now && !mark.boundary));
  endtask

  // model and stimulus state, set while the design is in reset
  task automatic model_init();
    run_boundaries = 1'b0;
    gap_min = 8;
    gap_max = 12;
    short_gap_pct = 0;
    abort_pct = 0;
    acm_busy_pct = 0;
    clip_pct = 0;
    blank_pct = 0;
    commit_latency = 60;
    acm_wait_done = 1'b1;
    check_order = 1'b1;
    table_request_valid = '0;
    sweep_request = 1'b0;
    sweep_busy = 1'b0;
    gap_left = 0;
    latch_now = 1'b0;
    boundary_count = 0;
    closes_sent = 0;
    dones_seen = 0;
    close_spacing = 0;
    model_busy = 1'b0;
    busy_remapped = 1'b0;
    read_start_at = 0;
    read_end_at = 0;
    commit_at = 0;
    expect_outcome = 1'b0;
    expect_start = 1'b0;
    model_running = 1'b0;
    model_restart_request = 1'b0;
    model_n_active = '0;
    enable_prev = 1'b0;
    exp_start = '0;
    exp_close = '0;
    open_window = '0;
    capturing = 1'b0;
    done_half = 1'b0;
    remap_now = '0;
    remap_prev = '0;
    last_close_slot = -1;
    for (int s = 0; s < NumSlots; s++) begin
      tb_mapped[s] = 1'b1;
      tb_channel[s] = channel_t'(8 * s + 3);
      tb_gen[s] = gen_t'($urandom());
      fail_count[s] = 0;
      outcome_seen[s] = 1'b0;
      last_outcome[s] = OutcomeSolved;
      stale_total[s] = 0;
      acm_window[s] = 1'b0;
      acm_blank[s] = 0;
    end
    csr.enable = 1'b0;
    csr.n_int = 15'd1024;
    csr.clip_limit = 15'h7fff;
    csr.blank_limit = 15'h7fff;
    csr.stale_limit = 4'd0;
    csr.solver_cfg = solver_cfg_t'({$urandom(), $urandom()});
    csr.status_slot = '0;
    csr.stats_capture = 1'b0;
    csr.stats_slot = '0;
    revert.use_projected = $urandom();
    revert.active_bank = $urandom();
    wproj.commit_req = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      closing[s].delete();
      remap_log[s].delete();
    end
    close_queue.delete();
    sent_closes.delete();
    model_restart_at = 0;
    clear_stats();
  endtask

  int   wrap_slot;
  gen_t wrap_gen;

  initial begin
    void'($urandom(Seed));
    rst_n = 1'b0;
    model_init();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    clear_stats();

    // N_int 1024: every slot closes in order, every close solved, clip count at the limit
    clip_pct = 100;
    csr.clip_limit = 15'd1024;
    resume();
    wait_spectra(3);
    quiet_point();
    csr.enable = 1'b1;
    wait_spectra(2 * 1024 + 64);
    settle();
    if (outcome_total[OutcomeSolved] < NumSlots || outcome_total[OutcomeSolved] !=
        outcome_total[0] + outcome_total[1] + outcome_total[2] + outcome_total[3] +
        outcome_total[4] + outcome_total[5]) begin
      $fatal(1, "N_int 1024: %0d solved closes", outcome_total[OutcomeSolved]);
    end
    sweep();
    $display("N_int 1024: %0d closes solved", outcome_total[OutcomeSolved]);

    // N_int 1120 restarts the schedule at the boundary after slot 0's start,
    // where the hand-over carries slot 0's old start mark, and discards every
    // open window
    clear_stats();
    clip_pct = 0;
    csr.clip_limit = 15'h7fff;
    resume();
    wait_start_issued(0);
    csr.n_int = 15'd1120;
    wait_spectra(2);
    short_gap_pct = 2;
    wait_spectra(2 * 1120 + 80);
    settle();
    if (outcome_total[OutcomeShort] != 0 || outcome_total[OutcomeSolved] < NumSlots) begin
      $fatal(1, "N_int 1120: %0d short, %0d solved", outcome_total[OutcomeShort],
             outcome_total[OutcomeSolved]);
    end
    if (renewed_kept == 0) $fatal(1, "N_int 1120: slot 0's new start mark was not captured");
    $display("N_int 1120: %0d solved, open windows dropped without an outcome",
             outcome_total[OutcomeSolved]);
    $display("N_int 1120: new start captured beside its carried mark %0d times", renewed_kept);

    // remaps in the middle of windows, at a window's first spectrum, and after a close mark
    clear_stats();
    check_order = 1'b0;
    resume();
    wait_spectra(5 * 35 + 500);
    quiet_point();
    request_table(5, 1'b1, 8'd200);
    request_table(9, 1'b0, tb_channel[9]);
    wait_spectra(300);
    quiet_point();
    request_table(9, 1'b1, 8'd201);
    wait_spectra(100);
    short_gap_pct = 0;
    wait_before_start(12, 0);
    request_table(12, 1'b1, 8'd202);
    wait_before_start(14, 1);
    request_table(14, 1'b1, 8'd203);
    wait_spectra(1200);
    settle();
    if (short_closes[5] == 0 || short_closes[9] == 0 || short_closes[14] == 0) begin
      $fatal(1, "remap: no short close for slots 5, 9 and 14");
    end
    if (first_spectrum_closes[12] == 0 || first_spectrum_short[12] != 0) begin
      $fatal(1, "remap at the first spectrum: %0d closes, %0d short", first_spectrum_closes[12],
             first_spectrum_short[12]);
    end
    $display("remap: %0d short, %0d unmapped, %0d solved", outcome_total[OutcomeShort],
             outcome_total[OutcomeUnmapped], outcome_total[OutcomeSolved]);

    // a solver slower than the close spacing gives overruns
    clear_stats();
    commit_latency = 3 * 35 * 10;
    acm_wait_done  = 1'b0;
    resume();
    wait_spectra(600);
    settle();
    if (outcome_total[OutcomeOverrun] == 0) $fatal(1, "busy solver: no overrun");
    $display("busy solver: %0d overrun, %0d solved", outcome_total[OutcomeOverrun],
             outcome_total[OutcomeSolved]);

    // lost spectra and missing hand-overs keep the marks pending
    clear_stats();
    commit_latency = 60;
    abort_pct = 15;
    acm_busy_pct = 30;
    short_gap_pct = 5;
    resume();
    wait_spectra(1400);
    for (int i = 0; i < 6; i++) begin
      wait_start_issued(3 + i);
      csr.n_int = (i % 2 == 0) ? 15'd1056 : 15'd1120;
      wait_spectra(int'($urandom_range(300, 40)));
    end
    wait_spectra(1200);
    settle();
    if (pending_kept == 0) $fatal(1, "missing hand-over: no mark was kept pending");
    $display("missing hand-over: marks kept pending at %0d boundaries, %0d solved", pending_kept,
             outcome_total[OutcomeSolved]);

    // 256 remaps give a slot its old generation back: after a close mark while the
    // acm holds its half, the close is short, and during a solve, the commit is void
    clear_stats();
    commit_latency = 60;
    abort_pct = 0;
    short_gap_pct = 0;
    gap_min = 4;
    gap_max = 6;
    acm_busy_pct = 100;
    resume();
    while (exp_close == '0) @(negedge clk);
    wrap_slot = 0;
    while (!exp_close[wrap_slot]) wrap_slot++;
    wrap_gen = tb_gen[wrap_slot];
    remap_each_boundary(wrap_slot, 256);
    if (tb_gen[wrap_slot] != wrap_gen) $fatal(1, "wrap: generation did not come back");
    acm_busy_pct = 0;
    wait_spectra(8);
    commit_latency = 4000;
    while (model_busy) @(negedge clk);
    while (!model_busy) @(negedge clk);
    wrap_slot = model_busy_slot;
    remap_each_boundary(wrap_slot, 256);
    settle();
    if (same_gen_short == 0 || same_gen_discarded == 0) begin
      $fatal(1, "wrap: %0d short closes and %0d void commits with the generation back",
             same_gen_short, same_gen_discarded);
    end
    $display("wrap: %0d short closes and %0d void commits with the generation back",
             same_gen_short, same_gen_discarded);
    commit_latency = 60;

    // stale limit 3 with 8 mapped and 24 unmapped slots, and a restart on the way
    clear_stats();
    abort_pct = 0;
    acm_busy_pct = 0;
    short_gap_pct = 0;
    gap_min = 5;
    gap_max = 7;
    acm_wait_done = 1'b1;
    for (int s = 0; s < NumSlots; s++) begin
      request_table(s, s < 8, s < 8 ? channel_t'(8 * s + 100) : tb_channel[s]);
    end
    foreach (stale_total[s]) stale_total[s] = 0;
    csr.clip_limit = 15'd0;
    clip_pct = 100;
    csr.stale_limit = 4'd3;
    resume();
    wait_spectra(4);
    quiet_point();
    csr.n_int = 15'd1024;
    wait_spectra(1500);
    quiet_point();
    csr.enable = 1'b0;
    wait_spectra(40);
    quiet_point();
    csr.enable = 1'b1;
    wait_spectra(3 * 1024 + 300);
    settle();
    for (int s = 0; s < NumSlots; s++) begin
      if (s < 8 && stale_total[s] == 0) $fatal(1, "stale: mapped slot %0d never went stale", s);
      if (s >= 8 && stale_total[s] != 0) $fatal(1, "stale: unmapped slot %0d went stale", s);
    end
    sweep();
    $display("stale: %0d clipped, %0d unmapped, %0d short", outcome_total[OutcomeClipped],
             outcome_total[OutcomeUnmapped], outcome_total[OutcomeShort]);

    // limit 15: the count stops at 15 and fires once; a limit written below the count fires nothing
    clear_stats();
    foreach (stale_total[s]) stale_total[s] = 0;
    csr.stale_limit = 4'd15;
    resume();
    wait_spectra(18 * 1024);
    settle();
    for (int s = 0; s < 8; s++) begin
      if (stale_total[s] != 1 || fail_count[s] != 15) begin
        $fatal(1, "limit 15: slot %0d has %0d stale events and count %0d", s, stale_total[s],
               fail_count[s]);
      end
    end
    csr.stale_limit = 4'd3;
    resume();
    wait_spectra(2 * 1024 + 64);
    settle();
    for (int s = 0; s < 8; s++) begin
      if (stale_total[s] != 1) $fatal(1, "limit 3 below the count: slot %0d fired", s);
    end
    sweep();
    $display("limit 15 and then 3: one stale event per slot, %0d clipped",
             outcome_total[OutcomeClipped]);

    // disabled: no marks; enabled again: restart
    clear_stats();
    resume();
    quiet_point();
    csr.enable = 1'b0;
    wait_spectra(300);
    quiet_point();
    csr.enable = 1'b1;
    wait_spectra(200);
    settle();
    sweep();

    if (closes_sent != dones_seen) $fatal(1, "%0d closes, %0d releases", closes_sent, dones_seen);

    // reset in mid-traffic, then a boundary in the first cycle after it
    clear_stats();
    commit_latency = 3 * 35 * 10;
    resume();
    wait_spectra(500);
    wait_start_issued(4);
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    model_init();
    csr.enable = 1'b1;
    run_boundaries = 1'b1;
    rst_n = 1'b1;
    wait_spectra(2 * 1024 + 64);
    settle();
    if (outcome_total[OutcomeSolved] < NumSlots) begin
      $fatal(1, "after reset: %0d solved closes", outcome_total[OutcomeSolved]);
    end
    $display("reset in traffic: %0d closes solved after it", outcome_total[OutcomeSolved]);

    // blanked snapshots beside clipped ones, about half of the windows over
    // each limit, where the clip rule goes first
    clear_stats();
    commit_latency = 60;
    gap_min = 4;
    gap_max = 6;
    clip_pct = 5;
    csr.clip_limit = 15'd41;
    blank_pct = 20;
    csr.blank_limit = 15'd205;
    resume();
    wait_spectra(3 * 1024 + 64);
    settle();
    if (outcome_total[OutcomeBlanked] == 0 || outcome_total[OutcomeClipped] == 0 ||
        outcome_total[OutcomeSolved] == 0 || clipped_and_blanked == 0) begin
      $fatal(1, "blanked beside clipped: %0d blanked, %0d clipped (%0d over both), %0d solved",
             outcome_total[OutcomeBlanked], outcome_total[OutcomeClipped], clipped_and_blanked,
             outcome_total[OutcomeSolved]);
    end
    sweep();
    $display("blanked beside clipped: %0d blanked, %0d clipped (%0d over both), %0d solved",
             outcome_total[OutcomeBlanked], outcome_total[OutcomeClipped], clipped_and_blanked,
             outcome_total[OutcomeSolved]);

    // fully blanked windows under a limit one below their count, stale limit 2
    clear_stats();
    foreach (stale_total[s]) stale_total[s] = 0;
    clip_pct = 0;
    csr.clip_limit = 15'h7fff;
    blank_pct = 100;
    csr.blank_limit = 15'd1023;
    csr.stale_limit = 4'd2;
    resume();
    wait_spectra(3 * 1024 + 64);
    settle();
    for (int s = 0; s < NumSlots; s++) begin
      if (stale_total[s] != 1)
        $fatal(1, "fully blanked: slot %0d went stale %0d times", s, stale_total[s]);
    end
    if (outcome_total[OutcomeBlanked] < 2 * NumSlots || all_blanked_closes <
        outcome_total[OutcomeBlanked]) begin
      $fatal(1, "fully blanked: %0d blanked outcomes, %0d fully blanked closes",
             outcome_total[OutcomeBlanked], all_blanked_closes);
    end
    sweep();
    $display("fully blanked, limit below: %0d blanked, %0d solved, one stale event per slot",
             outcome_total[OutcomeBlanked], outcome_total[OutcomeSolved]);

    // the same windows with the limit at their count, then above it
    clear_stats();
    csr.stale_limit = 4'd0;
    csr.blank_limit = 15'd1024;
    resume();
    wait_spectra(1024 + 64);
    settle();
    if (outcome_total[OutcomeBlanked] != 0 || at_blank_limit < NumSlots) begin
      $fatal(1, "fully blanked, limit at the count: %0d blanked, %0d solved at the limit",
             outcome_total[OutcomeBlanked], at_blank_limit);
    end
    $display("fully blanked, limit at the count: %0d solved at the limit", at_blank_limit);
    clear_stats();
    csr.blank_limit = 15'h7fff;
    resume();
    wait_spectra(1024 + 64);
    settle();
    if (outcome_total[OutcomeBlanked] != 0 || outcome_total[OutcomeSolved] < NumSlots ||
        all_blanked_closes < NumSlots) begin
      $fatal(1, "fully blanked, limit above: %0d blanked, %0d solved",
             outcome_total[OutcomeBlanked], outcome_total[OutcomeSolved]);
    end
    sweep();
    $display("fully blanked, limit above: %0d solved", outcome_total[OutcomeSolved]);
    $display("TEST PASSED");
    $finish;
  end

endmodule
