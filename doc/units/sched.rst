Window schedule (qh_sched)
==========================

``qh_sched`` runs the staggered integration windows of the 32 slots, keeps the
pending window marks that ingest attaches to its snapshot halves, decides what
happens at every window close, starts the solver and applies the failure and
stale-weight policy. It holds no RAM. The schedule is a spectrum position
counter, and the per-slot state is a few bits of flops per slot.

Ports
-----

============= ========================== ============================================
port          modport                    use
============= ========================== ============================================
``clk``       input                      600 MHz clock
``rst_n``     input                      synchronous reset, active low
``mark``      ``qh_mark_if.sched``       boundary, pending and new marks, hand-over
                                         clears
``slotmap``   ``qh_slotmap_if.monitor``  active table: mapped, channel, gen, remap
``close``     ``qh_close_if.sched``      window close and its release
``solve_req`` ``qh_solve_if.sched``      solve start, job, solver ``reading`` flag
``commit``    ``qh_wproj_if.monitor``    ``commit_done`` and ``commit_applied``
``revert``    ``qh_revert_if.sched``     stale reverts, ``solve_remapped``,
                                         ``use_projected`` and ``active_bank``
                                         for status
``csr``       ``qh_sched_csr_if.sched``  settings, outcomes, stale events, status
============= ========================== ============================================

Schedule
--------

The schedule counts every ``mark.boundary`` as one spectrum, whether or not
ingest later captures it. It restarts at the first boundary at which
``csr.enable`` is high and either the enable has risen since the last restart
or ``csr.n_int`` differs from the value in force. That boundary starts spectrum
0, and the new N_int takes effect there. A boundary in the very cycle that
``csr.enable`` rises also restarts the schedule. While ``csr.enable`` is low no
mark is set and the position does not move.

With P = N_int/32 (``n_int`` shifted right by five), slot k's windows are
spectra kP + mN_int to kP + (m+1)N_int - 1. Spectrum s is the start of slot
(s div P) mod 32 when s mod P = 0, and the last spectrum of slot
((s div P) + 1) mod 32 when s mod P = P - 1. The position is kept as a slot
number and a count of the spectra left in the current P-spectrum step, so there
is no divide and no wide compare. Exactly one slot closes every P spectra, and
a start and a close never fall on the same spectrum.

Marks
~~~~~

Marks for a spectrum are set in its boundary cycle and are visible on
``mark.start`` and ``mark.close`` from the next cycle, which is the cycle in
which ingest samples them for the capture that begins at that boundary. In
that cycle ``mark.start_new`` and ``mark.close_new`` show the bits set at the
boundary, and they are low in every other cycle. A close mark is set only for
a window whose start mark was set in the current schedule. A mark stays
pending until a hand-over reports it in ``mark.carried_start`` or
``mark.carried_close``, and it is cleared at the end of that cycle.

A mark set in the cycle of a hand-over that carries the same bit stays set and
is shown on the new-mark outputs. Ingest masks the carried marks out of the
capture that begins at that boundary but keeps a mark shown there as new, so
the new mark is attached to that capture.

A restart drops every open window (start set, close not yet set) without a
close and without an outcome, and clears the pending start marks of those
windows in the restart cycle. Pending close marks are kept, so a window whose
close was set before the restart still closes normally. If the old schedule
had set slot 0's start for the spectrum just before the restart boundary, the
hand-over at the restart boundary carries that mark while the restart sets
slot 0's start again. The new mark is attached to the capture that begins at
the restart boundary, so slot 0's first window after the restart starts at
spectrum 0, as for any other restart.

Short windows
~~~~~~~~~~~~~

A window is short when a remap of its slot (``slotmap.remap`` in a boundary
cycle) takes effect at a boundary after that of its first spectrum and no later
than that of its last spectrum. A remap at the boundary of the first spectrum
leaves the window whole.

A remap after the last spectrum and before the close is recorded as well. The
unit keeps one bit per slot from the close mark until ``close.valid`` of that
slot, and a remap in that time marks the closing window short. A remap in the
``close.valid`` cycle itself is taken from ``slotmap.remap`` directly. The
close can wait for any number of boundaries, for instance while the ACM holds
its half during a run of cut spectra, so the 8-bit generation compare alone
would pass a slot remapped a multiple of 256 times.

Close policy
------------

At ``close.valid`` the unit applies these rules in order to the closing slot,
reading ``slotmap`` and ``csr`` in the same cycle.

===== ================================================================= ===========
order condition                                                          outcome
===== ================================================================= ===========
1     ``slotmap.mapped`` is low                                          unmapped
2     ``close.info.gen`` differs from ``slotmap.gen``, the window is     short
      short, or the slot was remapped after the close mark (section
      Short windows)
