Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and worked only from the requirements and the plan. A second reading of the
plan and the requirements raised further cases. Cases 19 to 21 were found in
the finished RTL, by reading it against the interface document and by
top-level tests written from that document. Cases 22 to 26 come from the
review of the pulse-blanking plan of release 1.1 before its design work, by a
reviewer who had no part in that plan and read the requirements, the whole
plan and the release 1.0 specification and interface documents.
Each row gives the failing case as found, its severity, the fix carried into
the design, and the test that covers it. A row whose test has not been written
says so.

Findings on the plan
--------------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 30 16

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A framing abort or ACM overrun on the spectrum that starts a slot's
       window leaves no start tag, so the next snapshot is added to the old
       window's sums and the close solves stale data. A lost close mark skips
       the solve silently.
     - Data corruption
     - Start and close marks stay pending in ``qh_sched`` until a half that
       carries them reaches the ACM. A close without a snapshot is carried out
       as a readout, and a close pending with a start reads out first.
     - ``cov_lost_marks``, ``cov_lost_marks_close``
   * - 2
     - A one-entry-wide triangle RAM needs 528 cycles to fill, more than the
       accumulator read port has free in a spectrum with 32 slots, so the next
       window's start overwrites rows before they are read.
     - Data corruption
     - Triangle rows hold 16 entries, and ``qh_bfp`` reads the 33 rows in
       consecutive cycles ahead of the pass.
     - ``cov_stagger_1024``, ``cov_stagger_1056``
   * - 3
     - With export reads only in free cycles, an export reaches about row 25
       before the next pass overwrites the slot, even on an idle bus.
     - Target missed
     - Export row reads go ahead of the pass into a row buffer, so truncation
       needs a stalled bus.
     - ``cov_stagger_1024``, ``cov_export_stall``
   * - 4
     - A reload of a nulled channel with a new shift applies that shift to old
       projected weights until the next commit.
     - Data corruption
     - A shift word per {bank, slot}, written by the projector and chosen with
       the latched bank bits.
     - ``weight_reload_nulled``
   * - 5
     - A weight group for a channel lands between the projector's two reads of
       it, so w' mixes old and new weights and the null leaks.
     - Data corruption
     - The projector locks its channel from its first quiescent read to its
       last. A group for a locked channel waits.
     - ``solver_load_during_projection``
   * - 6
     - A slot mapped to a channel never loaded projects leftover RAM contents
       and sets use-projected.
     - Data corruption
     - A solve of an unloaded channel commits rank 0.
     - ``solver_unloaded_channel``
   * - 7
     - An all-zero window gives rank 4 and zero columns as the warm start, so
       the slot never nulls again.
     - Data corruption
     - A column at or below the collapse fraction is dropped (zero included),
       rank needs lambda > 0 and lambda > alpha sigma^2, a zero matrix gives
       rank 0 without iterating, and a solve that keeps no column invalidates
       the warm start.
     - ``solver_zero_then_interferer``
   * - 8
     - A commit and a remap at the same boundary let the old channel's
       projected weights run on the new channel, and a solve in flight writes
       the old channel's warm start.
     - Data corruption
     - The remap is applied first at a boundary, and every warm-start write
       checks the slot generation.
     - ``solver_remap_at_commit``, ``solver_remap_in_flight``,
       ``solver_overrun_remap_store``, the cases ``remap_in_store``,
       ``remap_at_store_write`` and ``remap_mid_store`` of the solver unit
       testbench
   * - 9
     - Projected weights can exceed the largest quiescent element and saturate
       in 12 bits, and small quiescent weights lose the null to rounding.
     - Target missed
     - The projector scales each beam's w' into the top octave of 12 bits and
       compensates in the bank shift word.
     - ``solver_full_weights``, ``solver_small_weights``, ``solver_small_weights_4096``
   * - 10
     - With 128 entries of FIFO slack, ready low for 200 of every 1,000 cycles
       drops spectra.
     - Target at risk
     - The output FIFO holds 1536 entries, one spectrum plus 512.
     - ``rate_random_ready``, ``rate_ready_bursts``
   * - 11
     - Unmapped slots raise their failure counts, so stale interrupts fire for
       slots that were never in use.
     - Minor
     - An unmapped close is counted but is not a failure, and a remap clears
       the count.
     - ``cov_stale_unmapped``
   * - 12
     - An early sos on a channel boundary at one beat a cycle needs two FIFO
       writes in one cycle.
     - Minor
     - The serializer holds the latest beat and marks it with TLAST and the
       error flag on an abort.
     - ``framing_early_sos_boundary``, bf unit bench

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 30 16

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 13
     - An export whose first address is not accepted in time is skipped, but
       withdrawing AWVALID or sending no data after a late acceptance breaks
       the AXI handshake and can hang the interconnect.
     - Hang
     - The address is held until accepted, that burst is sent with strobes
       off and a correct WLAST, and the export is counted as skipped with no
       further burst.
     - ``cov_export_stall``
   * - 14
     - With the input stopped during a solve, the projector's lock waits for a
       commit that needs a boundary, while the host waits for the ring, which
       waits for the lock.
     - Hang
     - The lock is released after the projector's last quiescent read. A
       commit already requested still applies.
     - ``review_load_input_stopped``
   * - 15
     - With the previous spectrum's last beat still in the serializer's hold,
       a spectrum admitted with exactly 1,024 free entries overflows by one
       beat if output ready stays low.
     - Data corruption
     - The admission test counts an occupied hold as a used entry.
     - ``drop_held_beat_fill``, bf unit bench
   * - 16
     - A late close has no magnitude OR of its own slot, so ``qh_bfp`` can pick
       too small an exponent and overflow the mantissas.
     - Data corruption
     - The ACM keeps each slot's OR from its latest accumulation and reports
       it with the close.
     - ``review_late_close_or``, acm unit bench
   * - 17
     - Marks cleared when the ACM reaches the slot are still pending when the
       next spectrum's tags are recorded, so a start or close is applied to two
       spectra.
     - Data corruption
     - Marks are attached when a capture begins and cleared when that half is
       handed over. An aborted half leaves them pending.
     - ``review_marks_reverse_map``, ``cov_lost_marks``,
       ``cov_lost_marks_close``
   * - 18
     - A dropped column replaced by the same basis vector every iteration keeps
       a large Rayleigh quotient, Sigma lambda exceeds the trace, sigma^2 floors
       at zero and a noise column passes the rank test.
     - Data corruption
     - A substituted basis vector is orthogonalized against the other columns
       and normalized before R·V, and lambda is summed over kept columns only.
     - ``review_collapse_rank``, solver unit bench

