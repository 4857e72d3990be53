Ingest (qh_ingest)
==================

``qh_ingest`` takes the sample stream from ``s_axis``, checks its framing and
presents every well-framed beat once to the beamformer, one cycle after it was
accepted, with the slot that the active channel-to-slot table gives its
channel. It owns the slot table (active and shadow copies with their
slot-to-channel maps and the slot generations), the 32 clip counters, and the
snapshot capture into two halves with their per-slot tags, which it hands to
the ACM at spectrum boundaries. It reports every captured snapshot to
``qh_blank`` and stores the blank decision that comes back in the snapshot's
tag. ``s_axis_tready`` equals ``rst_n``, so the
input is never throttled, and every part of the unit runs at one beat a cycle
in any input pattern.

The unit is split into four submodules under the top ``qh_ingest``:
``qh_ingest_frame`` (framing and the presentation register),
``qh_ingest_table`` (slot table), ``qh_ingest_clip`` (clip counters) and
``qh_ingest_capture`` (capture state, tags and the two snapshot RAMs).

Ports
-----

================= ============================ ===========================================
port              modport or direction         use
================= ============================ ===========================================
``clk``           in                           600 MHz clock
``rst_n``         in                           synchronous reset, active low
``s_axis_tvalid`` in                           input beat valid
``s_axis_tready`` out                          equal to ``rst_n``
``s_axis_tdata``  in                           eight samples of 8+8 bits
``s_axis_tuser``  in                           sos in bit 8, channel in bits 7:0
``beat``          ``qh_beat_if.source``        presented beats and the abort pulse
``slotmap``       ``qh_slotmap_if.source``     active table by slot, generations, remaps
``mark``          ``qh_mark_if.ingest``        pending and new marks in, boundary and
                                               carried marks out
``snap``          ``qh_snap_if.ingest``        half hand-over, ``busy``, snapshot reads
``blank``         ``qh_blank_if.ingest``       captured snapshots out, blank decisions in
``csr``           ``qh_ingest_csr_if.ingest``  table access, clip counters, events
================= ============================ ===========================================

Timing
------

Cycle A is the cycle in which a beat is accepted (``s_axis_tvalid`` high with
``rst_n`` high). Every output other than ``s_axis_tready`` comes from flops,
``snap.tags`` and the carried marks through a select by the ``snap.half`` flop
and ``blank.capture`` through an AND of the capture write and the beat index.
The valid and pulse outputs are also ANDed with ``rst_n`` so that they are low
from the first cycle of reset, before the flops have seen a clock edge.

================================================ =========================================
event                                            cycle
================================================ =========================================
beat presented on ``beat``                       A + 1
``frame_err`` and ``frame_err_kind``             A + 1
``beat.abort``                                   A + 1
``mark.boundary``, ``csr.boundary``              A + 1, with the sos beat
new slot map, generations and ``slotmap.remap``  A + 1, with the sos beat
``snap.handover``, ``mark.handover``             A + 1, with the sos beat
``csr.acm_overrun``                              A + 1, with the sos beat
``snap.busy`` sampled for the hand-over decision A
pending and new marks sampled                    A + 2, the cycle after ``mark.boundary``
beat written into the capture half               A + 1
``blank.capture`` and ``blank.capture_half``     A + 1, with beat 3 of a mapped channel
clip counter incremented                         end of A + 2
================================================ =========================================

Framing
-------

The frame stage keeps an in-sync bit and the expected position (channel and
beat) of the next beat. Out of reset it is out of sync. An accepted beat is
classified as follows, and every error produces one ``csr.frame_err`` pulse
with its kind.

=============================== ================================= =================== =======
state                           beat                              outcome             abort
=============================== ================================= =================== =======
out of sync                     sos with channel 0                boundary            no
out of sync                     any other                         discarded, no error no
spectrum complete               sos with channel 0                boundary            no
spectrum complete               sos with another channel          channel error       no
spectrum complete               no sos, any channel               missing sos         no
inside a spectrum               sos with channel 0                early sos, boundary yes
inside a spectrum               sos with another channel          channel error       yes
inside a spectrum               no sos, other than expected       channel error       yes
inside a spectrum               no sos, expected channel          presented           no
=============================== ================================= =================== =======

A spectrum is complete after beat 3 of channel 255. A missing sos or a channel
error puts the stage out of sync, so beats are then discarded without further
errors until the next sos with channel 0. An error that finds no spectrum in
progress does not abort anything.

