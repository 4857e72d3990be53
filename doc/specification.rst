Quahog-RFI specification
========================

Quahog-RFI forms eight beams from 32 array inputs in each of 256 coarse
channels and removes up to four interferers from the beams of up to 32 of
those channels. A nulled channel occupies one of 32 slots. Each slot integrates
its channel's array covariance over a window of N_int spectra. When the window
closes, one shared solver estimates the interference subspace Q, the projector
writes w' = w - Q(Q^H w) into the slot's idle weight bank, and the bank switches
at the next spectrum boundary. A per-slot pulse detector can leave snapshots
that carry a strong burst out of the covariance.

The block runs on one clock, ``clk``, at 600 MHz, with one synchronous
active-low reset, ``rst_n``. There is no second clock domain, so every reset is
a whole-block reset.

Conventions
-----------

Beam output is y_b = w_b^H x, so for weight w = (wr, wi) and sample x = (xr, xi)
each input contributes wr*xr + wi*xi to the real part and wr*xi - wi*xr to the
imaginary part. Covariance is R = sum of x x^H over the window, entry
R_ij = sum of x_i conj(x_j), kept as its upper triangle. Entry (i, j) with
i <= j has index n = i(65 - i)/2 + (j - i), so the 528 entries run row by row.
Row r of 16 entries (r = 0 to 32) holds entries 16r to 16r + 15.

The spectrum boundary is the cycle in which ingest accepts a well-framed sos
beat. Everything that takes effect at a boundary applies to that beat and all
later ones.

Complex values are packed with the real part in the low half and the imaginary
part in the high half, both two's complement. Everything seen at the ports and
registers is given in the Quahog-RFI interface document, and each unit's
pipeline and tables in its own unit document.

Weights
-------

A channel's weight set is 256 weights of 12+12 bits and one shift word (the
shift of beam b in bits 4b+3 to 4b). Weight (b, i) is for beam b and input i.
Inside the block a weight row {channel, beat} holds the 64 weights of inputs 8
beat to 8 beat + 7 for all beams, weight (b, 8 beat + j) at position 8b + j.

In host memory a weight is one 32-bit word, real part in bits 11:0 and
imaginary part in bits 27:16, other bits ignored. Word b*32 + i holds weight
(b, i). The 1024 bytes of weights are followed by one 64-bit word whose low 32
bits are the shift word and whose upper 32 bits are ignored, 1032 bytes in all.

Slots
-----

The channel-to-slot table maps each channel to at most one slot, and no two
channels to one slot. The host writes a shadow copy and then commits it. The
shadow becomes active at the next boundary. A write to the shadow that would
map a second channel to a slot is rejected and flagged. At the boundary where
the shadow takes effect, every slot whose channel changed (mapped, unmapped or
moved) is remapped. A remap increments the slot's generation, clears its
use-projected bit, its consecutive-failure count and its warm start, and makes
its open window short.

Snapshots and windows
---------------------

Ingest writes the four beats of every mapped channel into the current snapshot
half at {slot, beat}. When a capture begins at a boundary, the half's per-slot
tags take the pending start and close marks and the slot generations, and
their blanked bits are cleared. A tag's valid bit is set when all four beats of
the slot's channel were written, its clipped bit when any of them had a sample
at full scale (a part equal to -128 or 127), and its blanked bit when the
slot's detector blanked the snapshot (section Pulse blanking).

At the next boundary the finished half is handed to the ACM if the ACM has
released the other half. The marks it carried are then no longer pending. If
the ACM still holds the other half, the finished half waits and is handed over
at the first later boundary that finds the other half released. Until then no
spectrum is captured, and the ACM overrun counter increments at every boundary
that finds no free half. A half whose spectrum is aborted is discarded and its
marks stay pending, so they ride on the next capture.

Slot k's windows are spectra kP + mN_int to kP + (m+1)N_int - 1, P = N_int/32,
counted from the schedule's restart. A window's start mark is set for its first
spectrum and its close mark for its last.
Every boundary counts as one spectrum of the schedule, whether or not the
spectrum is later aborted or lost to an overrun. The schedule restarts at the
first boundary after the block is enabled and at the first boundary after N_int
is changed, and that boundary starts spectrum 0. A restart discards every open
window without a close or an outcome and opens slot k's next window at
spectrum kP.

