Known issues
============

Each line below is a target not yet met or not yet measured, a failing test,
or a weakness found by reasoning or by a probe. None of them fails CI. Each is
kept until it is fixed. Every feature of the first release is built.

Failing tests
-------------

The 4,096-spectrum runs hold the suppression target for every beam and every
interferer on its own, measured from the committed bank read back over the
memory window. The four runs below miss it in some cells and are listed as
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

Checks not run or not in CI
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - State
   * - ``make pnr``
     - Only ``qh_sched`` and ``qh_regs`` have finished layout, and both meet
       every criterion. ``qh_dma`` met hold after the hold-buffer cap was
       raised but had not finished routing. ``qh_bfp``, ``qh_mgs``,
       ``qh_proj``, ``qh_ingest`` and the sub-units of ``qh_bf``,
       ``qh_acm``, ``qh_mvu`` and ``qh_wstore`` have not been run.
   * - Layout of ``qh_acm_lanes`` and the top of ``qh_wstore``
     - ``qh_acm_lanes`` (about 78,000 cells) is one module with no sub-module
       to lay out on its own, and the logic of ``qh_wstore`` above its
       sub-modules (weight read path, arbitration, staging forwarding, about
       20,000 cells) is left out by the sub-unit split. Both need an RTL split
       or a larger machine before they can be laid out.
   * - ``make synth`` at full size
     - The hierarchical run of ``qh_top``, taken on the RTL before the
       statistics export and the active-bank readback were added, finished
       in 88 minutes with 704,970 cells and 221,108 um2. Hold at BC is met
       (+11.6 ps), and setup at WC misses by 5.6 ps on two endpoints in the
       first multiply stage of lane 0 of ``qh_mvu`` (``a1_q`` to
       ``split2_q``), where a pre-placement buffer chain on the operand takes
       290 ps. The run has not been repeated on the present RTL.
   * - Gate-level checks
     - The synthesized netlist has not been run through a top-level test or
       the Icarus start from X, and there is no make target for them yet.
   * - Hold at unit inputs
     - Unit-level timing before placement shows hold failures of up to 30 ps
       from input ports straight to macro pins (``qh_wstore``, ``qh_bfp``,
       ``qh_mgs``, ``qh_ingest``). Hold repair in layout is expected to add
       the delay, which is checked only for the units laid out so far.
   * - Cover points with no test
     - ``make coverage`` reports every SVA cover point. Two have no test yet
       and are waived in ``dv/coverage/cover_waivers.txt``: a collapse of
       column 0 (``c_collapse_column0``), which needs a window whose
       covariance is zero along the first column of the slot's warm start,
       and a timed-out first address in the cycle another export comes due
       (``c_export_skip_both``).
   * - Export progress proof
     - The SymbiYosys progress property of the export is bounded at depth 80,
       which covers the first bursts of a record and not the whole record.
       Unbounded attempts did not finish within 15 minutes.
   * - Export ``axi`` proof time
     - Since statistics records share the write channel, the ``axi`` task of
       ``qh_dma_export`` took 788 s of its 900 s ``FORMAL_TIMEOUT`` on a
       heavily loaded machine. A busy CI machine can time it out, which fails
       ``make formal``.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Detail
   * - Group after an input stop inside its channel
     - A weight-load group for channel c waits while the last weight read was
       beat 0, 1 or 2 of c. If the input stops inside c's four beats, the group
       and the ring wait until the next beat of another channel arrives.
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
   * - Statistics beat read path
     - The statistics writer reads each beat from the copies in
       ``qh_ingest`` and ``qh_sched`` through multiplexers of up to 32 ways,
       flop to flop across unit boundaries in one cycle. The path has not
       been timed in a full-size synthesis.
