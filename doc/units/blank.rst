Pulse blanker (qh_blank)
========================

``qh_blank`` holds the 32 burst detectors of pulse blanking. It watches the
beat stream that ingest presents to the beamformer, sums the power of every
complete snapshot of a mapped channel, runs the slot's detector on it and
returns one decision per captured snapshot to ingest, which writes it into the
snapshot's blanked tag. It also sends one counter event per blanked snapshot
and one per re-seed to ``qh_regs``. The detection rules and the detector state
are those of the specification, section Pulse blanking. The unit has no
handshake and never stalls the beat stream.

The unit is a snapshot front end (``qh_blank_snap``), which frames the
snapshots, samples the parameters at each boundary and sums the power, and the
detector bank (``qh_blank_detect``), which holds the state of every slot and
takes one snapshot at a time through a six-stage pipeline.

Ports
-----

=========== ========================= ==============================================
port        modport                   use
=========== ========================= ==============================================
``clk``     input                     600 MHz clock
``rst_n``   input                     synchronous reset, active low
``beat``    ``qh_beat_if.sink``       presented beats, slot lookup, sos and abort
``slotmap`` ``qh_slotmap_if.monitor`` ``remap``, aligned with the sos beat
``blank``   ``qh_blank_if.blank``     capture of each beat 3 in, decisions out
``csr``     ``qh_blank_csr_if.blank`` register values in, ``blanked`` and
                                      ``reseed`` events out
=========== ========================= ==============================================

The parameter ``Slots`` (default ``NumSlots``) sets the number of detectors. A
bank of fewer detectors gives slot s the detector s mod ``Slots``, and a remap
of any of those slots unseeds it. Only the formal harness uses a smaller bank.

Snapshots and parameters
------------------------

A snapshot opens on beat 0 of a beat with ``slot_hit`` and takes the slot from
that beat. Beats 1, 2 and 3 of the same channel must follow in order, with any
number of idle cycles between them. Any other beat, or an abort, closes the
snapshot without a result, and an abort in the cycle of an sos beat closes it
ahead of that beat. The snapshot is complete at its beat 3.

``csr.cfg`` is sampled when an sos beat is on the beat stream, which is one
cycle after ingest accepted it on ``s_axis``. The values in force for a beat are
those sampled by the latest sos beat, or the live ones on the sos beat itself.
A snapshot takes them at its beat 0 and carries them to its write-back, so a
boundary that comes right after its beat 3 does not reach it. The sampled
values reset to zero. Only their enable bit matters before the first boundary,
and it is clear, so no detector changes until then.

``blank.capture`` and ``blank.capture_half`` are read in the cycle of beat 3 and
travel with the snapshot. An uncaptured snapshot runs its detector like any
other and sends its counter event, but no decision.

Pipeline
--------

Cycle 0 is the cycle in which the snapshot's beat 3 is on the beat stream.
Beats 0 to 2 go through the first three steps in the same way, and only beat
3 goes on to the detector.

====== ===========================================================================
cycle  step
====== ===========================================================================
0      16 squares of 8 bits (re^2 and im^2 of the eight samples), capture latched
1      two sums of eight squares, 18 bits each
2      P = accumulator + both sums (21 bits), state read with forwarding
3      T x mean[35:12] as two 24 x 4 partial products, P * 2^15 - mean (37 bits),
       s = min(a, bit length of kept), P > FLOOR, hold and run tests, increments
4      32-bit product, difference shifted right arithmetically by s
5      detection compare, step, updated mean (36-bit add)
6      decision, ``blanked`` or ``reseed`` on the ports, state write-back
====== ===========================================================================

Each stage holds one arithmetic step on any path. The product of T and mean[35:12] is split by the two nibbles of T so that no
stage holds a full 24 x 8 multiply behind the state read. Synthesized alone,
the unit meets 600 MHz at the slow corner (synthesis document, section
Units).

The decision of a captured snapshot is asserted in cycle 6 after its beat 3,
which is the latest the interface allows, and ``csr.blanked`` or ``csr.reseed``
in the same cycle. ``decision_blanked`` is set only with ``decision``. A
decision is sent for every captured snapshot, with ``decision_blanked`` clear
while blanking is disabled. Consecutive snapshots end at least 4 cycles apart,
so the pipeline holds at most two.

Every output is registered, and ``decision``, ``blanked`` and ``reseed`` are
also gated with ``rst_n``, so they are low from the first cycle of reset.

State
-----

The state of the 32 detectors is kept in flops, 65 bits a slot and 2,080 in
all, below the 4,096-bit line. ``seeded`` is the only field that is reset. The
other fields of an unseeded detector are never used, because its next enabled
snapshot seeds it, so they hold whatever they held.

A write-back writes ``hold`` and ``run`` and sets ``seeded``. A kept or
seeding snapshot also writes ``mean`` and ``kept``. A blanked one leaves them
untouched, and a snapshot with blanking disabled writes nothing.

Forwarding
----------

A framing restart can bring a slot's channel back right after its beat 3, so
two snapshots of one slot can end 4 cycles apart. The later one then reads its
state in cycle 2 while the earlier one writes back in cycle 6 of its own, the
same clock cycle. The read takes the fields written in that cycle from the
write-back stage instead of the flops. The read-modify-write is four cycles
long, so a snapshot of the same slot that ends 5 or more cycles later finds the
written state in the flops, and no other stage needs forwarding.

