Weight store (qh_wstore)
========================

``qh_wstore`` holds every weight the beamformer uses and answers one weight
read a cycle from the beamformer at a fixed latency. It keeps the quiescent
weights and shift words that the host loads, the two projected banks of each
slot that the projector writes, and the per-slot bank state that decides which
of them a beat uses. Weight loads, projector accesses and host reads share the
RAMs with the beamformer, which always wins.

``qh_wstore`` only connects its sub-modules and holds no logic of its own.

====================== ===========================================================
module                 contents
====================== ===========================================================
``qh_wstore_read``     weight read pipeline: request decode, shift-table
                       decision, stages 1 to 3 except the bank choice and
                       the row data
``qh_wstore_row``      row select of stage 2 and the row register of stage 3,
                       one instance for each half of the row (32 weights)
``qh_wstore_ram``      quiescent, projected and shift RAMs with their
                       arbitration, projector lock and quiescent reads, reset
                       masking of the commit and ``csr`` outputs
``qh_wstore_bank``     bank bits, commits, reverts, bank shift words, bank
                       choice of each read and its stage 1 register
``qh_wstore_stage``    staging buffer, group sequencing, loaded bits
``qh_wstore_host``     host read window
====================== ===========================================================

The interface ports ``wread``, ``wproj`` and ``csr`` are each passed whole to
one sub-module, which drives every output of its modport. The signals of
``slotmap``, ``wload`` and ``hostrd`` go to one sub-module each, and the two
outputs of ``revert`` are wired in ``qh_wstore`` from the bank bits of
``qh_wstore_bank``. Synthesis ties low an output that a sub-module leaves
undriven, and that tie would then conflict with the real driver.

Ports
-----

=========== ================================ ====================================
port        modport                          use
=========== ================================ ====================================
clk         input                            600 MHz clock
rst_n       input                            synchronous reset, active low
wread       ``qh_wread_if.provider``         one weight read a cycle from qh_bf
slotmap     ``qh_slotmap_if.monitor``        slot table, generations, remaps
wproj       ``qh_wproj_if.wstore``           lock, quiescent reads, idle-bank
                                             writes, commit
revert      ``qh_revert_if.wstore``          stale slots, remap of the solving
                                             slot, use-projected and active-bank
                                             bits
wload       ``qh_wload_if.wstore``           staging writes and weight-load groups
hostrd      ``qh_hostrd_if.mem`` (17 bits)   host read window
csr         ``qh_wstore_csr_if.wstore``      commit and group events, loaded bits
=========== ================================ ====================================

Stores
------

===================== ============================ ====================== =================================
store                 built from                   address                contents
===================== ============================ ====================== =================================
quiescent weights     4 x qh_ram_1rw 256 x 1536    RAM ``beat``, row      row {channel, beat}
                                                   ``channel``
projected banks       qh_ram_1rw 256 x 1536        {bank, slot, beat}     two banks per slot
shift table           qh_ram_1rw 256 x 32          channel                shift word per channel
bank shift words      64 x 32 flops                {bank, slot}           shift word per bank and slot
loaded bits           256 flops                    channel                set when a group completes
bank state            2 x 32 flops                 slot                   active bank, use-projected
staging buffer        6,176 flops                  beat, position         one channel's new weight set
===================== ============================ ====================== =================================

A row holds 64 weights of 12+12 bits, weight (b, 8 beat + j) at position
8b + j, real part in the low half. The quiescent rows are spread over four RAMs
by beat index, so a group write or a projector read can use one beat's RAM in a
cycle where the beamformer reads another. The RAMs are not reset. The loaded
bits, the bank state, every pending request and every handshake are reset.

Weight read
-----------

Every cycle with ``wread.req`` high is a read, and each is answered with
``rvalid``, ``row``, ``shift`` and ``loaded`` exactly ``WeightReadLatency``
(3) cycles later. Reads are never refused and may come in any pattern.

