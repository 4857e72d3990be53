Known issues
============

Every feature of the first release is built, and so is the pulse blanking of
release 1.1, whose sign-off runs are not finished. The targets not yet met or
not yet measured, the failing tests and the weaknesses found by reasoning or
by a probe are listed here until they are fixed, and none of them fails CI.

Failing tests
-------------

The 4,096-spectrum runs hold the suppression target for every beam and every
interferer on its own, measured from the committed bank read back over the
memory window. The five runs below miss it in some cells and are listed as
known failures in ``dv/tb/tests_long.list``. In every one the double-precision
projector built on numpy.linalg.eigh misses the same worst cell before any
rounding, because the estimate from 4,096 snapshots leaves a residual that is
large against quiescent sidelobes already 30 to 95 dB below the main lobe.
Where the design is more than 3 dB short of that projector, its weights before
rounding were found within 1.3 dB of it, and the loss is the rounding to 12+12
bits. The design's subspace was within a sine angle of 5e-5 of the
eigenvectors of its own block-floating-point triangle in the cases examined.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Result
   * - ``solver_inr10``
     - One interferer at 10 dB INR misses -40 dB in beams 0, 3, 4 and 7,
       worst -34.2 dB (beam 4) against -34.9 dB for the double-precision
       projector.
   * - ``solver_near_pair``
     - Interferer 1 of the near pair misses in beams 3 and 7, worst -35.5 dB
       (beam 7) against -34.6 dB for the double-precision projector.
   * - ``solver_four``
     - Four interferers at 20 to 35 dB INR miss in 8 cells. The worst is
       +24.1 dB (beam 7, interferer 2, double-precision projector +21.7 dB),
       where the quiescent sidelobe toward that interferer is about -95 dB,
       so a 40 dB drop from it cannot be reached with 12-bit weights. Five
       cells are 3 to 6 dB worse than the double-precision projector, and in
       one (beam 3, interferer 3) that projector meets the target. Rank 4
       matches.
   * - ``solver_four_wide``
     - Four interferers at 40, 30, 20 and 10 dB INR. The 10 dB interferer
       misses in five beams, worst -36.6 dB (beam 2) against -37.7 dB for the
       double-precision projector, with a rounding floor of -62.6 dB. Every
       cell of the other three meets the target (worst -48.1 dB).
   * - ``solver_dead_elements_4096``
     - Beam 7 gives -28.5 dB against -34.8 dB for the double-precision
       projector. That projector's weights rounded by the same rule give
       -28.5 dB.

Two of the pulse-blanking long runs miss their targets and are listed as
known failures in ``dv/tb/tests_long.list``. Both run at the reset
parameters (T = 8, a = 10, H = 1, L = 8), and every blank decision, sum and
count in them equals the model, so the misses come from the detection rule
and its parameters, not from the design's arithmetic.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Result
   * - ``blank_dme_one_steady``
     - One steady interferer at 25 dB INR with DME pulse pairs at 40 dB INR.
       With blanking on the solve finds rank 2 against the target of 1,
       because part of the pulse energy is kept (second eigenvalue 160 times
       the noise, against 8,000 times with blanking off). At 2,700 pairs a
       second some pairs overlap, a blanked run reaches L = 8, the detector
       re-seeds on a burst, and two burst snapshots of seed 1 enter the
       window. In the model, L = 12 keeps none for this stimulus, so the reset
       value of ``BLANK_RUN`` is too short for such traffic, and the
       specification's advice that L exceed the longest burst plus H does not
       cover overlapping pairs. Suppression of the steady interferer is
       -47.1 dB, which meets -40 dB but is 3.6 dB short of the -50.7 dB of the
       same seed's run without pulses (target within 1 dB). With blanking off
       the rank is 2 and the suppression -49.3 dB.
   * - ``blank_dme_four_steady``
     - Four steady interferers at 10 to 40 dB INR with the same pulses. The
       rank is 4 as required. The 40 dB DME lies below (T - 1) times the
       steady total, so the detector does not blank it (specification,
       section False blanking and detection limit). Suppression against the
       run without pulses is -7.3 dB (40 dB source, -61.4 against -54.1 dB)
       and +2.0 dB (30 dB source, -53.1 against -55.2 dB), both outside the
       1 dB target, and within 1 dB for the 20 and 10 dB sources.