Findings on the RTL
-------------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 30 16

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 19
     - A write that clears ``CONTROL.ENABLE`` and takes effect in the cycle of
       a boundary's sos beat is seen by the schedule's restart decision, which
       reads the enable, but not by its advance, which reads the running flag
       one cycle later. That boundary still sets its window marks and counts
       a spectrum after the clear, and the schedule checker's
       ``start_enabled`` assertion fails when a start mark rises. A set or an
       ``N_INT`` write taking effect in the same cycle is seen at that
       boundary.
     - Minor
     - The advance in ``qh_sched_window`` also requires the enable, so a clear
       is seen from the same boundary as a set.
     - ``regs_write_at_boundary``
   * - 20
     - A schedule restart at the boundary after the one that set slot 0's
       start mark, such as one by an ``N_INT`` write, sets that mark again in
       the cycle of the hand-over that carries the old one. The new
       mark stays pending, but ingest masks every carried bit out of the
       capture that begins at that boundary. Slot 0's first window then starts
       at spectrum 1 with 1,055 snapshots instead of spectrum 0 with 1,056, and
       ``SLOT_STATUS.START_PENDING`` stays set one boundary too long.
     - Minor
     - ``qh_sched`` shows the marks set at a boundary on ``mark.start_new``
       and ``mark.close_new`` in the cycle after it, and ``qh_ingest_capture``
       masks only the carried marks not shown as new. The mask still keeps a
       carried mark from acting twice (case 17).
     - ``schedule_restart_after_start``, ingest and sched unit benches
   * - 21
     - ``qh_dma_export`` spends the cycle after a record's last write response
       in its finish state, where it raises ``export_done`` or ``stats_done``
       but counts as busy. A covariance export or statistics record that comes
       due in that cycle is skipped and counted, although the record before it
       is done when that response arrives.
     - Minor
     - The finish state counts as idle, so a record due in it starts there,
       and the row buffer and hold counter are cleared in it as in idle. The
       timeout skip of a record is taken in the cycle of its last response,
       where a record due in the same cycle is still skipped as busy, so both
       skips of one kind can still fall in one cycle and are both reported.
     - ``export_due_after_response``