Unseeding
---------

At a boundary that samples enable set after the previous boundary sampled it
clear, every detector is unseeded, and at a boundary with ``remap`` set for a
slot, that slot's detector is. The unseed is registered and takes effect one
cycle after the sos beat, in the cycle at which every snapshot that ended
before the boundary has read its state. In that cycle it clears ``seeded``,
which takes priority over a write-back landing in the same cycle, and it marks
every snapshot of the detector in stages 2 to 5 so that its write-back is
dropped. A write-back that is dropped is not forwarded either. The decisions
and counter events of those snapshots still come out, computed on the state as
it was before the boundary. The first snapshot of the slot after the boundary
reads its state no earlier than cycle 5 after the sos beat. By then every
earlier snapshot of the slot has written back or been marked.

A write-back that lands in the cycle of the unseed is still forwarded, because
only a snapshot that ended before the boundary can read in that cycle.

Reset
-----

Reset unseeds every detector, empties the pipeline, so snapshots in flight send
no decision and no event, and sets the sampled parameters to zero. In the first
cycle after reset the unit takes a beat, including an sos beat that samples the
parameters.

Checker
-------

``qh_blank_checker`` is bound to every instance by ``qh_blank_bind``. It frames
the snapshots of the beat stream on its own, carries each one's slot, capture,
half, enable and run limit for six cycles, and asserts:

* ``remap`` only with an sos beat, ``capture`` only at beat 3 of a beat with
  ``slot_hit``
* a decision exactly 6 cycles after every captured complete snapshot and at no
  other time, with its slot and half, and ``decision_blanked`` equal to
  ``blanked`` when a decision is sent
* ``blanked`` and ``reseed`` only 6 cycles after a complete snapshot with
  blanking enabled, and never both in one cycle
* no blanked snapshot after a run of L blanked snapshots of its slot, counted
  at the decisions since the slot's last other snapshot, its last unseeding
  boundary or reset
* no blanked snapshot and no re-seed for the first snapshot of an unseeded
  slot, leaving out snapshots that ended before the unseeding boundary
* the unseed one cycle after its boundary, ``seeded`` clear in the cycle after
  it, and a write-back only of an enabled snapshot that was not dropped
* ``mean`` and ``kept`` of a detector change only in the cycle after a kept or
  seeding write-back to it, never with a blanked one
* ``decision``, ``blanked`` and ``reseed`` low in reset

Its cover points, which the coverage report reads, are listed below.

======================== ============================================================
cover point              case
======================== ============================================================
``c_blank_seed``         an unseeded detector seeded
``c_blank_detect``       a snapshot blanked on a detection
``c_blank_hold_only``    a snapshot blanked on hold alone
``c_blank_reseed``       a candidate at the run limit re-seeds the detector
``c_blank_floor``        a power above T x mean kept because it is not above FLOOR
``c_blank_enable``       a boundary that enables blanking
``c_blank_remap_unseed`` a remap that unseeds a seeded detector
``c_blank_discard``      a write-back dropped by an unseed
``c_blank_param_change`` parameters changed at a boundary with a snapshot in flight
``c_blank_forward``      a state read that takes the write-back of the same cycle
======================== ============================================================

Formal verification
-------------------

``dv/formal/qh_blank.sby`` proves with two detectors (``Slots`` = 2) and a free
beat stream, register values and remap that every ``blanked`` event belongs to
an enabled snapshot and that no run of blanked snapshots of a detector is
longer than the run limit of the snapshot that would extend it. The proof is a
k-induction of depth 12 with the detection result, the power and the updated
mean cut into free values. The wrapper, its invariants and the results are
described in the coverage and formal verification document, section
``qh_blank``.

Verification
------------

The unit testbench ``dv/unit/blank/tb_qh_blank.sv`` drives the beat stream as
ingest presents it and checks the unit against its own model of the detectors,
written from the detection rules and updated one snapshot at a time in stream
order, with the unseed of a boundary applied after every snapshot that ended
before it. Every decision is checked for its slot, half and blanked bit, every
``blanked`` and ``reseed`` event for its kind and order, and both for a latency
of 1 to 6 cycles after their beat 3. Whenever the stream is idle long enough for
the pipeline to empty, the state of all 32 detectors is compared with the
model.

The stimulus covers beats at one a cycle and with gaps, powers from all zero to
full scale (every sample -128, P = 2^20) with bursts and level steps, early sos
restarts and channel errors at every beat, one slot on channel 0 restarted at
one beat a cycle so that its snapshots end 4 cycles apart, remaps, enable edges
and parameter changes at boundaries 1 to 7 cycles after a slot's beat 3,
register writes between boundaries, captured and uncaptured snapshots, whole
spectra, a slot kept until its count saturates at 2^15, and resets in mid-traffic
with an sos beat in the first cycle after each.

A directed phase seeds a detector on a burst at an enable, at a remap and at a
re-seed, follows it with snapshots at a constant steady power and then sends
the same burst again. With T of 4 and 8, bursts of 10 and 100 times the steady
power and a of 7 and 15, the second burst must be detected after exactly the
count of kept snapshots that the specification gives (section False blanking
and detection limit) and not one snapshot earlier. All 48 cases agree with the
table.

``make build/unit/blank/passed`` runs the testbench with its default seed, and
``+seed=N`` selects another.
