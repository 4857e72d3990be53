Quahog-RFI specification
========================

Quahog-RFI forms eight beams from 32 array inputs in each of 256 coarse
channels and removes up to four interferers from the beams of up to 32 of
those channels. A nulled channel occupies one of 32 slots. Each slot integrates
its channel's array covariance over a window of N_int spectra. When the window
closes, one shared solver estimates the interference subspace Q, the projector
writes w' = w - Q(Q^H w) into the slot's idle weight bank, and the bank switches
at the next spectrum boundary.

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
tags take the pending start and close marks and the slot generations. A tag's
valid bit is set when all four beats of the slot's channel were written, and
its clipped bit when any of them had a sample at full scale (a part equal to
-128 or 127).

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

A close reports the slot, the generation of the closing window, the number of
snapshots and clipped snapshots the window took, and the OR over its entries of
the magnitudes of both parts. The OR is kept per slot from its latest
accumulation, so a close without a snapshot in its half reports the right value.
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
4. A close that finds the solver busy is not solved (overrun).
5. Any other close is solved.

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