3     ``close.info.clip_count`` > ``csr.clip_limit``                     clipped
4     ``close.info.blank_count`` > ``csr.blank_limit``                   blanked
5     the solver is busy                                                 overrun
6     none of the above                                                  solved
===== ================================================================= ===========

A window whose every snapshot was blanked has a zero covariance. It is
blanked when its count exceeds the limit, and otherwise solved, to rank 0.

``csr.outcome_valid`` is high for one cycle, the cycle after ``close.valid``,
with ``outcome_slot`` and ``outcome``. Every close gets exactly one outcome, and
a restart produces none.

A solved close raises ``solve_req.start`` in the cycle after ``close.valid``.
The job holds its value until the next start.

============== ===============================================================
job field      value
============== ===============================================================
``slot``       the closing slot
``gen``        ``close.info.gen``
``channel``    ``slotmap.channel`` of the slot in the ``close.valid`` cycle
``loaded``     1 (the projector takes the real loaded bit from the weight store)
``cfg``        ``csr.solver_cfg`` in the ``close.valid`` cycle
============== ===============================================================

The solver is busy from the cycle after ``close.valid`` of a solved close until
the cycle after ``commit.commit_done``. ``csr.solver_busy`` shows the same
state. ``commit_done`` is expected only while busy, and at most one solve is
in flight.

``revert.solve_remapped`` is cleared by a solved close and set, from the next
cycle on, by any remap of the solving slot while the solver is busy. The
weight store discards the commit while it is high, so a slot remapped during
its solve never takes the result, however many times it was remapped.

Release
~~~~~~~

``close.done`` is high for one cycle for every close, in close order. A close
that is not solved is released in the cycle after ``close.valid`` when nothing
is waiting ahead of it. A solved close is released in the cycle after the
unit has seen ``solve_req.reading`` high and then low, counting from the start
cycle. With ``qh_bfp`` reading from the start cycle plus one to plus 36, the
release comes at start plus 37. Closes that arrive while a solved close waits
are released after it, one a cycle.

Failure count and stale weights
-------------------------------

Each slot has a consecutive-failure count of 4 bits that saturates at 15. In
the ``close.valid`` cycle every outcome except solved and unmapped raises the
count of the closing slot, blanked included. ``commit_done`` with
``commit_applied`` clears the count of the slot being solved, and a remap
clears the count of the remapped slot. In one cycle a remap of the slot wins over a raise, and an
applied commit is taken before a raise, so the count becomes 1.

When a raise makes the count equal to ``csr.stale_limit`` and the limit is not
zero, ``revert.revert`` has the slot's bit high for one cycle and ``csr.stale``
pulses with ``stale_slot``, both in the cycle after ``close.valid``. The count
must move onto the limit, so each reaching of the limit gives one event. A
count held at 15 under a limit of 15 fires nothing at later failures, and a
count already at or above the limit when the limit is written fires nothing
until it has been cleared. An unmapped slot never reaches its limit, because
unmapped closes do not raise the count and a restart raises nothing.

Status
------

``csr.status_word`` is registered and returns the word of ``csr.status_slot``
one cycle after the index is presented. Its fields are given in the Quahog-RFI
interface document, section Registers, under Slot status. WINDOW_OPEN is high
from the boundary that sets a start mark up to the boundary that sets the close
mark. SHORT is the short flag of the open window, and between a close mark and
the next start it holds that of the closing window. GEN and CHANNEL come from
``slotmap``. USE_PROJECTED and ACTIVE_BANK come from ``revert.use_projected``
and ``revert.active_bank``, which are the weight store's latched bits, so the
word shows them as they were in the cycle in which the index was presented.

For the statistics record the unit also keeps the number of the spectrum that
began at the latest boundary, 0 at a restart and one more at every later
boundary of the running schedule. In the cycle after ``csr.stats_capture`` it
copies that number and the status words of all 32 slots, the words that
``qh_regs`` reads for a host access whose index reaches ``csr.status_slot`` in
the capture cycle.
``csr.stats_status`` shows the copied word of ``csr.stats_slot`` and
``csr.stats_spectrum`` the copied number, both without a register.

Reset
-----

While ``rst_n`` is low ``solve_req.start``, ``close.done``,
``csr.outcome_valid``, ``csr.stale`` and ``revert.revert`` are low, gated with
``rst_n``. Reset clears every mark, window, count and the busy state, and the
schedule stays stopped until ``csr.enable`` is seen rising.

Checker
-------

``qh_sched_checker`` is bound to every instance by ``qh_sched_bind``. It
asserts:

