Coverage and formal verification
================================

Two flows add to the unit and top-level tests. ``make coverage`` measures how
much of the RTL the tests execute, and ``make formal`` proves a few properties
of small instances with SymbiYosys. Both build under ``build/cover``.

Coverage
--------

``make coverage`` builds the top-level harness and every unit testbench with
``--coverage-line --coverage-user`` and the usual test flags (``--assert
--x-assign unique --x-initial unique``). It runs the top-level test list with
its seeds and each unit testbench once with seed 1, merges every database with
``verilator_coverage -write`` into ``build/cover/coverage.dat``, and prints the
table below with ``scripts/coverage``. A failing test or unit testbench fails
the target after the table is printed, and so does a figure below 90%. The
points that were not hit are listed in ``build/cover/missed.txt``.

The harness never writes a coverage database itself. The coverage build
therefore binds ``qh_coverage_dump`` (``dv/coverage``) into ``qh_top``, and its
``final`` block writes one file per process into the directory named by
``QH_COVERAGE_DIR``, because the tests run in parallel from one directory.

Only the files ``rtl/qh_*.sv`` are counted. Checkers and bind files, the ASAP7
macro models, the testbenches and the coverage dump module are left out.
Points are merged over instances, so a line or an arm counts as hit when any
instance of its module executed it.

=========== ==================================================================
figure      definition
=========== ==================================================================
lines       source lines inside procedural blocks that Verilator gives a line
            point. Continuous assignments and declarations carry none.