``beat.abort`` is high for one cycle. After a channel error it comes without a
beat. After an early sos it comes in the same cycle as the early sos beat,
which is presented as a normal sos beat, and the abort then applies to the
spectrum before that beat. The beat that caused a channel or missing-sos error
is never presented.

Beat output
-----------

A presented beat carries the data and channel of the accepted beat, its beat
index, sos for the boundary beat, and ``slot_hit`` and ``slot`` from the active
table. At a boundary that applies a pending commit, the lookup of the sos beat
already uses the new table. ``slot`` is 0 when ``slot_hit`` is low.

The lookup is indexed by the expected channel, which is a flop, and not by
``s_axis_tuser``. A presented beat always has the expected channel, or channel
0 for an sos beat.

Slot table
----------

The table holds 256 entries {map, slot} in an active and a shadow copy, both in
flops, and for each copy a 32-entry slot-to-channel map {mapped, channel}. An
unmapped entry reads slot 0, and an unmapped slot reads channel 0. The entry
count is the ``Channels`` parameter of ``qh_ingest`` (256 by default), which
only the reduced-size layout lowers (synthesis document, section Reduced
sizes).

========================= ================================================================
request                   effect
========================= ================================================================
``tbl_wr`` with map set   maps ``tbl_wr_channel`` to ``tbl_wr_slot`` in the shadow and
                          frees the channel's old slot, or is rejected if another
                          channel holds the slot
``tbl_wr`` with map clear unmaps the channel in the shadow and frees its slot, and
                          ``tbl_wr_slot`` is ignored
``tbl_commit``            sets pending, and the shadow becomes active at the next
                          boundary
========================= ================================================================

A write is decided in the cycle of ``tbl_wr``. A rejected write leaves the
shadow unchanged and pulses ``tbl_reject`` in the next cycle. Writing a
channel to the slot it already holds is accepted.

``tbl_pending`` rises in the cycle after ``tbl_commit`` and stays high until a
boundary applies the shadow. A boundary accepted in cycle A applies it if the
commit came in a cycle before A. A commit in cycle A itself waits for the next
boundary. A shadow write in the cycle of the boundary that applies the shadow
lands in the shadow after the copy, so it waits for a later commit.

At the boundary the shadow and its slot map are copied to the active copy. A
slot whose {mapped, channel} differs between the old and new active slot maps
is remapped. Its bit of ``slotmap.remap`` is set in the cycle of the sos beat
and its 8-bit generation is incremented, wrapping, so ``slotmap.gen`` already
shows the new value in that cycle. ``slotmap.mapped``, ``slotmap.channel`` and
``slotmap.gen`` are flops and change only at such a boundary. Generations reset
to 0. A generation comes back to its value after 256 remaps, so the units
that must know whether a slot moved also follow ``slotmap.remap`` (schedule
unit document, section Short windows).

The read port returns in cycle R + 1 the entry addressed by ``tbl_rd_channel``
and ``tbl_rd_shadow`` in cycle R, as the table stood in cycle R.

Clip counters
-------------

Counter i (i = 0 to 31) counts the samples of input i in presented beats that
have a real or imaginary part equal to -128 or 127. A beat with index b
carries inputs 8b to 8b + 7, so one beat can increment up to eight counters by
one each. Beats of a spectrum that is aborted later still count, and discarded
beats do not.

The counters are 32 bits and saturate at 2^32 - 1. The clip bits of a
presented beat are registered once before they are counted, so the increment
takes place at the end of the cycle after the beat is presented (A + 2). This
is the cycle in which a framing error on the same beat reaches the counters in
``qh_regs``. ``clip_clear`` in cycle K clears counter ``clip_clear_index`` at
the end of K, and if that counter is also incremented in cycle K it reads 1
afterwards. ``clip_rd_count`` in cycle K + 1 shows counter ``clip_rd_index`` as
it stood in cycle K, before that cycle's update.

``qh_regs`` drives ``clip_rd_index`` from the read address it holds from the
cycle after the address handshake, and takes ``clip_rd_count`` one cycle later.
A host read therefore samples a clip counter in the cycle after its handshake,
exactly as it samples the counters in ``qh_regs``.

``stats_capture`` in cycle K copies all 32 counters as they stood in cycle K
for the statistics record. ``stats_clip_data`` shows counters 2p + 1 (bits
63:32) and 2p (bits 31:0) of that copy for ``stats_clip_pair`` p, without a
register. The copy is not reset.