Findings on the pulse-blanking plan
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 30 16

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 22
     - A noise-like steady interferer at 40 dB INR makes P exponential, so T
       must be about 5 to 8 to keep false blanking low. A DME burst at 30 dB
       beside it raises P by about 10% and is never blanked. At 5% duty it
       averages about 17 dB, outranks steady sources at 15 and 10 dB and takes
       one of the four columns, so the 10 dB source is not nulled.
     - Target at risk
     - None in the detector, which sees total power. The specification gives
       the false-blank rate against T for a noise-only channel and for a
       dominant steady source, and the detection limit of about (T - 1) times
       the steady total. A clipped snapshot is not made a detection, because a
       steady source that clips would then be blanked throughout.
     - long runs ``blank_weak_dme_beside_steady`` and ``blank_level_sweep``
       (``make test-long``)
   * - 23
     - A seed at an enable, a remap or a run-limit re-seed takes the mean from
       whatever snapshot is there. Seeded on a burst at 100 times the noise
       level with a = 8, every burst passes for about 360 spectra, and with
       a = 12 for most of a window, whose bursts then take a column.
     - Target missed
     - The averaging shift is the smaller of a and the bit length of the
       snapshots kept since the seed, so a seed on a burst is pulled down to
       the steady level within the counts of the specification, section False
       blanking and detection limit.
     - ``blank_seed_on_burst``, blank unit bench
   * - 24
     - At peak input the decision for channel 255 arrives after its half has
       been handed over. Written into the current half, it lands in the new
       capture while the handed-over half keeps its blanked bit clear. During
       an ACM overrun the decision for the uncaptured spectrum overwrites the
       tag of the full half that still holds the previous spectrum.
     - Data corruption
     - At beat 3 each snapshot latches its half and whether it is captured,
       and its decision writes only that tag. An uncaptured snapshot writes
       no tag.
     - ``blank_last_channel_peak``, ``blank_across_overrun``, ingest unit
       bench
   * - 25
     - A slot remapped at the boundary right after its channel's beat 3 is
       unseeded and then seeded again by that snapshot's late write-back. A
       framing restart brings the same slot back within a few cycles, before
       the previous write-back, so one update is lost. A parameter changed at
       a boundary meets a snapshot half way through.
     - Data corruption
     - Each snapshot carries its slot and parameters from beat 0. A remap or
       an enable discards the in-flight write-back of the detectors it
       unseeds, and a write-back is forwarded to a following snapshot of the
       same slot.
     - ``blank_remap_after_beat3``, ``blank_restart_same_slot``,
       ``blank_param_change_boundary``, blank unit bench
   * - 26
     - Holding the ACM's read of a half's tags until 8 cycles after the
       hand-over moves its first row by 8 cycles. At an input spectrum of
       1,074 cycles with 32 slots mapped, every other spectrum then becomes an
       ACM overrun, with blanking disabled.
     - Target at risk
     - The hand-over and the pass timing of release 1.0 are unchanged. The ACM
       reads a slot's blanked bit when it issues the slot's first accumulator
       row, never earlier than 8 cycles after the hand-over.
     - ``blank_shortest_spectrum_32_slots``, acm unit bench