branches    both arms of every ``if`` and ``?:`` (Verilator's branch points)
            and every ``case`` item.
=========== ==================================================================

Measured figures
~~~~~~~~~~~~~~~~

Measured with ``make coverage`` as a stage of ``make ci``, on the tree before
the statistics export and the cover points, with the whole test list and
every unit testbench of that tree, all passing. Later CI runs, with more tests,
gave slightly higher totals, and the README gives the latest ones (section
Measured results). The unit ``common`` holds ``qh_fifo``, the RAM wrappers, the
constant tables and ``qh_top``.

=========== ============ ======== ============ ========
unit        lines hit    lines    branches hit branches
=========== ============ ======== ============ ========
acm         128/128      100.0 %  107/107      100.0 %
bf          87/89        97.8 %   43/44        97.7 %
bfp         39/39        100.0 %  43/44        97.7 %
common      187/188      99.5 %   140/141      99.3 %
dma         60/62        96.8 %   93/96        96.9 %
ingest      99/99        100.0 %  90/90        100.0 %
mgs         357/361      98.9 %   327/349      93.7 %
mvu         272/277      98.2 %   194/199      97.5 %
proj        121/122      99.2 %   116/123      94.3 %
regs        223/239      93.3 %   149/168      88.7 %
sched       69/69        100.0 %  79/80        98.8 %
wstore      135/135      100.0 %  102/102      100.0 %
total       1777/1808    98.3 %   1483/1543    96.1 %
=========== ============ ======== ============ ========

Both totals meet the 90% target. Branch coverage of ``regs`` (88.7%) is below
it on its own.

Exclusions
~~~~~~~~~~

Exclusions are listed in ``dv/coverage/exclusions.txt`` as ``file:line`` or
``file:first-last`` with a reason on the same line. A line without a reason is
rejected by the script. The figures above were measured before the list had
any entry. It now holds the constant functions that choose the ASAP7 tiling of
``qh_ram_1rw`` and ``qh_ram_1r1w``, which run only at elaboration and carry
points only in the ``QH_ASAP7`` build of the memory testbench.

Cover points
~~~~~~~~~~~~

The cover points of the verification plan (section Cover points) are SVA
``cover property`` statements in the bound checkers, which Verilator records as
user points under ``--coverage-user``. After the line and branch table,
``scripts/coverage`` prints one line per point, in file and source order.

============ ================================================================
column       content
============ ================================================================
cover point  the property label, used at one place in the design
where        the checker that holds the point
hits         cycles in which the property held, summed over the top-level
             tests and the unit testbenches
status       ``hit``, ``waived:`` and the reason from the waiver file, or
             ``MISSED``
============ ================================================================

A count is a number of cycles and not of events, so a condition that lasts,
such as a commit pending while a refused spectrum is discarded, adds one for
every cycle. The unit file lists bind the ACM, BF, blanking, ingest and
solver checkers as well, so their points also count in the unit testbenches. The points of
``qh_top_checker`` count in the top-level tests alone.

``dv/coverage/cover_waivers.txt`` lists the points that may stay unhit, one a
line as the label and a reason. A point that the design cannot reach gives
the design reason. A point that can be reached but that no test reaches yet
is waived with the reason ``no test yet``, which asks for a test and grants no
exemption. The report ends with the number of points hit, waived and missed.

The target fails when a point is unhit and not waived, when a waiver names a
point that is not in the database, when the database holds no cover point, and
when one label is used at two places. A waived point that is hit is printed as
``hit (waiver can go)`` and does not fail the target.

The checkers hold the points below. The waiver file lists the three
unreachable points and no point without a test. The hit count of the latest CI
run is given in the README, section Measured results.

===================== ====== =====================
checker               points waived as unreachable
===================== ====== =====================
``qh_acm_checker``    4      0
``qh_bf_checker``     1      0
``qh_blank_checker``  10     0
``qh_ingest_checker`` 12     3
``qh_mgs_checker``    11     0
``qh_top_checker``    61     0
total                 99     3
===================== ====== =====================

Formal verification
-------------------

``make formal`` runs every task below with SymbiYosys, each as its own make
job, so that the tasks run side by side under ``make -j``, and it fails unless
each one ends in ``PASS``. A task that times out
(``FORMAL_TIMEOUT``, 900 s) fails. The sources are read with ``read_slang``, so
the properties are immediate assertions in a formal-only wrapper
(``dv/formal/qh_*_formal.sv``). Every wrapper holds the design in reset in the
first cycle and leaves reset free afterwards, so a reset in mid-operation is
part of every proof. Every proof is unbounded. Proofs run with ``abc pdr``,
except the ``progress`` task of ``qh_dma_export`` and the ``prove`` task of
``qh_blank``, which are k-inductions with ``smtbmc yices``. Cover tasks run with ``smtbmc yices`` and show that the
checked case is reachable, as a guard against an over-constrained environment.

Times are wall-clock times from one run of ``make formal`` on an 8-core
machine under heavy load. The ``axi`` task took 135 s in a run under lighter
load. The three ``qh_dma_export`` rows come from a later run of those tasks
alone, after the close count restart joined the ``axi`` task, on the same
machine with a load average between 4 and 10. An earlier run of the ``axi`` task
under heavy load took 788 s, close to the 900 s time-out. The ``progress`` and
``progress_cover`` rows come from a run of ``make -j2 formal`` on two cores
while layout ran on the other six. There ``progress`` shared its two cores
with the ``axi`` task, and its solvers used 98 s of processor time. The two
``qh_wstore_bank`` tasks were run again alone after the commit match gained
the remap bit and ``solve_remapped``. Both passed, the proof in 14 s and the
cover at step 3 in 4 s, and the table keeps the times of the full run.

.. list-table::
   :header-rows: 1
   :widths: 16 12 26 12 18 16

   * - File
     - Task
     - Instance
     - Engine
     - Result
     - Time
   * - ``qh_fifo.sby``
     - ``flops``
     - Width 8, Depth 4, flops
     - abc pdr
     - proved, unbounded
     - 16 s
   * - ``qh_fifo.sby``
     - ``ram``
     - Width 1025, Depth 4, RAM
     - abc pdr
     - proved, unbounded
     - 47 s
   * - ``qh_fifo.sby``
     - ``cover``
     - Width 8, Depth 4
     - smtbmc yices
     - reached at step 5 of 12
     - 5 s
   * - ``qh_wstore_bank.sby``
     - ``prove``
     - 32 slots, full size
     - abc pdr
     - proved, unbounded
     - 46 s
   * - ``qh_wstore_bank.sby``
     - ``cover``
     - 32 slots
     - smtbmc yices
     - reached at step 3 of 8
     - 6 s
   * - ``qh_dma_export.sby``
     - ``axi``
     - full size
     - abc pdr
     - proved, unbounded
     - 355 s
   * - ``qh_dma_export.sby``
     - ``progress``
     - full size, fair bus, ``WaitLimit`` 16
     - smtbmc yices, k-induction, depth 38
     - proved, unbounded
     - 271 s
   * - ``qh_dma_export.sby``
     - ``progress_cover``
     - full size, fair bus, ``WaitLimit`` 16
     - smtbmc yices
     - reached at step 54 of 60, both covers
     - 69 s
   * - ``qh_dma_export.sby``
     - ``cover``
     - full size
     - smtbmc yices
     - reached at step 21 of 40, both covers
     - 9 s
   * - ``qh_blank.sby``
     - ``prove``
     - 2 detectors, data path cut
     - smtbmc yices, k-induction, depth 12
     - proved, unbounded
     - 2 s
   * - ``qh_blank.sby``
     - ``cover``
     - 2 detectors
     - smtbmc yices
     - reached at step 18 of 40, both covers
     - 25 s

The first version of the flow, which ran the tasks one after another, took
10 min 14 s in all.

The proofs were checked against faults applied to copies of the RTL. A
read pointer that wraps at a power of two instead of at Depth (``qh_fifo`` at
Depth 3) and a commit that ignores the generation (``qh_wstore_bank``) each
fail their proof within a minute.

The ``progress`` task was run with ``sby`` on two faulty copies of the RTL and
on a copy of the harness without the response assumption. A last covariance
burst of three beats instead of two fails its induction on
``a_inv_burst_beat``. A statistics reader that stops one beat short, so that
the record hangs on its status beat, fails on ``a_gap``, and so does the
harness without the response assumption. Each task ended ``UNKNOWN`` within
three minutes, which ``make formal`` counts as a failure. None gave a
counterexample from reset, because each fault shows later than the 38 steps of
the base case.

``qh_fifo``
~~~~~~~~~~~

The wrapper tags one pushed entry, chosen by the solver, and counts the entries
ahead of it. The tagged entry must leave after exactly that many pops with the
data it was pushed with, so nothing is lost, duplicated or reordered. The count
is checked against an independent count of accepted pushes and pops, and
``full`` and ``empty`` against the count, so the FIFO never overflows or
underflows. Pushes while full and pops while empty are allowed and must be
ignored.

The flop variant is proved at Width 8 and Depth 4. The RAM variant needs more
than 4,096 bits, so it is proved at Width 1025 and Depth 4, and the data check
is limited to the low 8 bits to keep the proof short. The other bits pass
through the same multiplexers and RAM model. For this task ``setundef -anyseq``
turns the ``x`` that the RAM model returns for a read meeting a write into a
free value, so such a collision would fail the data check instead of being
folded away.

``qh_wstore_bank``
~~~~~~~~~~~~~~~~~~

This is the bank-bit and commit logic of ``qh_wstore`` at its real size (32
slots, 8-bit generations). The slot table, the projector and the weight-read
requests are free inputs, except that a commit is requested only while none is
pending, as the projector guarantees. The properties are:

* ``use_projected`` and ``active_bank`` change only in the cycle after a
  boundary (a read request with ``sos``).
* Every read of one slot between two boundaries gets, in its registered stage
  1 choice, the bank of the first read of that spectrum, so a spectrum uses
  one bank per slot.
* A slot changes bank, or turns projected, only under a non-quiescent commit
  for that slot that matched at the boundary. A commit matches when its
  generation equals the slot table's, the slot's remap bit is clear and
  ``solve_remapped`` is low. Both are free inputs here.
* ``commit_applied`` follows exactly a matching commit at a boundary, and
  ``commit_discarded`` exactly a commit that did not match.

``qh_dma_export``
~~~~~~~~~~~~~~~~~

The task ``axi`` leaves the AXI slave, the close events, the export settings,
the statistics due strobe and beat data, and the accumulator read grant free,
so covariance and statistics records share the write channel as they do in
the design. Write responses come only for finished bursts and accumulator
reads answer ``AccReadLatency`` cycles after a grant. It proves that
``awvalid``, ``awaddr`` and ``awlen`` hold until ``awready``, that
``wvalid``, ``wdata``, ``wstrb`` and ``wlast`` hold until ``wready``, that
``awlen`` stays below 16, that no write beat comes before its address, that at
most two addresses are ahead of the data, and that ``wlast`` is asserted on the
beat that ``awlen`` calls for. With the period strobe and the enable bits also
free, it proves that in the cycle after a period strobe, or after a slot's
enable bit rises, the slot's close count is 0, or 1 when a close of that slot
that was not due fell in the restart cycle (``a_count_restart``). It also
proves that the status beat of a covariance record carries the blanked count
of its close in bits 30:16 (``a_status_blank``), helped by the invariant that
the record's held count is that of its close (``a_record_blank``), without
which the task took 755 s of its 900 s limit. With them it passed in 218 s
when run alone, and in 684 s as part of a loaded
``make ci``.

The task ``progress`` proves that every record started on a fair bus ends,
and that its end is reported. The assumptions are:

* ``awvalid`` and ``wvalid`` wait at most ``WaitLimit`` (16) cycles for
  ``awready`` and ``wready``.
* An owed write response comes after at most 16 cycles, and responses come only
  for finished bursts, as in the ``axi`` task.
* An accumulator request waits at most 16 cycles for its grant, and the read
  answers ``AccReadLatency`` cycles after the grant.
* The export period is 0 or 1, so that every enabled close is due.

The close events, ``acc_stale``, ``aw_timeout``, the statistics due strobe and
reset stay free, so truncated and timed-out records are part of the proof. The
harness starts a record as the export does, on a due close and otherwise on the
statistics due strobe, and ends it in the export's first idle cycle. An event is
a beat loaded for the bus, an address taken or a response taken.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``a_record_time``
     - A covariance record ends within 20,366 cycles of its close, and a
       statistics record within 6,120 cycles of its due strobe.
   * - ``a_gap``
     - While a record runs, no 34 cycles pass without an event.
   * - ``a_events``
     - A covariance record holds at most 598 events and a statistics record
       at most 179.
   * - ``a_elapsed``
     - The cycles of a record so far are at most 34 per event plus the cycles
       since the last event.
   * - ``a_end_reported``
     - At its end a record is reported done, or skipped when its first
       address timed out.
   * - ``a_end_bus``
     - At its end every address has had its beats and every burst its
       response, with 530 beats in 34 bursts, 159 in 10, or 16 in one after a
       timeout.
   * - ``a_done_when_busy``, ``a_stats_done_when_busy``, ``a_stats_busy``
     - ``export_done``, ``stats_done`` and ``stats_busy`` agree with the
       record that the harness tracks.

The gap limit is 2 x ``WaitLimit`` + 2 = 34 cycles. The longest gap is a last
beat that waits 16 cycles for ``wready`` and then 16 cycles for its response,
and the ``progress_cover`` task reaches a gap of 33 cycles (``c_gap_limit``),
so the limit cannot be lowered. The record bound is 34 x (events + 1) with
530 + 2 x 34 = 598 events for a covariance record and 159 + 2 x 10 = 179 for a
statistics record. It charges every event with the longest gap and is
therefore not tight. ``progress_cover`` also reaches the end of a timed-out
covariance record (``c_timed_out_end``), which shows that the assumptions
leave a record able to finish.

The induction starts from any state that meets every assertion, so the harness
adds invariants (``a_inv_*``) that tie the export's state, beat, burst and
outstanding-response counters to one another, to the harness counts of bursts
that still owe beats or responses, to the read pending flag and to the fill of
the statistics reader. With them the induction closes at about 34 steps, a
number that grows with ``WaitLimit``. The task also passed in single runs of
``sby`` at ``WaitLimit`` 4 and 8, with depths of 14 and 22.

``qh_blank``
~~~~~~~~~~~~

The wrapper runs the whole unit with two detectors (``Slots`` = 2, so slot s
uses detector s mod 2). The beat stream, the sample data, the register values,
``remap`` and the capture inputs are free, with no assumption but reset in the
first cycle, so malformed streams and remaps away from an sos beat are part of
the proof. The wrapper frames the snapshots of the stream itself, carries each
one's detector, enable and run limit to its decision cycle, and counts the
blanked snapshots of each detector in a row, restarting the count at every
other snapshot of the detector and at every boundary that unseeds it. It
proves that every ``blanked`` event belongs to a snapshot with blanking
enabled (``a_blanked_due``) and that a snapshot is blanked only while that
count is below its own run limit (``a_run_limit``), so no run of blanked
snapshots outlasts L.

For the proof the detection result, the snapshot power and the updated mean
are cut into free values (``cutpoint``). That allows every sequence of
detections, whatever the data, and removes the multipliers and adders from the
model. The ``cover`` task keeps the whole data path. The induction closes at
depth 12 with invariants (``a_inv_*``) that tie the wrapper's framing,
sampled parameters and snapshots in flight to the unit's stage registers,
hold at most one snapshot in any four cycles, mark every snapshot whose
write-back is dropped as belonging to an unseeded detector, and bound the
wrapper's count by the run that each stage carries and by the stored run of
every seeded detector.

The ``cover`` task reaches a blanked snapshot that brings the count to the run
limit (``c_run_limit``) and a re-seed with a run limit above zero
(``c_reseed``). The proof was checked against three faults in copies of the
RTL. A run limit test of ``run > L`` instead of ``run >= L`` fails the base case
at step 8 (``a_inv_product_limit``), and a unit without forwarding ends
``UNKNOWN`` on ``a_inv_read_run``. A write-back that is not dropped when the
unseed meets it in stage 5 still passes, because the stale write-back only
re-seeds the detector, which does not lengthen a run. The unit testbench
catches that fault.

Concurrent assertions in simulation
-----------------------------------

Every formal property is also present as a concurrent assertion that runs in
Verilator with the unit and top-level tests, except where the table says
otherwise. ``rtl/qh_formal_props_checker.sv`` is bound into ``qh_wstore_bank``
and listed in ``rtl/qh_checkers.f``. It samples its reference state through
registers of its own, so that no property compares values sampled in
different regions of the same clock edge.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Unit
     - Formal property
     - Concurrent assertion
   * - ``qh_fifo``
     - ``a_count_range``, ``a_full``, ``a_empty``
     - ``qh_fifo_checker``: ``a_count_range``, ``a_full_count``,
       ``a_empty_count``
   * - ``qh_fifo``
     - ``a_count``
     - ``qh_fifo_checker.a_count_step`` covers a push without a pop only.
       A pop without a push and a push while full have no assertion.
   * - ``qh_fifo``
     - ``a_tag_inside``, ``a_tag_data``
     - None. Order and data integrity have no concurrent assertion and are
       checked in simulation only by the model comparison at the outputs.
   * - ``qh_wstore_bank``
     - ``a_bank_stable``, ``a_use_stable``
     - ``qh_wstore_checker.a_bank_stable``
   * - ``qh_wstore_bank``
     - ``a_one_bank``
     - None of its own. It follows from ``a_bank_stable`` and the read decode.
   * - ``qh_wstore_bank``
     - ``a_commit_match``, ``a_flip``
     - ``qh_formal_props_checker``: ``a_bank_commit``, ``a_bank_flip``
   * - ``qh_wstore_bank``
     - ``a_applied``, ``a_discarded``, ``a_pending``
     - ``qh_formal_props_checker``: ``a_commit_applied``,
       ``a_commit_discarded``, ``a_commit_pending``
   * - ``qh_dma_export``
     - ``a_aw_hold``
     - ``qh_dma_checker.aw_stable``
   * - ``qh_dma_export``
     - ``a_w_hold``
     - ``qh_dma_checker.w_stable`` holds ``wvalid`` and ``wlast`` only.
       ``wdata`` and ``wstrb`` have no assertion.
   * - ``qh_dma_export``
     - ``a_awlen``
     - ``qh_dma_checker.aw_burst_length``
   * - ``qh_dma_export``
     - ``a_wlast``, ``a_w_after_aw``, ``a_aw_ahead``
     - ``qh_dma_checker``: ``wlast_position``, ``aw_depth``
   * - ``qh_dma_export``
     - ``a_count_restart``
     - ``qh_dma_checker``: ``count_restart_period``, ``count_restart_enable``
   * - ``qh_dma_export``
     - ``a_done_when_busy``, ``a_record_time``, ``a_gap``, ``a_events``,
       ``a_elapsed``, ``a_end_reported``, ``a_end_bus`` and the ``a_inv_*``
       invariants
     - None. Export progress is checked in simulation only by the test
       watchdogs.
   * - ``qh_blank``
     - ``a_blanked_due``, ``a_run_limit``
     - ``qh_blank_checker``: ``a_blanked_due``, ``a_run_limit``
   * - ``qh_blank``
     - the ``a_inv_*`` invariants
     - None. They relate the wrapper to the unit's stage registers. The unit
       testbench compares the detector state with its model.
   * - ``qh_dma_export``
     - ``a_stats_done_when_busy``, ``a_stats_busy``
     - ``qh_dma_checker``: ``stats_start_idle``, ``stats_runs`` and
       ``stats_done_ends`` check the start and end of a statistics record.
       The harness's own record tracking has no counterpart.

Mutation runs
-------------

The mutation table and its verdict rules are given in the verification plan
(section Mutation testing). ``make mutants`` runs every row of the table, and
``make mutants-ci`` the rows of the units listed in ``dv/mutants/ci_units``.
Each bench is first built once without a fault under ``build/mutants``, and
the tests that the rows name must pass on it before the mutants of that bench
start. The top-level tests share one ``qh_top`` build. Each mutant then gets
its own copy of the RTL and the bench, and its own build.

A fault usually changes one or two of the C++ files that Verilator writes, so
the builds compile through ccache, with the cache in ``build/mutants/ccache``
and the paths below ``build/mutants`` taken as relative. Verilator is run with
``--output-groups 0``, because by default it concatenates its files into one
per build job, and with one job that file holds nearly the whole model. The
generated code is the same either way. A fault that changes the model header
(m01, m20 and m25 in the table) compiles the whole model again. Without ccache
the script says so and compiles every build in full. The cache starts empty in
each CI run, so the baselines are always compiled in full there.

Every mutation build, the baselines included, compiles the model at ``-O1``.
``make test`` uses ``-O2`` for ``qh_top`` and the solver bench, and ``-Os``
for the other unit benches. At ``-O1`` the C++ that Verilator writes for
``qh_top`` and the solver bench compiles in 30 to 40% less time than at
``-O2``, and the longest test of the table (``cov_export_timeout_due``) ran
about 7% slower.

The script prints the wall time and the CPU time (user and system) of every
baseline and mutant, split into Verilator, C++ compile and run. One run of
``make mutants-ci JOBS=3`` on the 30 rows, on the shared 8-core machine, took
608 s and 1,512 s of CPU time, with 29 mutants killed and 1 waived. The
builds and test runs took 1,507 s of it, as below.

=========== ========= =========== ====== ======
part        Verilator C++ compile run    total
=========== ========= =========== ====== ======
baselines   27 s      638 s       119 s  783 s
mutants     110 s     496 s       118 s  724 s
=========== ========= =========== ====== ======

Not covered
-----------

* Toggle and expression coverage are not measured.
* Progress of ``qh_dma_export`` is proved for waits of up to 16 cycles and
  an export period of 0 or 1. A slave or an accumulator grant that waits
  longer is outside the proof, and so is a record started by a period count,
  although the RTL, as read, runs a record the same way whatever the period.
* A wrong length of the last burst of an export record was not found by the
  ``axi`` task within 10 minutes, because it shows only after about 600
  cycles, and ``abc pdr`` needs longer than that to find a counterexample so
  deep. The ``progress`` task fails on a last burst one beat too long, as
  above.
* Formal covers three units. Ordering and progress in ``qh_sched``, the ACM
  read-modify-write forwarding, the solver and ``qh_dma_load`` rely on
  simulation only.
