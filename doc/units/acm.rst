Covariance engine (qh_acm)
==========================

``qh_acm`` accumulates the array covariance of every nulled slot. It takes a
finished snapshot half from ingest, walks the slots of the half in ascending
order and adds each snapshot's 528 products x_i conj(x_j) into the slot's
accumulators. Sixteen complex MAC lanes cover one accumulator row of 16 triangle
entries a cycle, so a snapshot takes 33 cycles. The accumulators live in one
1R1W RAM of 1056 rows of 1024 bits (row ``slot*33 + r`` holds entries 16r to
16r + 15 of the slot, 32+32 bits each), and every row is updated by a
read-modify-write.

The unit also keeps the per-slot window state, raises a close when a window
ends, and serves two read ports into the accumulators, one for ``qh_bfp`` and
one for the covariance export. Port reads go ahead of the pass.

The pass controller (``qh_acm_ctrl``) sequences the slots of a half, issues
the rows and keeps the window state and the closes. The snapshot loader
(``qh_acm_load``) fills the vector buffer, and ``qh_acm_rdport`` serves the two
read ports. The lanes (``qh_acm_lanes``) are 16 entries (``qh_acm_entry``),
each with the multiply, accumulate and magnitude of one lane, and the lane
controller (``qh_acm_lane_ctrl``). The lane controller contains the triangle
table, the valid bits and row tags of stages S0 to S4, the RAM addresses of
the pass and the magnitude OR over the row and the slot. ``qh_acm_store``
contains the accumulator RAM and the select that gives its read port to a
port read in place of the pass. ``qh_acm`` and ``qh_acm_lanes`` contain only
instances and wiring.

Ports
-----

=============== ========================== ======================================
port            modport                    use
=============== ========================== ======================================
``clk``         input                      600 MHz clock
``rst_n``       input                      synchronous reset, active low
``snap``        ``qh_snap_if.acm``         half hand-over, ``busy``, snapshot reads
``close``       ``qh_close_if.source``     close record and its release
``bfp_acc``     ``qh_acc_rd_if.provider``  closed-window readout for ``qh_bfp``
``export_acc``  ``qh_acc_rd_if.provider``  row reads for the covariance export
=============== ========================== ======================================

Pass
----

``snap.handover`` is accepted only while ``busy`` is low. The unit copies the
half's tags in that cycle and raises ``busy`` in the next one. ``busy`` stays
high until every slot of the half has been handled, the pipeline has drained and
every close owed by the half has been raised. A close may still be waiting for
its release when ``busy`` falls.

A slot needs work when its tag has any of valid, start or close set. Slots are
handled strictly in ascending order. For each valid slot the loader reads the
four beats of the snapshot (``rd_en``, ``rd_slot``, ``rd_beat``, data
``SnapReadLatency`` cycles later) into a vector buffer one slot ahead of the
lanes, so only the first slot of a pass waits for its vector. Consecutive valid
slots then follow each other without a gap.

Row r of a slot puts entry 16r + k on lane k. The lane's operand pair (i, j)
comes from ``qh_tri_lut``, a constant table written by
``scripts/gen_tri_lut.py``. The accumulator address is ``slot*33 + r``, formed
as ``slot*32 + slot`` when the slot is taken and then counted up.

A pass over 32 valid slots with no close lasts 32 x 33 row cycles, plus 8
cycles to the first row and 7 cycles of drain, counted from the hand-over cycle
to the first cycle with ``busy`` low. Each granted port read adds one cycle.

Blanked snapshots
-----------------

The blanked bit of a tag is not copied at the hand-over, because the burst
detector may still set it for up to 7 cycles after it. The unit reads a valid
slot's blanked bit from ``snap.tags`` in the cycle in which it would begin the
slot's rows, which is the cycle before row 0 enters the issue stage. That
cycle comes when the slot's vector is in the buffer, so it is never earlier
than 8 cycles after the hand-over. The bit is read once for every valid slot
of the half, and the bits of the half must not change from cycle 8 on.

A blanked snapshot is absent. Its vector is dropped from the buffer, no row is
issued, and the snapshot counts only in the window's blanked count. Its start
and close marks act as they do for a half with no snapshot of the slot. The
hand-over and the row timing are those of an unblanked half, and a blanked slot
takes about 8 cycles in place of its 33 rows, so a pass can only get shorter.

Pipeline
--------

The row path is five stages. A port read holds the issue and S0 stages for one
cycle, the cycle after its grant, and leaves a bubble behind them. The later
stages never stall.

