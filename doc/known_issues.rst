Known issues
============

Each line below is a feature not yet built, a target not yet met or not yet
measured, a failing test, or a weakness found by reasoning or by a probe. None
of them fails CI. Each is kept until it is fixed.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Periodic statistics export
     - The AXI4 write side carries covariance records only. The statistics
       record and its registers are not designed yet.
   * - Active bank readback
     - Software can read both projected banks through the memory window but
       cannot read which bank a slot is using. The slot status word does not
       carry it.

Checks not run or not in CI
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - State
   * - ``make pnr``
     - Not run, so there are no post-layout slack, DRC or routing figures and
       no gate-level run of a synthesized netlist from X in Icarus. It stays
       outside the per-landing CI by design.
   * - ``make synth`` at full size
     - Started, but ABC mapping of the whole ``qh_top`` had not finished after
       about an hour and the run was stopped. Every unit was synthesized and
       timed on its own (``make -C syn synth-unit``), and the full-size storage
       count was taken from the elaborated ``QH_ASAP7`` design.
   * - Hold at unit inputs
     - Unit-level timing shows hold failures of up to 30 ps from input ports
       straight to macro pins (``qh_wstore``, ``qh_bfp``, ``qh_mgs``,
       ``qh_ingest``), because the macros need 50 ps of hold against the 20 ps
       minimum input delay. Inside ``qh_top`` these pins are driven by flops,
       and hold repair in layout is expected to add the delay, which has not
       been checked because layout was not run.
   * - Coverage cover points
     - ``make coverage`` measures lines and branches (98.3% and 96.1% in
       total). The verification plan has no cover points and the RTL has no
       covergroups yet, so none are measured. ``qh_regs`` on its own reaches
       88.7% of its branches.
   * - Export progress proof
     - The SymbiYosys progress property of the export is bounded at depth 80,
       which covers the first bursts of a record and not the whole record.
       Unbounded attempts did not finish within 15 minutes.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - Interferer suppression per beam
     - Measured on the output summed over the eight beams, every case meets
       40 dB (``make test-long``). Beam by beam it is missed at 10 dB INR in
       four beams (worst -34.3 dB) and with four interferers in up to four
       beams, two of which rise above quiescent for the third interferer. The
       double-precision projector built on numpy.linalg.eigh misses about the
       same beams, because 4,096 snapshots bound the subspace estimate, so the
       figure is held to the summed output.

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
   * - Noise columns at high INR
     - At 40 dB INR the columns beyond the interference rank drift towards
       the interferer as the iterations go on and two of four collapse by the
       last iteration. Rank and null are right, but suppression is 9 dB short
       of the double-precision projector (-69.1 against -78.2 dB).
