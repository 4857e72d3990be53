Beamformer (qh_bf)
==================

The beamformer forms the eight beams of every channel from its 32 inputs,
scales them to 16+16 bits and queues four output beats per channel in the
output FIFO, which drives ``m_axis``. It takes one input beat a cycle
sustained, in any pattern of gaps, and has no handshake toward ingest or the
weight store. Output backpressure reaches the FIFO and nothing else. A
spectrum that the FIFO cannot take whole is dropped at its first output beat.

The datapath is 64 complex multiply lanes (``qh_bf_cmac``), one per beam and
input of a beat, followed by an adder tree per beam (``qh_bf_tree``), a
four-beat accumulator with a serializer that sends one beam pair a cycle
(``qh_bf_acc``), a scaling stage (``qh_bf_scale``) and the output stage with
the hold register, admission and the FIFO (``qh_bf_out``). ``qh_bf_array``
contains the lanes, the trees and ``qh_bf_operand``, which holds the row and
weight registers, the operand pre-adds and the delay lines that align the
samples, beat tags and shift words with the row and the beam sums. ``qh_bf_frame``
tracks the open spectrum, forms the beat tag and delays the abort to the
output stage. ``qh_bf`` and ``qh_bf_array`` contain only instances and wiring.

Ports
-----

============== ========== =================================================
port           direction  use
============== ========== =================================================
clk            in         600 MHz clock
rst_n          in         synchronous reset, active low
beat           sink       accepted input beats and the abort pulse
wread          requester  one weight row read per beat
m_axis_tvalid  out        FIFO not empty, low while ``rst_n`` is low
m_axis_tready  in         pops the FIFO head
m_axis_tdata   out        two beams, 64 bits
m_axis_tlast   out        last beat of a spectrum
m_axis_tuser   out        bit 0 drop flag, bit 1 error flag
csr            bf         single-cycle events for the counters
============== ========== =================================================

Weight read
-----------

The read is issued combinationally in the cycle the beat is presented.
``wread.req`` equals ``beat.valid``, and channel, beat, sos, slot_hit and slot
are copied from the beat. The weight store returns the row, the shift word and
the loaded bit ``WeightReadLatency`` (3) cycles later with ``rvalid``. The
beamformer delays its samples and beat tags by its own pipeline and uses
``rvalid`` only to load the row register, so the latency must be exact. The
checker asserts it.

A read whose loaded bit is clear has its row and shift word replaced by zero
in the row register, before any arithmetic. Stale RAM contents of a channel
that was never loaded therefore never reach the multipliers, and such a
channel outputs zero beams.

Pipeline
--------

Cycle 0 is the cycle in which the beat is on the beat interface.

====== ================================================================
cycle  stage
====== ================================================================
0      beat presented, weight read issued
3      row, shift word and loaded bit returned
4      row register, loaded with ``rvalid``, zero when not loaded
5      operands: xr, xi - xr, xr + xi per input, wr, wi, wr - wi per weight
6      products k1, k2, k3
7      lane sums
8-10   adder tree over the eight inputs of the beat, one level a cycle
11     accumulator, serializer loaded after beat 3
12+m   scaled beam pair m of the channel at the admission point
13+m   pair m written to the FIFO when pair m + 1 arrives
====== ================================================================

After beat 3 of a channel the first output beat is written in cycle 13 and
can be on ``m_axis`` in cycle 14. The last beat of a spectrum (channel 255,
pair 3) arrives in cycle 15 and is written in cycle 16.

Arithmetic
----------

Beam output is y_b = sum over i of conj(w_bi) x_i. Lane 8b + j of the array
multiplies weight (b, 8 beat + j), taken from row position 8b + j, by sample
j of the beat with three multiplies:

======= =================== =========
product formula             width
======= =================== =========
k1      xr (wr - wi)        21 bits
k2      wr (xi - xr)        21 bits
k3      wi (xr + xi)        21 bits
======= =================== =========