======= =================================================================
stage   work
======= =================================================================
issue   row counter, (i, j) table, operand select from the vector buffer
S0      accumulator RAM read, four 8x8 partial products per lane
S1      RAM output registered, products combined to x_i conj(x_j) (17 bits)
S2      32-bit accumulate, or the product alone on a window's first snapshot
S3      RAM write, magnitudes of both parts and their OR over the row
S4      OR over the slot's rows, stored as the slot's OR after the last row
======= =================================================================

A row is written three cycles after its read. The pass reads each row once per
pass, and no row is read again while it is still in S1 to S3, so the pass itself
never needs forwarding.

Window state
------------

Each slot has its own state in flops. It is reset to the values given.

=================== ============ =================================================
field               reset        meaning
=================== ============ =================================================
fresh               1            window has no snapshot yet, reads return zero
snapshot count      0            snapshots accumulated in the window, saturating
clipped count       0            of those, snapshots tagged clipped, saturating
blanked count       0            snapshots left out as blanked, saturating
magnitude OR        0            OR of abs(re) and abs(im) over the 528 entries
                                 after the latest accumulation, 32-bit magnitudes
readable            0            the last close's sums may be read without stale
generation          0            the ``gen`` tag of the window's start
=================== ============ =================================================

Because a slot starts fresh after reset, no accumulator row is ever read before
it has been written. A slot that receives snapshots without a start since reset
accumulates into the fresh window it has from reset.

Tags
----

The tag bits of a slot select one of the sequences below. The snapshot is
accumulated only where the tag is valid and not blanked.

================= =================================================================
start, close      sequence
================= =================================================================
0, 0              accumulate
1, 0              start the window (fresh, counts 0, OR 0, new generation), then
                  write the products without reading
0, 1              accumulate, then close after the last row, or with no snapshot
                  only read out the window
1, 1              close the old window, wait for its release, then start the new
                  window and write the products without reading
================= =================================================================

A window whose start had no snapshot stays fresh, and its first snapshot in a
later half is also written without reading.

A blanked snapshot changes the sequences as follows. With neither mark the
blanked count goes up by one. A blanked start opens the window fresh with a
blanked count of 1. A blanked close adds one to the blanked count and is
placed in the arm register at once, where a close after rows would wait for
its last row, so the pass goes on to the next slot. With both marks the old
window is still closed and released first, and the new window then opens with
a blanked count of 1. A window whose every snapshot was blanked closes with a
snapshot count of 0 and reads as zero.

Closes
------

A close reports ``close.info`` with ``close.valid`` high for one cycle.

================= ===============================================================
field             value
================= ===============================================================
``slot``          the closing slot
``gen``           generation recorded at the window's start
``snap_count``    snapshots accumulated in the window
``clip_count``    clipped snapshots accumulated in the window
``blank_count``   blanked snapshots of the window, counted from its start
``mag_or``        the slot's magnitude OR, including the last accumulation
================= ===============================================================

A close that follows an accumulation is raised once the slot's last row has been
written and its OR is complete, 7 cycles after that row was issued. The pass goes
on with later slots meanwhile. A close without an accumulation is raised when the
slot is taken.

At most one close is outstanding. It is outstanding from its ``close.valid``
cycle until ``close.done`` is seen, which may be in the cycle after
``close.valid`` or any later cycle. A further close waits until then, and so
does any write to the closed slot and any restart of its window. In a pass with
one close the pass therefore loses only the cycles taken by the port reads.
While ``close.export_hold`` is high, the pass also waits before it writes or
restarts the slot in ``close.export_slot``. The export lowers the hold within
1,024 cycles of the close.

Read ports
----------

Both ports carry ``req``, ``slot`` and ``row`` from the requester. ``gnt`` is
combinational: ``bfp_acc.gnt`` equals ``bfp_acc.req``, and ``export_acc.gnt``
is ``export_acc.req`` while ``bfp_acc.req`` is low. Both are low in reset. A
read granted in cycle g returns ``rvalid`` on its own port with ``rdata`` and
``stale`` in cycle g + ``AccReadLatency`` (g + 2). ``rdata`` and ``stale`` are
shared by the two ports.

The request is registered in cycle g, and the read takes the RAM read port and
holds the pass in cycle g + 1. The stall is driven from a flop because a stall
taken straight from ``req`` does not reach the issue logic and the window state
within the 600 MHz cycle. ``rdata`` comes from the RAM output through the
forwarding select and is not registered again. The read returns the row as it
stands after every accumulation that had reached S1 by cycle g. Such a row is
forwarded from the write path while it is still in flight, and a row in the
issue or S0 stage in cycle g is returned as it was before that accumulation. A
fresh slot returns zero.