The short test ``cov_remap_start_pending`` is a known failure of the
covariance model, not of the design. A remap that lands while a window's
start mark is pending after an aborted spectrum makes the window short, as the
schedule unit document gives and the design does, and the model solves it.

The short test ``solver_projection_saturation`` in ``dv/tb/tests.list`` is a
known failure against the invariant that ||Q^H w'|| stays below 2^-10 of
||w||. A projected element can be up to sqrt(32) times the largest quiescent
element, so a beam needs up to three bits of headroom. When a quiescent beam
uses the full 12 bits at shift 0, the projector cannot lower the shift
further and saturates the parts that outgrow 12 bits, as the solver unit
document gives under Requantization. With full-scale weights at shift 0 on
beams 0 to 3 the test sees 2^-4.4, where beams 4 to 7 at shift 1 reach
2^-14.0. A quiescent beam with a shift of 3 or more, or with weights at most
2^-3 of full scale, always has that headroom. A fix needs a shift below 0 in
the beamformer or a beam scaled whole at the cost of its gain, and neither is
built.

Checks not run or not in CI
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - State
   * - ``make pnr``
     - Of the 30 designs of the plan, 29 have been routed with the present
       config and SDC, and each of them meets every layout criterion
       (synthesis document, section Results). ``wstore_ram`` has not been
       routed, after four attempts. The first
       stopped in detailed placement, after timing repair had grown it from
       12,843 cells to 48,251. With its macros placed by hand on a wide die
       and its arbitration ports kept together, the second passed detailed
       placement with an estimated setup slack at WC of -198.3 ps on one
       port-to-port path, from the ``loaded`` inputs through a 256:1 select
       to ``wproj.lock_loaded``. That select is now registered inside
       ``qh_wstore_ram``. The third attempt, on that RTL, passed global
       routing with an estimated setup slack at WC of -28.2 ps, on the
       projector's read select from the ``q_rvalid_beat`` flop to a
       ``wproj.q_rdata`` output. Its detailed routing took 14.1 GB within
       three minutes beside two other layouts and was stopped for memory.
       The read select is now registered once per 64 output bits. The
       fourth attempt, on that RTL, passed global routing with an estimated
       setup slack at WC of +8.4 ps and hold at BC of +0.2 ps, and its
       detailed routing was killed by the out-of-memory killer at 24.3 GB in
       its first iteration (synthesis document, section Results). The best
       figure is therefore the +8.4 ps estimate, and the sub-unit needs a
       machine to itself with fewer router threads for its detailed
       routing.
   * - ``make ci`` run time
     - ``.ci/run`` from a clean clone took 42 minutes on two cores, which
       meets the aim of under 100. That run failed on the cover-point report
       after every stage had run, and its fix touched only the top checker.
       The run after the fix passed in 16 minutes on five cores. Neither ran
       on an idle machine, and the eight-core figure has not been measured
       again.
   * - Cover points of blanked closes
     - Of the 13 top-checker cover points that pair a blanked close with the
       close before or after it, only blanked-then-solved and
       unmapped-then-blanked are reached by a top-level test. The other 11
       are reachable and are waived in ``dv/coverage/cover_waivers.txt``
       until a test like ``close_outcome_pairs`` plans blanked windows among
       the other outcomes. The single blanked close and every cover point of
       the ACM, schedule, register and blank checkers are reached.
   * - Pulse-blanking sign-off
     - Release 1.1 is not declared, and VERSION still reads 1.0. Of the
       layout designs whose RTL pulse blanking changed, ``qh_blank``,
       ``qh_sched``, ``qh_dma`` and ``qh_acm_ctrl`` meet every criterion
       (README, section Layout results). ``qh_regs_control`` was stopped in
       detailed routing to free the machine, and ``ingest_reduced`` has not
       been laid out on the changed ``qh_ingest``, so their rows are from the
       RTL before pulse blanking.
   * - Gate-level checks
     - ``make gate-reset`` and ``make gate-test`` pass on the ``make synth``
       netlist of the RTL with pulse blanking, but only
       ``beam_unloaded_zero`` with seed 1 has run at gate level, with
       blanking off as after reset. The Verilator run models the
       combinational cells by their Liberty functions rather than the
       platform's Verilog models, and no gate-level run simulates delays.
       ``make gate-reset`` needs 7.3 GiB.
   * - Hold at unit inputs
     - Unit-level timing before placement shows hold failures of up to 30 ps
       from input ports straight to macro pins (``qh_wstore``, ``qh_bfp``,
       ``qh_mgs``, ``qh_ingest``). In layout, ``qh_bfp`` meets input hold
       at BC after repair with +12.7 ps, and ``qh_mgs`` missed it by 0.2 ps
       in its first attempt (``hostrd.addr[8]`` to its Q-store macro) and
       meets it with +3.5 ps in its second, +20.9 ps in its third and +17.1 ps
       in its fifth, on the present RTL.
       ``ingest_reduced`` meets it with
       +0.6 ps in its first attempt and +8.8 ps in its second. ``qh_wstore``
       is laid out only as sub-units, of which every one but ``wstore_ram``
       meets input hold. ``wstore_ram`` has not been routed, and its estimate
       after global routing misses hold by 0.2 ps from the ``stage_rows``
       input to the write data of a quiescent macro.
   * - Register collisions not reached
     - A counter's saturation at 2^32 - 1 is out of reach of a top-level
       simulation and is reached only by the ``regs_edges`` unit testbench
       (``make build/unit/regs_edges/passed``), which presets counters near
       the top. That bench also writes clears, ``IRQ_STATUS`` and
       ``STALE_SLOTS`` in the cycle of random events, but it requires one
       such meeting of each kind, not one on every counter or bit. At the top
       level a clear meeting an event in its exact cycle is swept on 14
       counters and on the ``IRQ_STATUS`` bits FRAME_ERROR, DROP, RING_ERROR,
       WRITE_ERROR and WINDOW_TIMEOUT only, the last by
       ``window_timeout_irq`` and in that bench on its ``qh_regs_control``
       instance. ``TABLE_STATUS.REJECT``, which is outside that bench, is
       probed by ``regs_meet_table_reject``, which offers a clear
       while a rejected ``TABLE_WRITE`` is in flight and the reverse, with the
       halves of both writes skewed. The second write's later half was taken
       2 to 8 cycles after the first's and up to 7 cycles before the first
       response was taken, and its response rose 4 to 10 cycles after that.
       Every pair took effect in issue order, so REJECT read clear after a
       clear behind a rejection and set after a rejection behind a clear.
       No pair placed a clear in the cycle of a rejection, and by the rule
       that a write waits for the response ahead of it none can, so the rule
       that such a rejection leaves the flag set is not exercised at the top
       level.
       No test places a ring read error in the cycle of an
       enable that clears ``RING_STATUS.ERROR``. An error answers a read of an
       entry, while BUSY is high, and an enable is refused while BUSY is set,
       so the meeting seems out of reach at the ports. This was also found by
       reasoning and has not been probed.
   * - Interface rules without a test
     - These rules of the interface document have no test at the top level.
       No solve with ``SOLVER_TOLERANCE``, ``SOLVER_COLLAPSE`` or
       ``SOLVER_ALPHA`` at its largest value (0xFFFF) has its result checked.
       A ring of 65,535 entries is never wrapped, because ``RING_HEAD``
       reaches the last entry only after 65,534 loads. ``EXPORT_PERIOD`` 255
       and ``STATS_PERIOD`` 65,535 are never run to a due record, and neither
       record sequence number is run past 2^16 - 1, nor SPECTRUM past
       2^32 - 1. The ready rules of the host port (section
       AXI4-Lite) are checked in every cycle only by the ``regs_edges`` unit
       testbench on ``qh_regs``. The top-level test solver_remap_wrap_256
       remaps a slot 256 times during its solve and checks that the commit is
       discarded. No top-level test remaps a slot a multiple of 256 times
       between its close mark and its close, so the short outcome of such a
       close (section Registers, under Slot status) is checked only by the
       schedule unit testbench, the covariance model's self-test and the
       assertions of ``qh_sched_checker``.
   * - Stale rule at its ends
     - A ``FAIL_COUNT`` held at 15 under ``STALE_LIMIT`` 15 and a
       ``STALE_LIMIT`` written below a slot's count are reached only by the
       schedule unit testbench, which expects one event per reaching of the
       limit and none after it, as the interface document gives in section
       Control and schedule. No top-level test reaches either case.
   * - Inputs during reset
     - ``reset_live_inputs`` and ``reset_live_mid_traffic`` (seeds 1 and 2)
       run resets of 1, 2 and 16 cycles with every input live on its clock
       edges, the second inside an export record, a weight load and a
       memory-window read. Both pass. Every other test drives the valid and
       ready inputs low in reset, as AXI4 asks of a reset source. After
       ``rst_n`` rises, ``m_axi`` is answered by a slave that was reset with
       the block, as the interface document requires of the interconnect, so
       no test offers an ``m_axi`` response without a request after reset.
       The inputs in reset are random per cycle and not swept, the data
       outputs are not checked in reset because the document gives no value
       for them, and no gate-level run has live inputs in reset.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Detail
   * - Weak bursts beside a strong steady source
     - Detection is on the total snapshot power, so a burst below about
       (T - 1) times the steady total is not blanked. In
       ``blank_weak_dme_beside_steady`` (steady sources at 40, 20, 15 and
       10 dB INR, a 30 dB DME) no snapshot is blanked, the DME takes a column
       and the 10 dB source is left at +0.6 dB, against -38.7 dB without the
       pulses. ``blank_level_sweep`` against a 25 dB steady source blanks no
       burst at 27 and 30 dB, 23% at 33 dB and every burst from 35 dB up. A
       clipped snapshot is not made a detection, because a steady source that
       clips would then be blanked throughout.
   * - Low thresholds
     - The mean is updated by kept snapshots only, so with a dominant
       noise-like steady source and T of 2 or less it falls until the run
       limit re-seeds it, and far more snapshots are blanked than the e^-T of
       an exact mean (specification, section False blanking and detection
       limit). The model blanked 39% of the snapshots with 18 re-seeds at
       T = 2 on a 40 dB noise-like source.
   * - Area of ``qh_blank``
     - The detector bank synthesizes to 23,250 cells (3,066 um2), against
       the few thousand cells of the architecture's estimate. Its 32 detector
       states are flops with a 32-way read select and a write decode on every
       field.
   * - Group after an input stop inside its channel
     - A weight-load group for channel c waits while the last weight read was
       beat 0, 1 or 2 of c. If the input stops inside c's four beats, the group
       and the ring wait until the input resumes and beat 3 of c or a beat of
       another channel is read. A group started in the gap would let the rest
       of that spectrum of c use new weights after its first beats used the
       old ones.
   * - Export hold inside a pass
     - When a close and a start of one slot are pending together, the ACM
       waits up to 1,024 cycles for the export to read the closed rows, which
       can cost an ACM overrun at the next boundary.
   * - Collapse fraction resolution
     - ``SOLVER_COLLAPSE`` counts in units of 2^-16, so a collapse fraction
       below 2^-16 cannot be programmed.
   * - Noise columns and tolerance
     - Columns beyond the interference rank seldom settle within a tight
       tolerance, so such solves usually run to the maximum iteration count.
   * - Column order after a warm start
     - With interferers lying along single inputs (eigenvalues 4096 and 1024
       times the noise on inputs 1 and 2), warm-start columns 1 and 2 came out
       as mixtures of about 40 and 60% after 8 iterations, with their Rayleigh
       quotients out of order. The projection was exact because the subspace
       was right, but a rank decision per column can then differ from the
       eigenvalue rule. This was seen while building ``solver_rank_threshold``.
   * - Projector cycle count
     - The projector reads each quiescent row three times, because a beam's
       scale needs its largest w' element before any row is written, and it
       takes 1,693 cycles at rank 4 against about 1,100 in the architecture's
       budget. The close-to-commit target is still met.
   * - Null depth at high INR
     - At 40 dB INR the worst beam is 11 dB short of the double-precision
       projector (-52.3 against -63.3 dB) while meeting the target. Columns
       beyond the rank do not enter the projection, and the gap is the 12-bit
       rounding of the weights, because the same projector rounded by the
       same rule gives -52.3 dB.
   * - Statistics collision in one cycle
     - A statistics record and a covariance export that come due in one cycle
       cannot be told apart at the ports from a statistics record that comes
       due just after the covariance record started, so
       ``stats_export_collisions`` checks one record per close and a single
       switch point instead of the cycle itself. The ``c_stats_skip_busy``
       cover point counts both.
   * - Mutant builds of benches that share files
     - ``scripts/mutants`` copies ``rtl/`` and the bench's own folder into
       each mutant's tree. The ``wstore_edges`` bench includes the design
       block of the ``wstore`` bench from ``dv/unit/wstore``, and
       ``mem_asap7`` reads the file list of ``dv/unit/mem``, so neither bench
       builds there. No row of the mutant table uses them.
   * - Elaboration check and split interfaces
     - ``make elab`` passed a version of the ``qh_wstore`` split in which one
       interface port was connected to two sub-modules, each driving part of
       it. The synthesis flow tied the outputs of that interface low, which
       only a warning in its log and the unit's cell count showed. A module
       split is therefore checked by a unit synthesis as well as by
       ``make elab``.
   * - Test wall-clock limit under load
     - ``scripts/run_tests`` stops a test after 900 s of wall-clock time. On
       a machine with a load average near 30, ``cov_stale_unmapped`` (then
       about 2 minutes alone, now about 16 s of CPU with its filler spectra
       cut) reached that limit once. A heavily loaded CI machine can fail a
       long test this way.
   * - Copies of one spectrum after a drop
     - When two identical expected spectra can each be a flagged spectrum and
       lead to the same later deliveries, no output tells them apart, and the
       output check takes the later copy as delivered. If the design
       admitted the earlier copy between two drops, the indices of the
       dropped spectra name the other copy. The drop count is not affected.
       A flagged spectrum still undecided at the end of a drain is settled
       once no beat has been accepted for 256 cycles and the output FIFO is
       empty. A beamformer latency above 256 cycles, which the specification
       does not exclude, would settle it early and could fail a correct
       output.
   * - Hit counts of forked runs
     - The solver tests that fork their first run,
       ``regs_meet_window_solver``, which forks its run without window reads,
       and ``ring_tail_meets_head_move``, which forks about 30 short probes,
       write one coverage file from each process, so the merged hit counts of
       the points reached before a fork are counted once for each process. Whether a point
       is hit is not affected.
   * - Order of commit request and close in ``solver_commit_then_stale``
     - The test lets the hand-over sos through a fixed 1,200 cycles after the
       SOLVE_DONE interrupt. With the present design the commit request then
       comes about 450 cycles after the hand-over and about 770 cycles before
       the STALE interrupt of the overrun close, as logged by the test under
       ``make top-tests``. A change in the cycle count of the projector or of
       the ACM pass can move the request out of that window. The test then
       fails and reports that the order was not reached, and the delay must
       be measured again.
   * - Memory-window reads failed by cut spectra
     - The longest waits of a memory-window read that the interface document
       gives (section Where requests meet) were found by reading the RTL and
       hold for whole spectra only. ``window_wait_whole_spectra`` measures
       them under whole spectra, and with seeds 1 and 2 every read stayed
       within them. A run of cut spectra can hold a read off for as long as
       the run lasts. The read then ends in SLVERR at the wait limit that
       section gives, so the host cannot read that window while the run
       lasts, and a register read issued behind it waits only until that
       response. Such a SLVERR sets ``IRQ_STATUS.WINDOW_TIMEOUT``, which
       tells it apart from the SLVERR of an unmapped address, but no counter
       records how many reads failed. ``window_wait_cut_spectra``,
       ``window_wait_cut_projected`` and ``window_timeout_irq`` drive such runs
       at the top level, where the bound regs checker requires the bit after
       every timed-out read and never otherwise. The ``regs_edges`` unit
       testbench tests the limit, the discarded late answer and the bit
       against a model of the memories and of the interrupt registers.
   * - Projector lock and groups held off by cut spectra
     - An ``sos`` in every cycle restarts the weight read at beat 0 of channel
       0 in every cycle, so the beamformer takes the shift table and
       quiescent RAM 0 in every cycle. The projector's lock read and a group's
       shift word, and while channel 0 is on quiescent weights also a group's
       row 0 and the projector's reads of beat 0, then wait for as long as the
       run lasts. The solver and the descriptor ring stall with them, and
       each resumes when the run ends. The ``wstore_edges`` unit testbench
       measures the lock read, which is not granted in 200 such cycles and is
       granted 3 cycles after the last one. The group and projector-read
       cases were found by reasoning and have not been probed.
   * - Commit boundary in the tracked solver
     - The covariance model cannot place a commit, because the projector's
       request is not seen at the ports. With the solver tracked, the bench
       ties each commit to its boundary by reading the two commit counters
       after every boundary, so the time from a solved close to its commit
       comes from the design. cov_solver_overrun bounds it by the 40,000-cycle
       latency target, and the other two overrun tests run longer solves
       with no bound. A close carried out in the pass of the boundary that
       decides a commit is taken to find the solver free. The tests written
       before tracking was added still set the solver's busy state from
       fixed spans.
   * - Move placement in ``solver_overrun_remap_store``
     - The test places one move per seed inside the warm-start store, from
       write times that forked runs find by reads about seven cycles apart.
       A word written within those bounds of the move is not judged (three
       of 32 with seed 1), so the cycle from which the store refuses writes
       is known to a few cycles only. The solver unit testbench places a
       remap in the cycle of the store's first write and in the cycle of its
       first write after column 0. The forked runs read from 2,000 cycles
       before SOLVE_DONE, and a store that starts earlier fails the test with
       a message saying so.
   * - Ring tail moved behind the head
     - A ``RING_TAIL`` written while the ring is enabled onto an entry that
       ``RING_HEAD`` has already passed cannot be told apart from an advance,
       so the ring reads those entries again with their old descriptors and
       loads their sets again, as the interface document gives.
       ``ring_tail_behind_head`` drives it on an idle ring and behind two
       queued entries, and ``ring_tail_meets_head_move`` in the cycles
       around a move of ``RING_HEAD``. Software that moves the tail back to
       reload entries gets every entry up to the new tail loaded again.
   * - Sampling cycle of a ``RING_HEAD`` read
     - The interface document gives the cycle in which a counter or
       ``SLOT_STATUS`` read samples its register, but not that of a
       ``RING_HEAD`` read, so the move of ``RING_HEAD`` cannot be placed
       exactly from the ports. ``ring_tail_meets_head_move`` therefore checks
       only that a ``RING_TAIL`` write on the entry being read is refused up to
       the first read handshake that returns the new head, and accepted from
       some later cycle. With seeds 1 and 2 it is accepted from two cycles
       after that handshake. If a ``RING_HEAD`` read sampled in the cycle after its
       handshake, as a counter read does, a write carried out in the cycle
       after the move would still be refused, one cycle later than the rule of
       the interface document, section Descriptor ring and export, gives. Software that waits for a
       read to return before it writes is not affected.
   * - Disable while a descriptor is read
     - The interface document says that an entry whose set is being read when
       the ring is disabled is finished, but not what happens to an entry
       whose descriptor address has been issued and not yet accepted or
       answered. ``ring_error_while_finishing`` disables the ring with that
       address held by ``arready`` and accepts either outcome, the entry landing
       whole with ``RING_HEAD`` past it or leaving no trace. With seeds 1 and
       2 the entry was finished.
   * - Selects shortened in the reduced-size layouts
     - ``proj_reduced`` and ``ingest_reduced`` keep the worst setup path of
       their full units, but their beam and channel-table selects are one and
       three levels shorter. In synthesis those paths showed from 19.7 ps less
       to 212.5 ps more slack than in the full units, so their layout does not
       show the full units' timing on them. In the full units' synthesis
       these paths have at least 64 ps more slack than the worst path, and
       no layout of the full units has been run. ``proj_reduced`` has 32,374
       cells, because 2 beams gave a worst path 140 ps faster than the full
       unit's.