Snapshot capture
----------------

Each half is one ``qh_ram_1rw`` of 128 words of 128 bits at address
{slot, beat}. Every presented beat of a mapped channel is written into the
current capture half while a capture is running. Each half has 32 tags
(``snap_tag_t``) in flops.

The capture is in one of three states.

========= ===========================================================================
state     meaning
========= ===========================================================================
idle      no capture, and the capture half is free
running   the spectrum that began at the last boundary is being written
full      the capture half holds a complete spectrum not yet handed to the ACM
========= ===========================================================================

At a boundary the unit acts on its state.

========= ============== ===========================================================
state     ``snap.busy``  action
========= ============== ===========================================================
idle      any            a capture begins in the capture half
running   any            the aborted capture is discarded, a new one begins in the
                         same half
full      low            hand-over of the full half, a capture begins in the other
full      high           ``csr.acm_overrun``, the full half keeps waiting, nothing
                         is captured in this spectrum
========= ============== ===========================================================

A running capture becomes full when beat 3 of channel 255 is presented. A
channel or missing-sos error returns a running capture to idle, so its half is
discarded and the marks it held were never carried. A full half is not affected
by framing errors. Overrun is therefore counted at every boundary that finds
the ACM holding one half and the other full.

When a capture begins, the valid, clipped and blanked bits of its half are
cleared at the boundary. In the cycle after ``mark.boundary`` the start and
close bits take ``mark.start`` and ``mark.close`` and the gen field takes
``slotmap.gen``. If a half was handed over at that boundary, the marks it
carried are masked out, because sched clears them only in response to
``mark.handover`` and no mark may act twice. A carried mark that
``mark.start_new`` or ``mark.close_new`` shows in that cycle is not masked,
because sched set it again at the boundary and it belongs to the new capture.
This happens when the schedule restarts at the boundary after the one that set
slot 0's start. As the beats are written, a slot's clipped bit is set if any of
its four beats had a full-scale sample, and its valid bit is set with beat 3. A
full half has the valid bit of exactly the slots that were mapped for its
spectrum.

``snap.handover`` and ``mark.handover`` pulse together in the cycle of the sos
beat. ``snap.half`` is a flop that names the half last handed over, and
``snap.tags``, ``mark.carried_start`` and ``mark.carried_close`` are read from
that half's tags. They are valid in the hand-over cycle and stay unchanged
while the ACM holds the half, except for blanked bits set by decisions that
arrive after the hand-over (section Blanked tag). Halves are handed over
alternately, starting with half 0 after reset.

Blanked tag
-----------

In the cycle in which beat 3 of a mapped channel is presented,
``blank.capture`` is high if that beat sets the slot's valid bit, and
``blank.capture_half`` names the half it is written into. Both are taken from
the capture write of that beat, so a snapshot of a spectrum lost to an ACM
overrun has ``blank.capture`` low. ``qh_blank`` answers a captured snapshot 1
to 6 cycles later with ``blank.decision``, the half and slot, and
``blank.decision_blanked``, which is written into the blanked bit of that tag
at the end of the decision's cycle D. ``snap.tags`` shows it from D + 1.
Because the half travels with the decision, the decision for channel 255 at one
beat a cycle can land in the half already handed to the ACM, up to 5 cycles
after the hand-over, and the ACM reads a blanked bit no earlier than 8 cycles
after it. A full half that waits through an overrun gets no decision of the
uncaptured spectrum.

A decision is written only if the valid bit of its tag is set. A valid bit
stays set until a capture begins again in its half, which within 6 cycles of
beat 3 happens only when a framing error restarts the capture in the same
half. A decision that arrives after such a restart belongs to the discarded
capture. It is dropped if the slot has not been captured again, and also if
the restart's clear falls in the decision's cycle, because the clear wins. An
early sos right after channel 0 brings channel 0 back 4 cycles later, so the
old decision can also arrive after the slot's new beat 3. It is then written,
and the new snapshot's own decision overwrites it, which requires
``qh_blank`` to answer in the order of the captures. The blanked bit of a slot
therefore ends as the decision of the snapshot that holds the slot, and is 0
wherever the valid bit is clear. With no decision blanked, every tag and
output is as in release 1.0.

Snapshot read port
------------------