The real part is k1 + k3 = wr xr + wi xi and the imaginary part is
k1 + k2 = wr xi - wi xr. Each multiply has its own stage and each adder stage
has one level. The pre-adds on the samples are shared by the eight beams.

Sums are exact at every stage. A lane sum has 22 bits, the tree grows by one
bit a level to 25 bits, and the accumulator has ``BeamAccWidth`` (26) bits,
which holds the largest channel sum of 2^24.

Beat 0 of a channel loads the accumulator and beats 1 to 3 add to it. The sum
after beat 3 goes to the serializer together with the shift word of beat 3's
read. The shift words returned with beats 0 to 2 are ignored.

Scaling
-------

Each part of a beam sum v is scaled with the beam's shift s (0 to 15) from
bits 4b+3 to 4b of the shift word. For s > 0 the result is
floor((v + 2^(s-1)) / 2^s), which is round half up, and for s = 0 it is v. The
result saturates to [-32768, 32767]. The hardware computes floor(v / 2^s) and
adds bit s-1 of v, testing for saturation on the quotient alone.

Output beats
------------

A channel leaves as four beats, one a cycle. Beat m holds beam 2m in bits 31:0
and beam 2m+1 in bits 63:32, each with the imaginary part in the high 16 bits
and the real part in the low 16 bits.

Every scaled beat of an admitted spectrum enters the hold register. The held
beat is written to the FIFO when the next beat arrives, in the cycle after it
arrived when it is the last beat of a complete spectrum, or when an abort
arrives. At one input beat a cycle the output stage writes in every cycle, and
the hold is what gives an abort a beat to mark without a second write.

Spectra and aborts
------------------

The beamformer considers a spectrum open from its sos beat until beat 3 of
channel 255 or an abort. ``beat.abort`` counts only while a spectrum is open.
It may come alone or in the cycle of the next spectrum's sos beat, and in
that case it ends the old spectrum before the sos beat opens the new one.

The abort is delayed by 15 cycles, so it reaches the hold after the last pair
of every channel completed before it. At one beat a cycle it arrives in the
same cycle as the first pair of a channel that starts with the next beat, and
it is applied first. A channel cut short by the abort produces nothing. An
admitted spectrum aborted after c complete channels leaves 4c beats, the last
one with TLAST and the error flag. With c = 0 nothing is written and no
admission decision is made.

Admission
---------

When the first beat of a spectrum (channel 0, pair 0) reaches the output
stage, the spectrum is admitted if

   ``count + hold <= OutFifoDepth - OutBeatsPerSpectrum`` (512),

where ``count`` is the FIFO occupancy and ``hold`` is 1 while the hold
register contains a beat. The held beat is counted because it is written
after the decision. Back to back at one beat a cycle, the last beat of the
previous spectrum is still in the hold at that moment. An admitted spectrum
therefore fits in the FIFO whatever the reader does, and the FIFO is exactly
full when the limit is met with ``m_axis_tready`` low throughout.

A refused spectrum is discarded from its first beat through its last beat or
its abort, ``csr.drop`` pulses once, and the first beat of the next admitted
spectrum carries the drop flag. Several refused spectra in a row set the flag
once.

Output FIFO
-----------

The output FIFO is a ``qh_fifo`` of ``OutFifoDepth`` (1536) entries in
show-ahead mode that holds the 64-bit beam pairs and maps onto register-file
macros as the memory table of the architecture plans. Admission and
``m_axis_tvalid`` use its occupancy and empty flag.

Beside it, a marker queue (``u_mark_fifo``, a flop ``qh_fifo``) holds one
entry for every spectrum whose terminator is in the data FIFO. The terminator
is the last beat of a complete spectrum or the TLAST beat of an aborted one.
An entry is pushed with the terminator and popped when the terminator leaves
on ``m_axis``.

============= ====== ===========================================================
field         bits   value
============= ====== ===========================================================
drop          8      drop flag of the spectrum's first beat
last_channel  7:0    channel of the terminator, 255 for a complete spectrum
============= ====== ===========================================================