``stale`` is low when the slot's readable bit was set in cycle g. The bit is set
in the ``close.valid`` cycle of the slot and cleared when the pass takes the slot
for an accumulation or restarts its window. A read is therefore not stale from
the ``close.valid`` cycle up to the next hand-over whose tags mark the slot valid
or start, and for a close carried out together with a start, up to its
``close.done``. The data of a stale read is not defined, except that a fresh
slot reads as zero. A read of a slot that has not closed since reset is stale.

Reset
-----

While ``rst_n`` is low ``busy``, ``rd_en``, ``close.valid``, both ``gnt`` and both
``rvalid`` are low, and no hand-over, ``close.done`` or read request is taken. In
the first cycle after reset the unit accepts a hand-over and grants reads. Reset
discards the pass in progress and every window, and all slots start fresh.

Checker
-------

``qh_acm_checker`` is bound to every instance by ``qh_acm_bind``. It asserts:

* hand-over only while ``busy`` is low, ``busy`` in the cycle after, snapshot
  reads only while busy and only of slots tagged valid, no RAM write while idle
* exactly one close for each close tag of the half before ``busy`` falls, a
  one-cycle ``close.valid``, no close while one is outstanding, ``close.done``
  only for an outstanding close
* no accumulator write to a slot between its close and ``close.done``
* the grant rules, the port latency both ways, the RAM read in the cycle after
  the grant, one RAM read per cycle and the port address ``slot*33 + row``
* a port read of a row in S1, S2 or S3 in the grant cycle returns the value
  written by that row, and a read of a fresh slot returns zero
* no pass read of a row that is still in S1 to S3
* each valid slot's blanked bit read once per pass, never before cycle 8 after
  the hand-over, the valid slots' blanked bits unchanged from that cycle while
  busy, and no write to a slot whose snapshot was blanked in the pass
* the quiet ports in reset

Its cover points ``c_acm_blanked_snapshot``, ``_start``, ``_close`` and
``_close_start`` count blanked snapshots by their marks, ``c_acm_blanked_late``
a blanked bit that changed after the hand-over and was read in cycle 8, and
``c_acm_blanked_window`` a close with no snapshot and a nonzero blanked count.

Verification
------------

The unit testbench ``dv/unit/acm/tb_qh_acm.sv`` runs ``qh_acm`` and ``qh_bfp``
together against models of ingest, ``qh_sched``, the export and the solver's
triangle reads. Its reference sums every window exactly in 64-bit integers, and
every port read that is not stale, every close record and every triangle row is
compared with it. The stimulus covers random start and close tags, missing
snapshots, closes with and without a snapshot, close and start together, all 32
slots valid at the nominal and at the peak rate (with ``busy`` overruns),
releases in the cycle after the close, random export reads of any slot, a reset
in mid-pass and a hand-over and a port read in the first cycle after reset.
The bench's export reader never holds the pass (``close.export_hold`` is tied
low), so the wait on the export is not exercised there.

Later phases add blanked snapshots, with the reference leaving them out. Each
tag shows a random blanked bit until a random cycle from 0 to 7 after the
hand-over and the final bit from then on. These phases run random tags with
20% blanked at the nominal rate, all slots at the peak rate with the first
valid slot of each pass taking its final bit in cycle 7, a burst and then a
quiet spectrum of slot 30 with an overrun between them, a planned sequence of
slot 12 with close and start together on blanked snapshots and with fully
blanked windows that are solved to a zero matrix, and passes with 30% and with
all slots blanked. The phases of release 1.0 draw the same random numbers as
before the blanked tags were added. The bench fails if the first row of a pass
enters the issue stage fewer than 8 cycles after the hand-over, or if a pass
with blanked slots is longer than the plain pass. ``make build/unit/acm/passed``
runs it and prints the figures below (seed 1).

================================================================ ========
measured figure                                                  cycles
================================================================ ========
pass, 32 valid slots                                             1,071
pass, 32 valid slots, one solved close read out and exported     1,137
pass, 32 valid slots, about 30% blanked                          659
pass, 32 valid slots, all blanked                                259
hand-over to the first row at the issue stage, earliest          9
hand-over to the first blanked-bit read, earliest                8
================================================================ ========
