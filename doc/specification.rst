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
a whole-block reset. While ``rst_n`` is low no port accepts a transfer and every
valid and ready output is low. In the first cycle after ``rst_n`` rises every
port accepts a transfer.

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
part in the high half, both two's complement.

Input stream
------------

Each ``s_axis`` beat carries eight samples of 8+8 bits, sample j in bits
16j+15 to 16j. ``s_axis_tuser[7:0]`` is the channel and ``s_axis_tuser[8]`` is
sos. A channel takes four consecutive accepted beats, and beat b carries inputs
8b to 8b+7. A spectrum is channels 0 to 255 in order, 1024 beats, with sos on
channel 0 beat 0 only. ``s_axis_tready`` is high in every cycle out of reset.

Framing
~~~~~~~

Ingest checks every accepted beat against the position it expects. The
following are framing errors, each with its own counter.

============== =====================================================================
kind           condition
============== =====================================================================
early sos      sos with channel 0 while a spectrum is in progress and not complete
missing sos    a beat without sos where channel 0 beat 0 of a new spectrum is expected
channel        a beat whose channel differs from the expected one, or sos with a
               nonzero channel
============== =====================================================================

A framing error aborts the spectrum in progress. An early sos is itself a
well-framed sos, so it is also a boundary and starts the next spectrum. After
any other error, beats are discarded until the next sos with channel 0. Beats
before the first sos after reset are discarded without an error. An aborted
spectrum is not captured for covariance.

Beam output
-----------

Each channel leaves as four ``m_axis`` beats. Beat m carries beam 2m in bits
31:0 and beam 2m+1 in bits 63:32, each 16+16. A beam sum over the 32 inputs is
shifted right by the beam's shift s (0 to 15). For s > 0, 2^(s-1) is added
before an arithmetic shift (round half up). The result saturates to
[-32768, 32767] on each part. A channel whose quiescent weights have not been
loaded since reset outputs zero.

``m_axis_tlast`` marks the last beat of a spectrum. ``m_axis_tuser[0]`` (drop)
is set on the first beat of the first spectrum delivered after one or more
spectra were dropped. ``m_axis_tuser[1]`` (error) is set, with TLAST, on the
last beat written of an aborted spectrum.

The output FIFO holds 1536 beats. A spectrum is admitted when its first output
beat arrives if at least 1024 FIFO entries are free, counting a beat held in
the serializer as used. A spectrum that is not admitted is discarded whole and
counted. An aborted spectrum that had written no beat leaves nothing.

Weights
-------

A channel's weight set is 256 weights of 12+12 bits and one shift word (the
shift of beam b in bits 4b+3 to 4b). Weight (b, i) is for beam b and input i.
Inside the block a weight row {channel, beat} holds the 64 weights of inputs 8
beat to 8 beat + 7 for all beams, weight (b, 8 beat + j) at position 8b + j.

In host memory a weight is one 32-bit word, real part in bits 11:0 and
imaginary part in bits 27:16, other bits ignored. Word b*32 + i holds weight
(b, i). The 1024 bytes of weights are followed by one 64-bit word whose low 32
bits are the shift word, 1032 bytes in all.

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
The schedule restarts when the block is enabled and at the first boundary after
N_int is changed. A restart discards every open window without a close, counts
each as short, and opens slot k's next window at spectrum kP.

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
the end of the solver's 33 row reads). After a close the slot's 33 rows stay readable until the next pass writes the
slot. A read after that returns the stale flag.

Solve and commit
----------------

At a close ``qh_sched`` applies these rules in order, and each outcome is
counted: an unmapped slot, or a window whose generation differs from the slot's
current generation or that is otherwise short, is not solved; a window whose
clipped-snapshot count exceeds the clip limit is not solved; a close that finds
the solver busy is an overrun and is not solved. Every outcome except an
unmapped slot raises the slot's consecutive-failure count, and an applied
commit clears it. When the count reaches the stale limit (a limit of zero
disables the rule), the slot returns to quiescent weights at the next boundary
and the stale interrupt is raised.