The ACM reads the half named by ``snap.half``. ``rd_en`` with ``rd_slot`` and
``rd_beat`` in cycle R gives ``rd_data`` in cycle R + 2 (``SnapReadLatency``):
the RAM reads in R + 1 and the data is registered for R + 2. ``rd_data`` holds
until the next read returns. The ACM may read from the hand-over cycle until
the last cycle in which ``busy`` is high, and must raise ``busy`` no later than
the cycle after ``snap.handover``. Ingest never writes the RAM of the half the
ACM holds, because it captures into that half only after a boundary that
sampled ``busy`` low.

Reset
-----

Reset clears the frame state (out of sync), both table copies and slot maps
(all unmapped), the pending bit, the generations, the clip counters, the
capture state (idle, capture half 0), ``snap.half``, the tags of both halves
and every pulse register. A decision during reset is ignored. Beat data, the
read data register and the RAM contents are not reset. A beat accepted in the
first cycle after reset is classified normally, so it starts a spectrum only if
it is an sos with channel 0.

Storage
-------

============================ =========================== ==========
item                         organization                bits
============================ =========================== ==========
snapshot halves              2 ``qh_ram_1rw``, 128 x 128 32,768
active and shadow table      2 x 256 x 6, flops          3,072
slot maps                    2 x 32 x 9, flops           576
generations                  32 x 8, flops               256
tags                         2 x 32 x 13, flops          832
clip counters                32 x 32, flops              1,024
clip counter copy            32 x 32, flops              1,024
============================ =========================== ==========

No flop array exceeds 4,096 bits.

Assertions
----------

``qh_ingest_checker`` is bound into every ``qh_ingest`` by
``rtl/qh_ingest_bind.sv``. It reads the unit's ports and, by hierarchical
reference, the capture write enable, half and start, the tags of both halves
and the clip counters. It keeps every snapshot reported on ``blank.capture``
for 6 cycles, and a decision answers the oldest one of its half and slot.

=========================== ========================================================
property                    rule
=========================== ========================================================
a_ready_is_reset            ``s_axis_tready`` equals ``rst_n``
a_quiet_in_reset            no valid or pulse output while ``rst_n`` is low
a_sos_position              an sos beat is channel 0 beat 0
a_beat_follows              a beat without sos follows its predecessor in order
                            within an open spectrum
a_abort_alone               an abort comes without a beat or with an sos beat
a_abort_in_spectrum         an abort only while a spectrum is open
a_abort_is_error            every abort comes with a framing error
a_error_kind                a framing error has a kind
a_early_sos                 an early sos comes with its sos beat and an abort
a_other_error_no_beat       other framing errors come without a beat
a_boundary_is_sos           ``mark.boundary`` exactly with a presented sos beat
a_boundary_csr              ``csr.boundary`` equals ``mark.boundary``
a_remap_at_boundary         remaps only at a boundary
a_pending_until_boundary    ``tbl_pending`` falls only at a boundary
a_reject_after_write        ``tbl_reject`` only in the cycle after ``tbl_wr``
a_one_channel_per_slot      no two mapped slots hold one channel
a_lookup_matches_table      a beat's slot lookup agrees with the slot map
a_unmapped_channel_zero     an unmapped slot shows channel 0
a_gen_steps_on_remap        a remapped slot's generation steps by one
a_gen_holds                 other generations hold
a_map_changes_on_remap      a slot's mapping changes only with its remap bit
a_handover_pair             ``snap.handover`` equals ``mark.handover``
a_handover_at_boundary      hand-over only with a boundary
a_handover_when_free        hand-over only if ``busy`` was low in the cycle before
a_halves_alternate          consecutive hand-overs name different halves
a_overrun_at_boundary       overrun only with a boundary
a_overrun_or_handover       never overrun and hand-over together
a_held_half_untouched       no capture write into the half the ACM holds
a_read_while_held           ACM reads only while it holds its half
a_capture_at_beat3          ``blank.capture`` only with a presented beat 3 of a
                            mapped channel
a_capture_is_write          ``blank.capture`` exactly with the capture write of a
                            beat 3
a_capture_half              ``blank.capture_half`` is the capture half
a_capture_sets_valid        a reported capture has its valid bit set in the next
                            cycle
a_decision_awaited          a decision names a slot reported 1 to 6 cycles earlier
                            and not yet answered
a_decision_own_half         a decision names the half that snapshot was reported in
a_decision_before_acm_read  a decision into the ACM's half comes less than 8 cycles
                            after the hand-over