The write side counts the beats pushed in the current spectrum
(``write_index``) and takes ``last_channel`` from it. A spectrum is only ever
cut between channels, so ``last_channel`` below 255 marks an aborted spectrum
and its terminator is the last pair of that channel. The drop flag is copied
into ``open_drop`` when the spectrum's first beat is pushed. An aborted
spectrum has at least four beats, so its first beat has always been pushed
when the entry is written.

While the queue is empty, every beat in the data FIFO belongs to the spectrum
still being written, and that spectrum's drop flag is ``open_drop``. Otherwise
the head entry describes the spectrum being read. The read side counts the
beats popped in the current spectrum (``read_index``, cleared in reset and
after every TLAST).

============= ================================================================
output        value
============= ================================================================
tvalid        ``rst_n`` and FIFO not empty
tlast         tvalid, queue not empty and ``read_index`` = 4 ``last_channel``
              + 3
tuser[0]      tvalid, ``read_index`` = 0, and the head's drop field, or
              ``open_drop`` while the queue is empty
tuser[1]      tlast and ``last_channel`` < 255
============= ================================================================

Queue depth
~~~~~~~~~~~

The queue has ``MarkDepth`` (129) entries. When the newest spectrum in the
FIFO was admitted, ``count + hold`` was at most 512, and it included the
oldest spectrum still present (at least one beat) and every spectrum in
between, each whole and at least one channel (four beats) long. So
1 + 4 (n - 2) <= 512 for n spectra, which gives n <= 129. Each of them can
carry two marker events, the drop flag on its first beat and the error flag
on its terminator, so at most 258 events are in flight in 129 entries of
9 bits (1,161 flops).

The bound is reached when one-channel aborted spectra are admitted at exactly
512 while an older spectrum drains four beats between admissions. When every
admission is separated by a refused spectrum, all 129 spectra carry the drop
flag as well. The unit test runs that case.

Events
------

Each event is a registered single-cycle pulse, one cycle after its cause.

============ ==================================================================
event        cause
============ ==================================================================
csr.drop     a spectrum refused at its first beat
csr.sent     the last beat of a complete admitted spectrum written to the FIFO
csr.aborted  an abort of an open spectrum reaching the output stage, whether
             the spectrum was admitted, refused or had no beat yet
============ ==================================================================

Event timing, counted from the input beat that causes it:

=========================================== ==============
event                                       cycle
=========================================== ==============
``csr.drop`` after channel 0 beat 3         13
``csr.sent`` after channel 255 beat 3       17
``csr.aborted`` after ``beat.abort``        16
=========================================== ==============

Reset
-----

The valid bits of the pipeline, the serializer, the hold, the admission state,
the pending drop flag, the abort delay, ``write_index``, ``open_drop`` and
``read_index`` are reset. The FIFO and the marker queue are emptied. Beat data,
weights and sums are not reset. A beat presented in the first cycle after reset
is processed normally.

Assumptions
-----------

Beats follow the framing rules of the Quahog-RFI interface document, and the
checker asserts the parts the beamformer relies on: an abort comes alone or
with an sos beat, an sos beat inside an open spectrum comes with an abort,
and sos is only on channel 0 beat 0. Beats are presented in channel and beat
order within a spectrum.

Assertions
----------

``qh_bf_checker`` is bound into every ``qh_bf``. It also contains the cover
point ``c_mark_full`` for a full marker queue.

========================= ==========================================================
property                  rule
========================= ==========================================================
a_abort_alone_or_sos      an abort comes without a beat or with an sos beat
a_sos_ends_spectrum       an sos beat inside an open spectrum comes with an abort
a_sos_channel_zero        sos only on channel 0 beat 0
a_req_with_beat           the weight read follows ``beat.valid``
a_rvalid_latency          ``rvalid`` three cycles after every read
a_rvalid_requested        no ``rvalid`` without a read three cycles earlier
a_serializer_free         a channel completes only when its predecessor is on its
                          last pair