====== =========================================================================
cycle  stage
====== =========================================================================
0      request, bank choice, shift-table decision, request registered
1      RAM reads: quiescent RAM ``beat`` or the projected RAM, and the shift
       table when needed
2      RAM data, staging forwarding, selection
3      ``rvalid``, ``row``, ``shift``, ``loaded`` from registers
====== =========================================================================

A beat reads projected weights when ``slot_hit`` is high, the slot is mapped
and its use-projected bit is set. It then takes row {active bank, slot, beat}
of the projected RAM and the bank shift word of {active bank, slot}. Every
other beat takes quiescent row {channel, beat} and the shift word of
``channel``. The bits in force are those latched at the last boundary, or the
new ones when the read itself carries ``sos``.

The choice (projected or quiescent, and the bank) is formed in cycle 0 from
the bits in force and registered at the end of that cycle inside
``qh_wstore_bank``, which passes it to ``qh_wstore_read`` and the RAMs as stage 1
signals (``s1_projected``, ``s1_bank``). This register is the stage 1 register
of the read, so every read uses the bits in force in its own cycle, including a
read in the cycle of a generation change, a remap, an applied commit or a
revert taking effect. No path from an input of ``qh_wstore_bank`` through the generation
compare and the slot select reaches an output of the sub-unit, which matters
when it is laid out alone (synthesis document, section Layout).

The shift table is read only for a beat 0, for a beat whose channel differs
from the last one read, and after a group of that channel has started. Other
beats reuse the held word, which leaves the table free in most cycles.

``loaded`` is the channel's loaded bit. A read issued after a group of its
channel has started already sees the new weights, and it also reports the
channel loaded, so a channel's first load never mixes loaded and unloaded
beats within one spectrum.

Spectrum boundary
-----------------

A read with ``sos`` is a boundary. In that cycle the per-slot bits are updated
in this order and then held for the whole spectrum, the ``sos`` beat included:

1. a slot with ``slotmap.remap`` set clears use-projected,
2. a pending commit is applied if ``commit_gen`` equals ``slotmap.gen`` of its
   slot (the generation after the remap), the slot's ``slotmap.remap`` bit is
   clear and ``revert.solve_remapped`` is low. A normal commit flips the
   active bank and sets use-projected. A commit with ``commit_quiescent``
   clears use-projected and leaves the bank. Any other commit is discarded,
3. a slot with a pending revert clears use-projected.

``slotmap.remap``, ``slotmap.gen`` and ``slotmap.mapped`` are sampled in the
``sos`` cycle and must already show the table that takes effect there.
``commit_req`` and ``revert`` bits are kept pending from the cycle they arrive
and are decided at the first boundary after that cycle. A request that arrives
in a boundary cycle waits for the next boundary.

``revert.solve_remapped`` comes from the schedule unit and is high when the
slot being solved has been remapped at any boundary since its close. The 8-bit
generation alone would let a commit through after a multiple of 256 remaps, so
the flag and the remap bit make the rule exact. The generation compare is kept,
although in the assembled block the flag covers every case it catches.

``wproj.commit_done`` pulses in the cycle after the boundary that decided the
commit, with ``wproj.commit_applied`` high if it was applied. In the same
cycle ``csr.commit_applied`` or ``csr.commit_discarded`` pulses.
``revert.use_projected`` and ``revert.active_bank`` show the bits in force.
They are the registers that the reads use, so they change only in the cycle
after a boundary. The schedule unit places them in the slot status word.

Weight loads
------------

The DMA writes the staging buffer with ``st_wr``. Beat k (0 to 127) carries
host words 2k in bits 31:0 and 2k + 1 in bits 63:32, and word b*32 + i is
weight (b, i) with the real part in bits 11:0 and the imaginary part in bits
27:16. Beat 128 carries the shift word in bits 31:0. Beats may come in any
order and may be rewritten.