* an outcome for the closing slot in the cycle after every ``close.valid``
* ``close.done`` only for a close still owed, and no close left unreleased for
  4,096 cycles
* ``solve_req.start`` only while the solver is idle, as a single-cycle pulse,
  busy rising only with a start, the job slot stable while busy, and
  ``commit_done`` only while busy
* ``csr.stale`` only with a nonzero limit, ``revert.revert`` one-hot and
  present exactly with ``csr.stale``
* no solved outcome for a close whose slot was remapped after its close mark,
  and no applied commit for a solve whose slot was remapped after its start,
  both tracked in the checker from ``slotmap.remap`` without the generation
* a pending mark falls only after a hand-over that carried it, or for a start
  mark at a restart, marks rise only while enabled, a close mark rises only
  for an open window, and a mark shown as new is pending
* USE_PROJECTED and ACTIVE_BANK of every status word equal the latched bits of
  its slot in the cycle before
* a blanked outcome only for a close whose blanked count exceeds the limit

Its cover points are ``c_sched_blanked_outcome``,
``c_sched_blanked_at_limit_solved`` (a nonzero blanked count equal to the
limit, solved), and ``c_sched_blanked_window_solved`` and
``c_sched_blanked_window_blanked`` (a close with no snapshot and a nonzero
blanked count, by outcome).

Verification
------------

The unit testbench ``dv/unit/sched/tb_qh_sched.sv`` drives the unit with models
of ingest capture (hand-over in the boundary cycle, marks sampled the cycle
after it, carried marks masked unless shown as new, aborts and missing
hand-overs), the ACM (closes in slot order with the window's start generation
and snapshot counts, one outstanding close or back-to-back closes), the
solver's read and the commit. A reference model written from the window
definition (spectrum arithmetic with divide and modulo) predicts the pending
and new marks in every cycle, every outcome and solve job, the failure counts,
the stale events and the status words. It judges a close short from its log of
remaps, not from the generation, and its commit model applies a commit only
when the solving slot had no remap after the close. ``revert.solve_remapped``
is compared with that model in every cycle of a solve. The testbench also
changes ``revert.use_projected`` and ``revert.active_bank`` at random, and
expects each status word to show them as they were in the cycle after its index
was driven. It runs these phases:

* N_int 1024, all slots mapped: closes in order 0 to 31, all solved, with every
  window's clip count exactly at the clip limit
* N_int 1120 (P = 35) with short spectrum gaps: restart with every window open,
  at the boundary after slot 0's start, where the new start of slot 0 must be
  captured beside the hand-over that carries the old one
* remaps in mid-window, at a window's first spectrum (not short) and at its last
  spectrum (short), and an unmapped slot
* a commit latency of three close periods: overruns, with closes not waiting
  for their release
* 15 % aborted captures, 30 % refused hand-overs and six restarts placed while a
  start mark is pending
* 256 remaps of one slot after its close mark while the ACM holds its half,
  which must give a short close, and 256 remaps of the solving slot, which
  must void the commit, both with the generation back at its old value
* stale limit 3 with 8 slots mapped and failing on clipping and 24 unmapped,
  across an N_int change and a disable and enable: every mapped slot goes
  stale, no unmapped slot does
* stale limit 15 for 18,432 spectra, so the counts stop at 15 with exactly
  one event per slot, then a limit of 3 written below the counts for another
  two windows, which must fire nothing
* disable for 300 spectra, enable, and a reset in mid-traffic followed by a
  fresh run
* 5% clipped and 20% blanked snapshots with the clip limit at 41 and the blank
  limit at 205, so that windows fall over either limit or both, where the clip
  rule must win
* every snapshot blanked, a blank limit of 1,023 and a stale limit of 2: blanked
  outcomes, exactly one stale event per slot and LAST_OUTCOME 5 in the status
  words, then the limit at 1,024 and at 0x7FFF, where every window is solved

The ACM model counts blanked snapshots apart from the snapshot and clipped
counts, as the ACM does. The phases before the blanked ones draw the same
random numbers as they did before the blanked rule was added.

``make build/unit/sched/passed`` runs it in about 437,000 cycles and a few
seconds of wall time. Hand-made faults in the mark set and clear logic, the
close-mark guard, the clip compare, the release timing and the restart clear
were each caught. A copy of the unit that judges a close by the generation
alone and never sets ``solve_remapped`` fails in the 256-remap phase, at the
first close after the remaps, which it solves. A fault in the remap term of the
short flag alone is not caught, because the generation check gives the same
outcome. A blank compare of >= in place of >, the blanked rule placed ahead of
the clip rule, and a blanked outcome that does not raise the failure count
each fail the testbench or the checker.