a_decision_shown            a decision on a valid tag, with no capture beginning in
                            its half, shows in the next cycle
a_blanked_only_valid        a blanked bit is set only on a valid tag
a_clip_steps_by_one         a counter not being cleared holds or steps by one
a_clip_saturates            a saturated counter not being cleared holds
a_clip_clear                a cleared counter reads 0 or 1
=========================== ========================================================

Unit test
---------

``dv/unit/ingest/tb_qh_ingest.sv`` drives ``s_axis`` and the register side,
emulates the ACM and the mark side of sched, and compares every output in every
cycle against its own model. The model keeps the framing state as a position
counter, the tables indexed by channel only (slot maps, conflicts and remaps
are found by search), the clip counters and their record copy, which it checks
after random capture strobes, the capture state, a copy of every captured
beat taken from the input stream and the snapshot that holds each slot of each
half. The emulated ACM raises ``busy`` zero to two
cycles after each hand-over, reads every beat of every valid slot in random
order and pace, checks the data against the model, and holds the half for a
random time, long enough in some phases to cause overruns. The emulated sched
sets random marks and clears carried marks one or two cycles after
``mark.handover``, and fails if a carried mark was not pending. After one
hand-over in four it sets some of the carried marks again in the cycle in which
sched sets the marks of that boundary, and shows them as new. A set wins over a
clear, and the bench requires at least one such mark to be kept by the new
capture. A behavioural blank unit answers every capture that the model
expects on ``blank.capture`` after 1 to 6 cycles, in the order of the
captures, with a random blanked value unless a phase sets the values. From
the first hand-over after reset the bench checks ``snap.tags`` in every cycle,
with the blanked bit of each slot equal to the decision of the snapshot that
holds it from the cycle after that decision, and 0 before it. Seeds are
fixed, and the design starts from a random state.

=========================== =========================================================
phase                       content
=========================== =========================================================
reset                       outputs checked before the first clock edge and during
                            reset with input traffic
before sync                 200 cycles of beats without an sos on channel 0, with no
                            error and no boundary
table writes                moves, a rejected duplicate, a freed slot reused, a
                            same-slot rewrite and unmaps, then a commit
commit timing               a commit placed 3, 2 and 1 cycles before, in, and 1 and
                            2 cycles after the cycle that accepts an sos, each
                            applied at exactly one boundary
framing errors              at one beat a cycle: sos on a nonzero channel between
                            spectra and inside one, missing sos, a channel skip, an
                            early sos directly after beat 3 of channel 36, a short
                            channel, a fifth beat, early sos after one beat and
                            after 1023 beats
hand-over                   spectra at one beat a cycle with a fast ACM
overrun                     the ACM holding 2,500 to 4,000 cycles over 12 spectra
                            with an abort and a channel error among them
blank_last_channel_peak     channel 255 mapped, spectra at one beat a cycle with
                            every decision delay from 1 to 6 cycles, so that its
                            decision comes up to 5 cycles after the hand-over
blank_restart               an early sos right after beat 3 of channel 0 and of
                            channel 8 at one beat a cycle, at every delay, with all
                            values set and with values alternating between the old
                            and the new snapshot of a slot
blank_restart_unmapped      the same restart after channel 0, whose boundary unmaps
                            channel 0, at every delay with all values set
blank_across_overrun        the ACM holding 2,500 to 4,000 cycles while every third
                            spectrum has every value set and the others none
random                      70 spectra with random gaps, error kinds and positions,
                            random table writes and commits, with one capture in
                            ten left without a decision in the second half
reset in traffic            reset in the middle of a spectrum, then garbage and
                            resynchronization
blank_reset                 reset right after a captured beat 3, with its decision
                            still 6 cycles away
=========================== =========================================================

Clip clears are issued at random and also, a third of the time, for an input
whose counter is incremented in the same cycle. The test ends with a coverage
check that every error kind, an early sos on a channel edge, at least ten
hand-overs, an overrun, a rejected write, a clear on an event and a channel
error between spectra were seen, and that a blanked decision came after its
hand-over, a decision of a restarted capture was dropped and one came after
the new capture of its slot, a decision was cut by reset, and a half with
blanked tags was handed over after an overrun.

``make build/unit/ingest/passed`` builds and runs it with the assertions on
and a random initial state. ``+seed=N`` on the binary replaces the fixed stimulus
seed.