``group_req`` with ``group_channel`` hands the staged set over as a group.
``busy`` rises in the next cycle and stays high until the group is written.
Staging writes and a new ``group_req`` are allowed only while ``busy`` is low.
``busy`` is also high while ``rst_n`` is low.

A group starts when both hold:

* the latest weight read, counting one in the same cycle, is not beat 0, 1 or 2
  of the group's channel,
* the projector neither holds nor is being granted the lock of that channel.

Once started, the group writes the four rows and the shift word in free
cycles, several in one cycle where their RAMs are free. Until it completes, a
read of the channel that was issued after the start takes each row, and the
shift word, from staging if it has not been written yet. A read issued before
the start reads the old contents, and a group never starts between beats of
one channel, so each spectrum sees all old or all new weights, shift word and
loaded bit of a channel. In the cycle after the last write the loaded bit is
set, ``csr.group_done`` pulses and ``busy`` falls.

A stream that stops after beat 0, 1 or 2 of the group's channel holds the group
back until the next read of another channel or of beat 3.

Projector
---------

``lock_req`` with ``lock_channel`` is held until ``lock_gnt``. The lock is
taken in a cycle when no lock is held and no group of that channel is active.
A group of the channel that is waiting to start stays back. The shift word is
then read in the next free shift-table cycle, and ``lock_gnt`` pulses in the
cycle after that, with ``lock_shift`` and ``lock_loaded`` valid in the same
cycle. ``lock_gnt`` therefore comes at least two cycles after ``lock_req``.
``unlock`` is a single-cycle pulse while the lock is held. Groups of the
channel may start from the cycle after it.

``q_req`` with ``q_beat`` reads a quiescent row of the locked channel and is
allowed only while the lock is held. It is held until ``q_gnt``, which can come
in the same cycle. ``q_rvalid`` follows exactly one cycle after ``q_gnt``, and
``q_rdata`` is valid only in that cycle.

``p_req`` with ``p_slot``, ``p_beat`` and ``p_wdata`` writes a row of the slot's
idle bank (the bank that is not active). It is held, with its data, until
``p_gnt``, and the row is written in the ``p_gnt`` cycle. ``bshift_wr`` writes
``bshift_data`` to the idle bank's shift word of ``bshift_slot`` in the same
cycle and has no handshake. Neither may target a slot whose commit is pending.

``commit_req`` with ``commit_slot``, ``commit_gen`` and ``commit_quiescent`` is
a single-cycle pulse, allowed only while no commit is pending, that is, not
between a ``commit_req`` and its ``commit_done``.

RAM arbitration
---------------

The beamformer's reads are known one cycle ahead, so every other user is
granted from registered state in the cycle the beamformer leaves a RAM free.

================== ==================================================================
RAM                users, highest priority first
================== ==================================================================
quiescent ``b``    weight read of beat b, projector read of beat b, group row b,
                   host read
projected          weight read of a projected beat, projector write, host read
shift table        weight read, lock shift read, group shift word, host read
================== ==================================================================

At one beat a cycle the weight reads take each quiescent RAM one cycle in four
and the shift table about one cycle in four, so the other users wait a few
cycles at most. A projector that reads one beat's RAM in every cycle holds back
the group and the host reads for that RAM for as long as it does so.

Host read window
----------------

``hostrd`` carries one request at a time. ``req`` is a single-cycle pulse with
the word address, and ``rvalid`` pulses with ``rdata`` when the word has been
read, at least three cycles later and later again while the RAM is busy.

=================== ==========================================================
word address        contents
=================== ==========================================================
0x00000 to 0x0FFFF  quiescent weight, channel*256 + beam*32 + input
0x10000 to 0x13FFF  projected weight, bank*8192 + slot*256 + beam*32 + input
0x14000 to 0x140FF  shift table, channel
0x14100 to 0x1413F  bank shift word, bank*32 + slot
0x14140 and above   zero
=================== ==========================================================

A weight reads as the real part in bits 11:0 and the imaginary part in bits
27:16, each sign-extended by four bits (bits 15:12 and 31:28). A read of a
channel whose group is being written may return the old or the new weight.