a_four_pairs              a completed channel loads four pairs
a_admitted_holds          an admitted spectrum always has a beat in the hold
a_pair_in_spectrum        a pair other than the first arrives inside a spectrum
a_admitted_fits           FIFO count, hold and the admitted spectrum's remaining
                          beats fit in the FIFO
a_no_overflow             no push while full
a_no_underflow            no pop while empty
a_mark_no_overflow        no marker push while the queue is full
a_mark_no_underflow       no marker pop while the queue is empty
a_mark_push               a marker is pushed exactly with each terminator written
a_mark_entry              the entry's channel matches the beats written, and its
                          drop flag that of the spectrum's first beat
a_open_drop               ``open_drop`` takes the flag of each first beat written
a_mark_count              queue count equals the terminators in the FIFO
a_mark_bound              queue count at most ``MarkDepth``
a_mark_head               the reader never passes the head entry's terminator
a_mark_open               with the queue empty, the FIFO holds only beats of the
                          spectrum being written
a_mark_pop                a marker is popped exactly with each TLAST beat read
a_write_first             a spectrum's first beat is the first written after TLAST
a_write_tlast_channel     TLAST only on a channel's last pair
a_write_length            the 1024th beat written carries TLAST
a_axis_reset              tvalid low in reset
a_axis_hold               tvalid held, with data, TLAST and TUSER stable, until ready
a_axis_drop_first         the drop flag only on a spectrum's first beat
a_axis_error_tlast        the error flag only with TLAST
a_axis_tlast_channel      TLAST only on a channel's last pair
a_axis_complete           TLAST without error only on the 1024th beat
a_axis_length             the 1024th beat carries TLAST
========================= ==========================================================

Unit test
---------

``dv/unit/bf/tb_qh_bf.sv`` drives the beat interface and models the weight
store: rows come from a random table, with latency 3, random loaded bits,
random shift words, random rows for channels never loaded, and random shift
words on beats 0 to 2. Its reference forms each beam with the direct
four-multiply complex product and scales it as the interface document states.
It decides admission from the beats that earlier admitted spectra wrote and the
pops it saw before the decision cycle. Any decision within three cycles of the
limit is treated as a testbench error, so every expected drop is certain. The
test checks every output beat, TLAST and TUSER bit-exact, the weight read
fields in the beat's cycle, tvalid in reset, and the event counts after every
phase.

=========================== ====================================================
phase                       content
=========================== ====================================================
peak rate                   three spectra at one beat a cycle
gaps                        nominal, sparse and bursty gaps, ready at 90%
full scale                  weights and samples at full scale, both rails
aborts                      an abort after each of beat positions 1 to 1023 at
                            one beat a cycle, with the next sos or alone, plus
                            stray aborts between spectra
random aborts               random aborts at nominal rate, ready at 85%
ready at 80%                1000 spectra at nominal rate, ready at 80% per cycle
long stall                  ready low over five spectra, one of them aborted
hold cases                  back-to-back spectra with 512, 511, 513 and 0 beats
                            popped and ready then low, and with gaps of 1 and 2
marker queue at capacity    a full spectrum drains four beats at a time while
                            129 one-channel aborted spectra are admitted at the
                            limit, each after a refused one, then one more is
                            refused with the queue full
reset in traffic            reset with a part-full FIFO and a spectrum in flight
=========================== ====================================================

``make build/unit/bf/passed`` builds and runs it, and gave the results below.

======================================= ========================================
result                                  value
======================================= ========================================
cycles simulated                        about 2.15 million
spectra dropped at 80% ready            0 of 1000
highest FIFO fill at 80% ready          19
hold case, 512 popped                   admitted, FIFO filled to 1536
hold case, 511 popped                   refused, drop flag on the next spectrum
marker queue at capacity                129 entries (queue full), 130 refused
======================================= ========================================

With ``MarkDepth`` reduced by one, the capacity case fails on the push while
full assertion of the marker queue.