The marks carried by the half handed over at a boundary are not attached to
the capture that begins at the same boundary, so no mark acts twice. A framing
error after the last beat of a complete spectrum aborts nothing. That spectrum
keeps its output and its capture, and the error is counted.

Covariance
----------

The ACM takes the valid slots of a half in ascending order and adds the
snapshot's 528 products into the slot's accumulators. Entries are 32+32-bit
two's complement and are exact. A slot whose window has started but has no
snapshot yet reads as zero. A start snapshot writes its products without
reading. A pending close is carried out after the slot's last accumulation in
that half, or alone when the half has no snapshot for the slot. When a close
and a start are pending together, the old window is read out before the start
snapshot overwrites it.

A snapshot whose tag is blanked is absent. It is not accumulated, its start and
close marks act as they do for a half with no snapshot of the slot, and it
counts in neither the snapshot nor the clipped count. It counts instead in the
blanked count of the window it would have joined, which saturates like the
other two. A blanked snapshot that carries a close alone therefore counts in
the closing window, and one that carries a start, with or without a close,
counts in the new window, which reads as zero.

A close reports the slot, the generation of the closing window, the number of
snapshots, clipped snapshots and blanked snapshots the window took, and the OR
over its entries of the magnitudes of both parts. The OR is kept per slot from
its latest accumulation, so a close without a snapshot in its half reports the
right value.
The ACM writes the closing slot again only after ``qh_sched`` reports that
every reader that must finish first has done so (the decision not to solve, or
the end of the solver's 33 row reads). It also waits while the export of the
slot's latest close is still reading rows, for at most 1,024 cycles from the
close. Normally the next write to the slot comes a spectrum later and finds
the export done. When a close and a start are pending together, the wait falls
inside the pass and can cost an ACM overrun at the next boundary, but the
export record stays complete. After a close the slot's 33 rows stay readable
until the next pass writes the slot. A read after that returns the stale flag.

Solve and commit
----------------

At a close ``qh_sched`` applies these rules in order and counts each outcome:

1. A close of an unmapped slot is not solved (unmapped).
2. A window whose generation differs from the slot's current generation, or
   whose slot was remapped after its first spectrum and before the close, is
   not solved (short).
3. A window whose clipped-snapshot count exceeds the clip limit is not solved
   (clipped).
4. A window whose blanked-snapshot count exceeds the blank limit is not solved
   (blanked).
5. A close that finds the solver busy is not solved (overrun).
6. Any other close is solved.

A window whose every snapshot was blanked reads as zero. Unless the blank limit
rejects it, it is solved to rank 0 and commits a return to quiescent weights.

Every outcome other than solved and unmapped raises the slot's
consecutive-failure count, and an applied commit clears it. When the count
reaches the stale limit (a limit of zero disables the rule), the slot returns
to quiescent weights at the next boundary and the stale interrupt is raised.

A solve runs ``qh_bfp`` (block floating point), ``qh_mgs`` (subspace) and
``qh_proj`` (projection) in turn, and the solver is busy from the close until
the commit is applied or discarded. The projector locks its channel against
weight-load groups from its first quiescent read until its last, writes the
idle bank and its shift word, and requests a commit. At the next boundary the
slot's active bank flips and use-projected is set, provided the slot has not
been remapped at any boundary since the close. Otherwise the commit is
discarded and counted, however many remaps there were, so a generation that has
wrapped back to its old value does not let it through. A remap at the same
boundary is applied first. Rank 0, or a channel not loaded since reset, commits
a return to quiescent weights.

Weight loads
------------

A group writes one channel's four rows and shift word from the staging buffer.
A group starts only when ingest is not inside that channel's four beats and the
projector does not hold the channel's lock, and until the group completes, a
weight read of that channel takes its unwritten rows from staging. Every
spectrum therefore uses all old or all new weights and shift of a channel. The
BF's weight read always wins a RAM port. Loading a channel sets its loaded bit.

Pulse blanking
--------------

Aircraft navigation transponders (DME) send pulses that fill one to three
spectra of a channel and are often far stronger than the array noise. In the
covariance such a burst takes a solver column for a source that is absent most
of the time, or biases the estimate of the steady interferers. ``qh_blank``
keeps one detector for each slot and decides, for every complete snapshot of a
mapped channel, whether the snapshot is blanked, which leaves it out of the
covariance. The detectors see the beats that ingest presents to the
beamformer. The beam output is not blanked, and every output beat is the same
with blanking enabled or disabled.

A complete snapshot is one whose four beats were presented for a channel
mapped to the slot, with no abort between its beat 0 and its beat 3. The
detector runs on every complete snapshot, whether its spectrum is captured,
aborted after that beat 3 or lost to an ACM overrun, so its state does not
depend on ACM timing. A snapshot cut by an abort before its beat 3 does not
reach the detector. Blanking does not depend on the window schedule being
enabled.

Detector
~~~~~~~~

Each detector holds the state below, all zero while it is unseeded.

====== ==== ===============================================================
field  bits meaning
====== ==== ===============================================================
mean   36   running mean of P, unsigned, 21 integer and 15 fraction bits
kept   16   snapshots kept since the last seed, saturating at 2^15
hold   4    snapshots still to blank after the latest detection
run    8    consecutive blanked snapshots
seeded 1    the mean holds a value
====== ==== ===============================================================

The power P of a snapshot is the sum of re^2 + im^2 over its 32 samples, an
unsigned 21-bit value of at most 2^20. The parameters are fields of the
blanking registers (interface document, section Pulse blanking).

=========== =========================== ========================================
parameter   register field              use
=========== =========================== ========================================
enable      ``BLANK_CONTROL.ENABLE``    blanking on
T           ``BLANK_CONTROL.THRESHOLD`` threshold, unsigned 4.4, used below
                                        as its raw 8-bit value
a           ``BLANK_CONTROL.SHIFT``     averaging shift, 0 to 15
H           ``BLANK_CONTROL.HOLD``      snapshots blanked after a detection, 0
                                        to 15
L           ``BLANK_RUN.VALUE``         longest blanked run, 0 to 255
FLOOR       ``BLANK_FLOOR.VALUE``       power at or below which nothing is
                                        detected, 21 bits
=========== =========================== ========================================

A detector takes these steps for each complete snapshot of its slot, in exact
integer arithmetic:

1. With enable clear the snapshot is kept and the state does not change.
2. An unseeded detector seeds: mean = P * 2^15, kept = 1, hold = 0, run = 0
   and seeded = 1. The snapshot is kept.
3. The snapshot is a detection when P * 2^7 > T * mean[35:12] and P > FLOOR,
   where mean[35:12] is the upper 24 bits of the mean and the product is 32
   bits wide. It is a candidate when it is a detection or hold is not zero.
4. A candidate with run >= L re-seeds the detector as in step 2 and is kept.
   Any other candidate is blanked, hold becomes H after a detection and
   hold - 1 otherwise, run increments, and mean and kept do not change.
5. A snapshot that is not a candidate is kept. With s = min(a, bit length of
   kept), mean becomes mean + ((P * 2^15 - mean) >> s), with the difference
   taken as a signed 37-bit value and the shift arithmetic (rounding toward
   minus infinity). kept becomes min(kept + 1, 2^15) and run becomes 0.

The bit length of kept is 1 for a count of 1, 2 for 2 and 3, 3 for 4 to 7, and
so on up to 16 for 2^15. Every blanked snapshot is counted in
``CNT_BLANKED`` and every re-seed of step 4 in ``CNT_BLANK_RESEEDS``. A seed in
step 2 is not counted.

With T read as 4.4 and the mean as 21.15, a detection is P > T * mean with the
mean cut to 3 fraction bits. The mean stays between 0 and 2^35. A
``THRESHOLD`` below 0x10 (T < 1) makes a snapshot at the mean a detection, and
an L of 0 re-seeds at every candidate, so nothing is blanked.

The shift s gives the snapshots that follow a seed a large weight, 1/2 for the
first and falling to 2^-a once kept reaches 2^(a-1), so a seed taken on a
burst is pulled down to the steady level within a few spectra (section False
blanking and detection limit). With a = 0 the mean is the last kept power. The
run limit keeps a level change that outlasts a burst from blanking a slot for
good. After L blanked snapshots in a row the next candidate seeds the detector
at the new level, so L should exceed the longest burst, in spectra, plus H.

Parameters and seeding
~~~~~~~~~~~~~~~~~~~~~~

A snapshot uses the parameter values sampled at the boundary that started its
spectrum, so a register write never applies to part of a snapshot. The cycle
from which a write is seen is given in the interface document, section Where
requests meet.

Every detector is unseeded by reset and at a boundary that samples enable set
after the previous boundary sampled it clear. A slot's detector is also
unseeded at the boundary where the slot is remapped. A snapshot whose beat 3
came before such a boundary is taken first, with its decision and its counter
event, and the unseed follows it, so that snapshot's change to the state is
lost. The slot's first snapshot after the boundary seeds the detector.

The snapshots of one slot are taken in the order of their beats, each with the
state left by the one before. This holds however close together they come, as
when an early sos brings the slot's channel back a few cycles after its beat 3.

The detector does not look at clipping. A clipped snapshot is not a detection
by itself, because a steady source that clips would then be blanked
throughout.

Blanked snapshots
~~~~~~~~~~~~~~~~~

A blanked snapshot sets the blanked bit of its tag in the half it was captured
into, also when the decision comes after that half has been handed to the ACM.
A snapshot that was not captured, such as one during an ACM overrun, sets no
tag. A blanked snapshot of an aborted spectrum sets the tag of a half that is
discarded. Both are counted in ``CNT_BLANKED`` like any other.

The ACM leaves a blanked snapshot out of the covariance and counts it in its
window's blanked count (section Covariance). A window that holds more blanked
snapshots than ``BLANK_LIMIT`` is not solved (section Solve and commit), and the
covariance export record carries the blanked count.

False blanking and detection limit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Detection compares total power, so false blanking depends on how P spreads
about its mean. In a channel with noise alone, P is the sum of 32 complex
Gaussian powers and has a Gamma distribution of shape 32, and P exceeds T times
its mean with probability e^-x (1 + x + x^2/2! + ... + x^31/31!), x = 32T. A
dominant steady source that is noise-like in its channel (a digital downlink)
makes P nearly exponential, and the probability is then e^-T.

The detector's mean is taken over kept snapshots only. For independent
snapshots it settles at the value m that equals the mean of those values of P
at or below T m, not at the mean of P. For noise alone this changes the rate
only at T = 1.5, to 6.3e-3. For the steady source it raises the rate at low T,
and at T = 2 or below no such mean above zero exists. The mean then falls until
the run limit re-seeds the detector, and a large share of the snapshots is
blanked.

The table gives the probability that a snapshot is a detection. The figures are
computed from these distributions, not measured.

==== ========= ========== ======================== ========================
T    THRESHOLD noise only steady source, true mean steady source, kept mean
==== ========= ========== ======================== ========================
1.5  0x18      5.9e-3     2.2e-1                   no settled mean
2    0x20      3.6e-6     1.4e-1                   no settled mean
3    0x30      1.0e-14    5.0e-2                   1.2e-1
4    0x40      8.7e-25    1.8e-2                   2.8e-2
6    0x60      3.6e-47    2.5e-3                   2.7e-3
8    0x80      4.1e-71    3.4e-4                   3.4e-4
12   0xC0      2.9e-121   6.1e-6                   6.1e-6
==== ========= ========== ======================== ========================

Each detection blanks 1 + H snapshots while the run stays below L. For
independent snapshots with detection probability p the share blanked is
1 - (1 - p)^(1+H), about (1 + H) p.

The mean tracks the channel's total power, steady sources included, so a burst
is detected only when it lifts P above T times that total. A burst weaker than
about (T - 1) times the steady total is not blanked and enters the covariance
like any other source, where at its duty cycle it can still take a solver
column. At the reset value T = 8 a burst must carry about seven times the
channel's steady power. A lower T detects weaker bursts at the false-blank rate
of the table. The long runs ``blank_weak_dme_beside_steady`` and
``blank_level_sweep`` measure this limit, and their results are listed in the
README, section Measured results.

A seed taken on a burst, at an enable, a remap or a re-seed, sets the mean to
the burst's power. The next table gives the fewest kept snapshots at a constant
steady power S that must follow such a seed, on a burst of power r S, for a
second burst of the same power to be detected. The counts are computed with
the steps above at FLOOR 0 and hold for every a of 7 or more. A smaller a can
shorten them.

==== ============ ============ ============= ==============
T    r = 10       r = 30       r = 100       r = 1000
==== ============ ============ ============= ==============
4    7            5            5             4
6    24           10           8             7
8    96           17           13            12
12   not detected 40           24            21
==== ============ ============ ============= ==============