Reset
-----

While ``rst_n`` is low ``wread.rvalid``, ``lock_gnt``, ``q_gnt``,
``q_rvalid``, ``p_gnt``, ``commit_done``, ``hostrd.rvalid`` and the ``csr``
pulses are low, and ``busy`` is high. A group in progress is abandoned, and its
channel keeps whatever rows were written. Every loaded bit, use-projected bit
and active-bank bit is cleared, and pending commits and reverts are dropped.
Every port accepts in the first cycle after reset.

Checker
-------

``qh_wstore_checker`` is bound to the unit and asserts:

* every read is answered exactly ``WeightReadLatency`` cycles later, and every
  ``rvalid`` has its read,
* the bank bits change only after a boundary, a pending revert leaves
  use-projected clear, and ``commit_done`` follows a boundary with a pending
  commit,
* a projected read takes the bank that the latched bits show in the next
  cycle, with use-projected set there,
* a group starts only while pending and never inside its channel, staging is
  not written and ``group_req`` is not raised while ``busy``, and completion is
  followed by ``group_done``,
* the lock is requested only when not held, is released only when held, is
  never held on a channel with an active group, and ``lock_req``, ``q_req``
  and ``p_req`` are held with stable fields until granted,
* ``q_rvalid`` follows ``q_gnt``, a projected write never hits the active bank,
  and neither ``p_req`` nor ``bshift_wr`` targets a slot with a pending commit,
* a second commit is not requested while one is pending, and a host request
  does not overlap the previous one.

Verification
------------

``dv/unit/wstore/tb_qh_wstore.sv`` drives every port at random from a random
initial state and checks every response against a model in the testbench. The
model keeps the weights as the host words wrote them and derives rows, host
words and bank state by the rules above. Streams are a mix of short spectra,
full spectra, repeats of one channel and beats in any order, with gaps from
none to 70% and occasional aborts. Groups land under this traffic, and each
read of a channel with a group in flight is accepted as old or new, provided
all reads of one visit agree and the channel never returns to old weights. The
projector locks channels (often the one being loaded), reads rows in bursts,
writes the idle bank and commits with the current or a stale generation, some
commits are quiescent, and remaps and reverts are aimed at the boundary that
decides a commit. About one commit in ten is made with
``revert.solve_remapped`` high and the slot's present generation, which stands
for a slot remapped a multiple of 256 times during its solve, and the flag also
rises at random while a commit is pending. In about one commit request in four,
the revert of the same slot is driven in the same cycle. Whenever such a commit
is applied with nonzero rank, the slot's bank bit must have toggled and its
use-projected bit must be clear after the boundary, as the interface document
gives in section Registers, under Slot status, and the run with seed 1 reaches
this 625 times. Host reads cover every region, and reset is applied in
mid-traffic with traffic in the first cycle after it. The run is one million
cycles and fails unless each of these cases was reached.

``dv/unit/wstore_edges/tb_qh_wstore_edges.sv`` drives the meetings of this
document one at a time and checks each outcome against values the testbench
computes from its own weight sets. It covers a commit and a revert requested in
a boundary cycle (both wait for the next boundary), a commit requested just
before a boundary, which the ``sos`` beat already reads, a quiescent commit, a
commit and a revert of one slot in one cycle, a remap and a commit at one
boundary, a commit with the slot's present generation while
``revert.solve_remapped`` is high (discarded), a group held back by beats 0 to
2 of its channel and started in the cycle of beat 3, a lock taken in the cycle
in which a waiting group could start, a quiescent read in the ``lock_gnt``
cycle, a lock requested while a group of its channel is active, back-to-back
host reads and requests on every port in the first cycle after reset. It also
runs 200 cycles with an ``sos`` in every cycle while the lock is requested,
which holds the lock read off for the whole run, as the known-issues list gives
in section Weaknesses. The run is about 900 cycles.