A solve runs ``qh_bfp`` (block floating point), ``qh_mgs`` (subspace) and
``qh_proj`` (projection) in turn, and the solver is busy from the close until
the commit is applied or discarded. The projector locks its channel against
weight-load groups from its first quiescent read until its last, writes the
idle bank and its shift word, and requests a commit. At the next boundary the
slot's active bank flips and use-projected is set, provided the slot's
generation still equals the one recorded at the close. Otherwise the commit is
discarded and counted. A remap at the same boundary is applied first. Rank 0,
or a channel not loaded since reset, commits a return to quiescent weights.

Weight loads
------------

A group writes one channel's four rows and shift word from the staging buffer.
A group starts only when ingest is not inside that channel's four beats and the
projector does not hold the channel's lock, and until the group completes, a
weight read of that channel takes its unwritten rows from staging. Every
spectrum therefore uses all old or all new weights and shift of a channel. The
BF's weight read always wins a RAM port. Loading a channel sets its loaded bit.

Host address map
----------------

The AXI4-Lite port decodes a 20-bit byte address. Every access is a 32-bit
word. Reads of the memory windows wait for a free RAM cycle, so their latency
varies. Writes to the memory windows, and accesses to unmapped addresses,
return SLVERR.

=================== ===================== ====================================
range               contents              word at offset
=================== ===================== ====================================
0x00000 to 0x00FFF  registers             see the register map
0x40000 to 0x7FFFF  quiescent weights     channel*256 + beam*32 + input
0x80000 to 0x8FFFF  projected weights     bank*8192 + slot*256 + beam*32 + input
0x90000 to 0x903FF  shift table           channel
0x90400 to 0x904FF  bank shift words      bank*32 + slot
0xA0000 to 0xA3FFF  warm-start Q          slot*128 + column*32 + element
=================== ===================== ====================================

A weight reads as real part in bits 11:0 and imaginary part in bits 27:16, sign
extended to bits 15:12 and 31:28. A warm-start Q element reads as 16+16.

Counters and interrupts
-----------------------

Every event counter is 32 bits and saturates at 2^32 - 1. A write of any value
to a counter clears it. When an event arrives in the cycle a clear takes
effect, the counter reads 1 afterwards. Interrupt status bits are set by events
and cleared by writing one. An event in the cycle its bit is cleared leaves the
bit set. ``irq`` is high while any enabled status bit is set.

Host memory
-----------

The AXI4 master uses 64-bit data, bursts of at most 16 beats that never cross a
4 KB boundary, ID 0 for weight-load reads and ID 1 for export writes.

Weight loads come from a descriptor ring of 16-byte entries at ``RING_BASE``.
Bits 39:0 of the first 64-bit word are the address of the channel's 1032-byte
weight set (8-byte aligned) and bits 7:0 of the second word are the channel.
The ring holds ``RING_SIZE`` entries. The host advances ``RING_TAIL`` past the
entries it has written and the block advances ``RING_HEAD`` past each entry
whose group has been handed to the weight store. Enabling the ring sets
``RING_HEAD`` to zero. The ring runs while it is enabled and head differs from
tail, one channel at a time. A read response other than OKAY, on a descriptor
or on weight data, stops the ring with the channel uncommitted, sets the ring
error status and raises its interrupt. The ring stays stopped until it is
disabled and enabled again.

A covariance export record for slot s is placed at ``EXPORT_BASE + s * 8192``.
It holds 530 beats of 64 bits, written in order, the status beat last.

====== ========================================================================
beat   contents
====== ========================================================================
0      header: slot in 4:0, generation in 15:8, snapshot count in 30:16,
       clipped count in 46:32, record sequence number in 63:48
1-528  entry n - 1 of the triangle, real part in 31:0, imaginary part in 63:32
529    status: bit 0 complete, bit 1 truncated, sequence number in 63:48
====== ========================================================================

A slot with its export enabled is exported at every ``EXPORT_PERIOD``-th close
(a period of 0 or 1 exports every close). An export that is due while the write
side is busy is skipped and counted. If the first burst address is not accepted
within ``AW_TIMEOUT`` cycles, the address is still held until it is accepted,
that burst is then sent with write strobes off, and the export is skipped and
counted with no further burst. If the ACM's next pass reaches the slot before
every row has been read, the remaining beats go out with strobes off and the
status beat marks the record truncated. A write response other than OKAY is
counted and raises an interrupt.
