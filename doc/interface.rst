Quahog-RFI interface
====================

The block is seen through a sample stream in, a beam stream out, an AXI4-Lite
register port and an AXI4 master for weight loads, covariance export and
statistics records.

Ports
-----

The block has one clock and one reset. Every other port belongs to one of four
AMBA interfaces, and each follows its protocol's rules for valid, ready and
stable payload.

====================== ====== ====== =====================================================
port                   dir    width  use
====================== ====== ====== =====================================================
``clk``                in     1      600 MHz clock, every register on its rising edge
``rst_n``              in     1      synchronous reset, active low
``s_axis_tvalid``      in     1      sample beat offered
``s_axis_tready``      out    1      high in every cycle out of reset
``s_axis_tdata``       in     128    eight samples of 8+8 bits
``s_axis_tuser``       in     9      channel in 7:0, sos in 8
``m_axis_tvalid``      out    1      beam beat offered
``m_axis_tready``      in     1      beam beat taken
``m_axis_tdata``       out    64     two beams of 16+16 bits
``m_axis_tlast``       out    1      last beat of a spectrum
``m_axis_tuser``       out    2      drop flag in 0, error flag in 1
``s_axil_*``           in/out        AXI4-Lite slave, 20-bit address, 32-bit data
``m_axi_*``            in/out        AXI4 master, 40-bit address, 64-bit data, 4-bit ID
``irq``                out    1      level interrupt
====================== ====== ====== =====================================================

Reset
-----

While ``rst_n`` is low no port accepts a transfer and every valid and ready
output is low. ``irq`` is a register and is low from the first clock edge with
``rst_n`` low. In the first cycle after ``rst_n`` rises every port accepts a
transfer.

Reset clears every register, counter and table and empties the output FIFO.
Every channel becomes unloaded, and every slot is unmapped and on quiescent
weights, with bank 0 active, no warm start and its pulse detector unseeded.
Anything in flight is lost. An AXI burst under way is abandoned without its
remaining beats, so the system must reset the interconnect with the block.
Reset leaves the weight RAMs as they were (quiescent sets, projected banks and
bank shift words), and the memory windows read back those contents. No channel
uses them again until its weights are loaded or a commit writes its slot's
bank.

Input stream
------------

Sample j of an ``s_axis`` beat is placed in ``s_axis_tdata`` bits 16j+15 to
16j. A channel takes four consecutive accepted beats, and beat b carries inputs
8b to 8b+7. A spectrum is the 1024 beats of channels 0 to 255 in order, and sos
is set on beat 0 of channel 0 only.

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

A projected weight can be up to sqrt(32) times the largest quiescent weight
of its beam, and the projector makes room by lowering the beam's shift. A
quiescent beam should therefore leave three bits of headroom, with a shift of
3 or more or weights at most 2^-3 of full scale. Without it the projected
parts that outgrow 12 bits saturate, are counted, and the null is shallower.

``m_axis_tlast`` marks the last beat of a spectrum. ``m_axis_tuser[0]`` (drop)
is set on the first beat of the first spectrum delivered after one or more
spectra were dropped. ``m_axis_tuser[1]`` (error) is set, with TLAST, on the
last beat written of an aborted spectrum.

The output FIFO holds 1536 beats. A spectrum is admitted when its first output
beat arrives if at least 1024 FIFO entries are free, counting a beat held in
the serializer as used. A spectrum that is not admitted is discarded whole and
counted. An aborted spectrum that had written no beat leaves nothing.

AXI4-Lite
---------

The host port takes one read and one write at a time, and the two run
independently of each other. ``s_axil_awready`` and ``s_axil_wready`` are high
whenever the slave holds no write address or no write data respectively, and
``s_axil_arready`` is high whenever no read is in progress.

The write address and the write data may arrive in either order or together.
A second address or data beat is accepted while the response to the first
write is still outstanding, but it is not carried out until that response has
been taken. A write whose later half (address or data) is accepted in cycle T,
with no earlier response outstanding, takes effect in cycle T + 3, and
``s_axil_bvalid`` rises in cycle T + 4. A write held behind an outstanding
response is carried out as if its later half had been accepted in the cycle in
which that response is taken. The response to a ``TABLE_WRITE`` that reaches
the table comes two cycles later still.

Register reads return ``s_axil_rvalid`` four cycles after the address
handshake. Reads of the memory windows are forwarded to the memory that owns
them, and their latency is given in section Where requests meet.

Every access is one aligned 32-bit word. Address bits 1:0 are ignored, and so
are ``s_axil_awprot`` and ``s_axil_arprot``. The response is SLVERR, with no
effect and read data of zero, for:

* an address outside the register map and the memory windows, including the
  unused words of the register page,
* a write to a memory window,
* a memory-window read that has waited 512 cycles for the memory (section
  Where requests meet), which also sets ``IRQ_STATUS.WINDOW_TIMEOUT``,
* a write to a read-only register (marked RO below),
* a register write with ``s_axil_wstrb`` other than ``4'hf``,
* a write of an illegal value to ``N_INT`` or ``SOLVER_COLUMNS``,
* a descriptor-ring write refused by the ring rules (section Descriptor ring
  and export).

Every other access returns OKAY.

A read and a write that are in progress at the same time may meet on one
register in either order, so the read returns either the old or the new value.
A host that needs the new value waits for the write response before it issues
the read.

Memory read window
~~~~~~~~~~~~~~~~~~

A read of the weight store range (0x40000 to 0x9FFFF) is sent to the weight
store with the word address counted from 0x40000 (17 bits). A read of the
warm-start Q range (0xA0000 to 0xA3FFF) is sent to the solver with the word
address counted from 0xA0000 (12 bits). Reads of the gap from 0x90500 to
0x9FFFF are unmapped and are not forwarded.

On both ports ``req`` is a single-cycle pulse, ``addr`` is valid with it and
held until ``rvalid``, and the owner answers each request with exactly one
``rvalid`` pulse carrying ``rdata``. A new request is issued only after the
previous ``rvalid``.

Registers
---------

The register page runs from 0x00000 to 0x00FFF. C offsets, field masks and
shifts are given in the register header ``sw/qh_regs.h``, which names every
register ``QH_<name>`` and every field narrower than 32 bits
``QH_<register>_<field>_MASK`` and ``_SHIFT``. The bits shared by
``IRQ_STATUS`` and ``IRQ_ENABLE`` are named ``QH_IRQ_<field>``, and the
register arrays are given as functions of the index (``QH_CLIP_COUNT(input)``,
``QH_SLOT_STATUS(slot)``, ``QH_SLOT_RESULT(slot)``). Bits not listed read as
zero and are ignored on write. The header also gives the beat numbers and
64-bit field masks of the covariance export record (``QH_EXPORT_``, with
``QH_EXPORT_RECORD_OFFSET(slot)`` as the byte offset from ``EXPORT_BASE``) and
of the statistics record (``QH_STATS_``).

Access types are RW (read and write), RO (read only), W1C (write one to clear),
WC (a write of any value clears) and WO (writes have an effect, reads return
zero).

Control and schedule
~~~~~~~~~~~~~~~~~~~~

======= ============= ====== ========== ====================================================
offset  name          access reset      fields
======= ============= ====== ========== ====================================================
0x000   ID            RO     0x51485246 identification value
0x004   VERSION       RO     0x00010000 major in 31:16, minor in 15:0
0x008   CONTROL       RW     0          ENABLE (0): run the window schedule
0x00C   STATUS        RO     0          SOLVER_BUSY (0), TABLE_PENDING (1), RING_BUSY (2)
0x010   N_INT         RW     1024       VALUE (14:0): window length in spectra
0x014   CLIP_LIMIT    RW     0x7FFF     VALUE (14:0): most clipped snapshots a solved
                                        window may hold
0x018   STALE_LIMIT   RW     0          VALUE (3:0): consecutive failures that revert a
                                        slot, 0 disables the rule
======= ============= ====== ========== ====================================================

``N_INT`` accepts the multiples of 32 from 1024 to 16384. A new value takes
effect at the first spectrum boundary after the write, which restarts the
schedule and starts its spectrum 0. A write of the value already in force does
not restart it. A write of 1 to ``CONTROL.ENABLE`` while it is clear restarts
the schedule at the next boundary, and a write of 1 while it is already set has
no effect on the schedule. Clearing it stops new window marks, and the windows
left open are dropped by the next restart without an outcome.
``STATUS.SOLVER_BUSY`` is high from the start of a solve until its commit is
applied or discarded. The schedule and its rules are given in the schedule unit
document.

A slot's consecutive-failure count (``SLOT_STATUS.FAIL_COUNT``) is raised by
every close whose outcome is short, clipped, blanked or overrun, saturates at
15, and is cleared by an applied commit of the slot and by a remap, which wins
over a failure that meets it. A stale event is raised once each time a failure
moves the count onto ``STALE_LIMIT``. It sets the slot's bit in ``STALE_SLOTS``
and ``IRQ_STATUS.STALE``, counts once in ``CNT_STALE_EVENTS``, and returns the
slot to quiescent weights at the next boundary. With ``STALE_LIMIT`` at 15 the
count stays at 15 after the event, and later failures raise no further event. A
``STALE_LIMIT`` written at or below a slot's present count raises no event and
no revert for that slot while it stays there, until the count has been cleared
and has climbed to the limit again.

Interrupts
~~~~~~~~~~

======= ============= ====== ========== ====================================================
offset  name          access reset      fields
======= ============= ====== ========== ====================================================
0x020   IRQ_STATUS    W1C    0          RING_ERROR (0), WRITE_ERROR (1), STALE (2), DROP (3),
                                        FRAME_ERROR (4), SOLVE_DONE (5), WINDOW_TIMEOUT (6)
0x024   IRQ_ENABLE    RW     0          same bits as IRQ_STATUS
0x028   STALE_SLOTS   W1C    0          SLOTS (31:0): slot s reached its stale limit
======= ============= ====== ========== ====================================================

The status bits are set by these events.

============== ================================================================
bit            event
============== ================================================================
RING_ERROR     the descriptor ring stopped on a read response other than OKAY
WRITE_ERROR    an export write response other than OKAY
STALE          a slot's consecutive-failure count reached ``STALE_LIMIT``
DROP           an output spectrum was dropped
FRAME_ERROR    a framing error of any kind
SOLVE_DONE     the subspace solver finished a solve
WINDOW_TIMEOUT a memory-window read was answered with SLVERR at its wait limit
               (section Where requests meet)
============== ================================================================

An event in the cycle that a write of one clears its ``IRQ_STATUS`` or
``STALE_SLOTS`` bit leaves the bit set.
``irq`` is the registered OR of the enabled status bits. An event that reaches
``IRQ_STATUS`` in cycle E, or a write of ``IRQ_STATUS`` or ``IRQ_ENABLE`` that
takes effect in cycle E, is seen by a read sampling in cycle E + 1, and ``irq``
changes in cycle E + 2.

The WINDOW_TIMEOUT event falls in the cycle in which ``s_axil_rvalid`` rises
with the SLVERR of the timed-out read, and the bit reads as set from the next
cycle. An ``IRQ_STATUS`` read issued after that response has been taken
therefore sees it. A write of one that takes effect in the cycle in which
``s_axil_rvalid`` rises leaves the bit set, and one that takes effect a cycle
later clears it. Other SLVERR responses, such as those to unmapped addresses,
do not set it.

Solver parameters
~~~~~~~~~~~~~~~~~

======= ================ ====== ===== ==============
offset  name             access reset fields
======= ================ ====== ===== ==============
0x040   SOLVER_COLUMNS   RW     4     VALUE (2:0)
0x044   SOLVER_MAX_ITER  RW     8     VALUE (7:0)
0x048   SOLVER_TOLERANCE RW     0     VALUE (15:0)
0x04C   SOLVER_COLLAPSE  RW     0     VALUE (15:0)
0x050   SOLVER_ALPHA     RW     0     VALUE (15:0)
======= ================ ====== ===== ==============

``SOLVER_COLUMNS`` accepts 1 to 4. A ``SOLVER_MAX_ITER`` of 0 acts as 1.
``SOLVER_TOLERANCE`` and ``SOLVER_COLLAPSE`` are unsigned fractions in units of
2^-16, and ``SOLVER_ALPHA`` is unsigned 8.8. Their use in the iteration and the
rank decision is given in the solver unit document, section Solver parameters.
The five values are sampled when a solve starts, so a change affects the next
solve.

Pulse blanking
~~~~~~~~~~~~~~

======= ============= ====== ========== ====================================================
offset  name          access reset      fields
======= ============= ====== ========== ====================================================
0x060   BLANK_CONTROL RW     0x010A8000 ENABLE (0), THRESHOLD (15:8): T, unsigned 4.4,
                                        SHIFT (19:16): a, HOLD (27:24): H
0x064   BLANK_RUN     RW     8          VALUE (7:0): L, longest blanked run
0x068   BLANK_FLOOR   RW     0          VALUE (20:0): FLOOR, power at or below which
                                        nothing is detected
0x06C   BLANK_LIMIT   RW     0x7FFF     VALUE (14:0): most blanked snapshots a solved
                                        window may hold
======= ============= ====== ========== ====================================================

The detector, the meaning of T, a, H, L and FLOOR and the false-blank rates are
given in the specification, section Pulse blanking. Every field value is
accepted. The reset values leave blanking disabled, with T = 8.0, a = 10,
H = 1 and L = 8 ready for an enable. With these registers at their reset
values the block behaves as release 1.0 did, except for the FORMAT and the
length of the statistics record. The new counters then stay at zero, and so
does the blanked count of the covariance export record.

``BLANK_CONTROL``, ``BLANK_RUN`` and ``BLANK_FLOOR`` are sampled at every
spectrum boundary, and each snapshot uses the values sampled at the boundary
that started its spectrum. The cycle from which a write is seen is given in
section Where requests meet. Every detector is unseeded by reset and at a
boundary that samples ENABLE set where the previous boundary sampled it clear.
A slot's detector is unseeded at the boundary where the slot is remapped.
Blanking does not depend on ``CONTROL.ENABLE``. ``BLANK_LIMIT`` is used like
``CLIP_LIMIT``, with the value in force when the close is judged.

Slot table
~~~~~~~~~~

======= ================= ====== ===== ==========================================
offset  name              access reset fields
======= ================= ====== ===== ==========================================
0x080   TABLE_WRITE       RW     0     CHANNEL (7:0), SLOT (12:8), MAP (16)
0x084   TABLE_COMMIT      WO     0     GO (0)
0x088   TABLE_STATUS      RO/W1C 0     PENDING (0, RO), REJECT (1, W1C)
0x08C   TABLE_READ_SELECT RW     0     CHANNEL (7:0), SHADOW (16)
0x090   TABLE_READ        RO     0     SLOT (4:0), MAP (8)
======= ================= ====== ===== ==========================================

A write to ``TABLE_WRITE`` writes one entry of the shadow table. With MAP set
it maps CHANNEL to SLOT, and with MAP clear it unmaps CHANNEL and SLOT is
ignored. A write that would map a second channel to one slot is rejected by
the table and sets ``TABLE_STATUS.REJECT``, which stays set until cleared.
``TABLE_WRITE`` reads back the last value written, rejected or not, and a
write refused for its strobes leaves it unchanged. A
rejection that the table reports within three cycles of its write strobe is
visible to a status read issued after the write response. A rejection in the
cycle that a write of one clears the flag leaves it set. A write of
``TABLE_COMMIT`` with GO set requests that the shadow becomes active at the
next spectrum boundary, and ``TABLE_STATUS.PENDING`` is high until it has.
``TABLE_READ`` returns the entry of the channel selected by
``TABLE_READ_SELECT``, from the shadow copy when SHADOW is set and from the
active copy otherwise.

Clip counters
~~~~~~~~~~~~~

============= ============ ====== ===== =======================================
offset        name         access reset fields
============= ============ ====== ===== =======================================
0x100 + 4 i   CLIP_COUNT i WC     0     COUNT (31:0): clipped samples of input i
============= ============ ====== ===== =======================================

There are 32 clip counters, one per input (i = 0 to 31). They are kept in the
ingest unit and follow the counter rules below.

Event counters
~~~~~~~~~~~~~~

======= ======================= ====== ===== ================================================
offset  name                    access reset event counted
======= ======================= ====== ===== ================================================
0x200   CNT_FRAME_EARLY_SOS     WC     0     framing error, early sos
0x204   CNT_FRAME_MISSING_SOS   WC     0     framing error, missing sos
0x208   CNT_FRAME_CHANNEL       WC     0     framing error, channel
0x20C   CNT_ACM_OVERRUN         WC     0     boundary that found no free snapshot half
0x210   CNT_SPECTRA_DROPPED     WC     0     output spectrum dropped
0x214   CNT_SPECTRA_ABORTED     WC     0     output spectrum ended by an abort
0x218   CNT_SPECTRA_SENT        WC     0     output spectrum written whole
0x21C   CNT_COMMITS_APPLIED     WC     0     commit applied
0x220   CNT_COMMITS_DISCARDED   WC     0     commit discarded after a remap of its slot
0x224   CNT_OUTCOME_SOLVED      WC     0     close outcome solved
0x228   CNT_OUTCOME_UNMAPPED    WC     0     close outcome unmapped
0x22C   CNT_OUTCOME_SHORT       WC     0     close outcome short
0x230   CNT_OUTCOME_CLIPPED     WC     0     close outcome clipped
0x234   CNT_OUTCOME_OVERRUN     WC     0     close outcome overrun
0x238   CNT_SATURATIONS         WC     0     projected weights saturated after a clamped
                                             shift, several per cycle
0x23C   CNT_EXPORT_DONE         WC     0     covariance export record finished, a truncated
                                             record included
0x240   CNT_EXPORT_SKIPPED      WC     0     covariance export skipped
0x244   CNT_EXPORT_TRUNCATED    WC     0     covariance export record truncated
0x248   CNT_WRITE_ERRORS        WC     0     export write response other than OKAY
0x24C   CNT_RING_ERRORS         WC     0     descriptor ring stopped on a read error
0x250   CNT_WEIGHT_GROUPS       WC     0     weight-load group written to the weight store
0x254   CNT_SOLVES_DONE         WC     0     subspace solve finished
0x258   CNT_STALE_EVENTS        WC     0     slot reached its stale limit
0x25C   CNT_STATS_DONE          WC     0     statistics record finished
0x260   CNT_STATS_SKIPPED       WC     0     statistics record skipped
0x264   CNT_BLANKED             WC     0     snapshot blanked by a detector, captured or not
0x268   CNT_BLANK_RESEEDS       WC     0     detector re-seeded at its run limit
0x26C   CNT_OUTCOME_BLANKED     WC     0     close outcome blanked
======= ======================= ====== ===== ================================================

Every counter, the clip counters included, is 32 bits and saturates at 2^32 -
1. Neither a read nor a statistics record clears a counter. A framing error or
a clipped sample reaches its counter two cycles after the cycle in which its
beat is accepted. A blanked snapshot or a re-seed reaches its counter 8 cycles
after the cycle in which the snapshot's beat 3 is accepted. A ring read error
reaches ``RING_ERROR`` and ``CNT_RING_ERRORS`` one cycle after the cycle in
which the RLAST beat of the burst that carried it is accepted, and an export
write error reaches ``WRITE_ERROR`` and ``CNT_WRITE_ERRORS`` one cycle after
the cycle in which its response is accepted. A read samples the
counter in the cycle after its address handshake, so it includes every event
that reached the counter up to and including the handshake cycle. A clear
removes every event that reached the counter before the cycle in which the
write takes effect. An event that reaches it in that cycle is kept, and the
counter reads 1 afterwards (or the event's weight, for ``CNT_SATURATIONS``).

Slot status
~~~~~~~~~~~

============= ============= ====== ===== =======================================
offset        name          access reset fields
============= ============= ====== ===== =======================================
0x300 + 4 s   SLOT_STATUS s RO     0     see below
0x380 + 4 s   SLOT_RESULT s RO     0     RANK (2:0), ITERATIONS (15:8), KEPT (19:16),
                                           VALID (31)
============= ============= ====== ===== =======================================

``SLOT_STATUS`` s (s = 0 to 31) is read from the schedule unit.

===== ============= ==========================================================
bits  field         meaning
===== ============= ==========================================================
0     MAPPED        the slot is mapped in the active table
1     USE_PROJECTED the slot runs on projected weights
2     WINDOW_OPEN   a window has been opened and its close not yet set
3     START_PENDING a start mark waits for a snapshot half to carry it
4     CLOSE_PENDING a close mark waits for a snapshot half to carry it
5     SOLVING       the solver is working on this slot
6     SHORT         the open window is short
7     ACTIVE_BANK   the projected bank that the slot's channel reads while
                    USE_PROJECTED is set
11:8  FAIL_COUNT    consecutive-failure count, saturating at 15
14:12 LAST_OUTCOME  0 solved, 1 unmapped, 2 short, 3 clipped, 4 overrun,
                    5 blanked
15    OUTCOME_SEEN  LAST_OUTCOME holds an outcome
23:16 GEN           slot generation, one more at each remap, modulo 256
31:24 CHANNEL       channel in the active table, valid when MAPPED
===== ============= ==========================================================

``SLOT_STATUS.USE_PROJECTED`` and ``ACTIVE_BANK`` are the values latched for
the beamformer at a spectrum boundary. For a boundary accepted on ``s_axis``
in cycle A, the sos beat reaches the beamformer in cycle A + 1 and the bits
are latched at the end of that cycle. A read whose sampling cycle (the cycle
after its address handshake) is A + 2 or later returns the new values, and an
earlier read the old ones. In a read sampling in cycle A + 1 each other field
may be old or new. A commit decided at the boundary clears SOLVING, and
FAIL_COUNT when the commit is applied, from cycle A + 3. Every other field that
the boundary changes is new from cycle A + 2.

At a boundary the two bits of a slot are updated in this order:

1. a remap clears USE_PROJECTED,
2. an applied commit of nonzero rank sets USE_PROJECTED and toggles
   ACTIVE_BANK, and an applied rank-0 commit clears USE_PROJECTED,
3. a stale revert clears USE_PROJECTED.

ACTIVE_BANK changes only in step 2, and a discarded commit changes neither bit.
A stale revert does not discard a commit of the same slot at the same boundary,
so a commit of nonzero rank that meets a revert toggles ACTIVE_BANK and leaves
USE_PROJECTED clear. While USE_PROJECTED is clear, ACTIVE_BANK therefore names
the bank of the slot's last applied commit of nonzero rank (0 after reset), and
the next such commit is written into the other bank. Both bits follow every
boundary, including one whose spectrum the output FIFO drops.

A commit is discarded, and counted in ``CNT_COMMITS_DISCARDED``, when its slot
was remapped at any boundary after the first spectrum of the window the solve
was computed from, up to and including the boundary that decides the commit.
Any number of remaps discards it, so a slot whose GEN has come back to the
window's value after a multiple of 256 remaps is discarded too. A remap up to
the close already makes the close short, so a solved window has none, and its
commit is discarded by a remap during the solve or at the deciding boundary.
Every other commit is applied.

``SLOT_RESULT`` s holds the rank, the iteration count and the kept-column mask
of the slot's last finished solve. Bit k of KEPT is set when column k was kept,
not dropped, in the solve's last iteration. RANK counts the kept columns whose
lambda is above zero and above alpha times sigma^2, so its columns are a subset
of KEPT. A zero matrix gives a KEPT of zero. VALID is set by the first solve of
the slot after reset.

Descriptor ring and export
~~~~~~~~~~~~~~~~~~~~~~~~~~

======= ============== ====== ===== =============================================
offset  name           access reset fields
======= ============== ====== ===== =============================================
0x400   RING_BASE_LO   RW     0     ADDR (31:4): RING_BASE bits 31:4
0x404   RING_BASE_HI   RW     0     ADDR (7:0): RING_BASE bits 39:32
0x408   RING_SIZE      RW     0     VALUE (15:0): entries in the ring
0x40C   RING_TAIL      RW     0     VALUE (15:0)
0x410   RING_HEAD      RO     0     VALUE (15:0)
0x414   RING_CONTROL   RW     0     ENABLE (0)
0x418   RING_STATUS    RO     0     BUSY (0), ERROR (1)
0x420   EXPORT_BASE_LO RW     0     ADDR (31:13): EXPORT_BASE bits 31:13
0x424   EXPORT_BASE_HI RW     0     ADDR (7:0): EXPORT_BASE bits 39:32
0x428   EXPORT_ENABLE  RW     0     SLOTS (31:0): export slot s when bit s is set
0x42C   EXPORT_PERIOD  RW     0     VALUE (7:0)
0x430   AW_TIMEOUT     RW     1024  VALUE (15:0): cycles
0x440   STATS_BASE_LO  RW     0     ADDR (31:12): STATS_BASE bits 31:12
0x444   STATS_BASE_HI  RW     0     ADDR (7:0): STATS_BASE bits 39:32
0x448   STATS_PERIOD   RW     0     VALUE (15:0): spectra between statistics
                                    records, 0 stops them
======= ============== ====== ===== =============================================

``RING_BASE`` is 16-byte aligned, ``EXPORT_BASE`` 8 KB aligned and
``STATS_BASE`` 4 KB aligned, so their low address bits read as zero. A write
of ``EXPORT_BASE`` or ``STATS_BASE`` applies from the next record, and a
record already on the bus is finished at the base it started with.

``RING_STATUS.BUSY``, which ``STATUS.RING_BUSY`` repeats, is high while the
ring is enabled, not stopped on an error and ``RING_HEAD`` differs from
``RING_TAIL``. It is also high while an entry is being read, which goes on
after the ring is disabled, and while the weight group of an entry already
read has not yet been written to the weight store. BUSY comes from a register,
so it can fall up to one cycle after the last group has been written, and a
read issued after the response to a write of ``RING_TAIL`` or
``RING_CONTROL`` sees the effect of that write on it. Software can therefore
take BUSY low with ``RING_HEAD`` equal to ``RING_TAIL`` as the end of every
load it queued. ``RING_STATUS.ERROR`` is set when the ring stops
on a read error and is cleared when ``RING_CONTROL.ENABLE`` is written from 0
to 1, and an error in that same cycle leaves it set. The ring and export
behaviour is given in section Host memory below.

The ring registers are checked when they are written, and a write that would
break the ring returns SLVERR. The checks use ``RING_HEAD`` and BUSY as they
stand in the cycle in which the write is carried out, before a move of
``RING_HEAD`` in that cycle.

================================== ==================================================
write                              refused when
================================== ==================================================
``RING_BASE_LO``, ``RING_BASE_HI``  ``RING_CONTROL.ENABLE`` is set
or ``RING_SIZE``
``RING_TAIL``                      ENABLE is set and the value is either ``RING_SIZE``
                                   or more or a queued entry, which is one from
                                   ``RING_HEAD`` up to but not including
                                   ``RING_TAIL`` counted around the ring
``RING_CONTROL`` with ENABLE set   ENABLE is clear and ``RING_SIZE`` is below 2,
                                   ``RING_TAIL`` is ``RING_SIZE`` or more, or BUSY
                                   is set
================================== ==================================================

While the ring is disabled its registers take any value, and the enable checks
them. A ``RING_SIZE`` of 0 (the reset value) or 1 is therefore accepted, but
the ring cannot be enabled with it. The ring holds at most ``RING_SIZE`` - 1
queued entries, because ``RING_HEAD`` equal to ``RING_TAIL`` means an empty
ring, so a ring of one entry could never hold a load. Every ``RING_SIZE`` from 2
to 65,535 is legal. A base or size written while the ring is disabled is used
from the next enable. Until then ``RING_HEAD`` is not compared with a new
``RING_SIZE`` and can read ``RING_SIZE`` or more.

A ``RING_TAIL`` written while the ring is enabled queues the entries from the
old tail up to the new one, counted around the ring. A value on a queued
entry would move the tail back over entries not yet read, or fill the ring
past ``RING_SIZE`` - 1 entries, so it is refused. This includes the value of
``RING_HEAD`` while its entry is being read. A value on an entry the ring has
already passed cannot be told apart from an advance, so it is taken as one and
those entries are read again with their present contents. To drop queued
entries, software disables the ring, waits for BUSY low, writes ``RING_TAIL``
and enables the ring again.

An enable sets ``RING_HEAD`` to zero, so software normally writes
``RING_TAIL`` (0, or the number of entries it has placed from entry 0) before
it enables the ring. An entry whose set is being read when the ring is
disabled is finished. Its group is written, ``RING_HEAD`` passes it, and no
later entry is read. BUSY stays high until then, and an enable is refused while
it does, because the finished entry would move ``RING_HEAD`` after the enable
had cleared it. A write of 1 to ENABLE while it is set is accepted and has no
effect, so a ring stopped on an error stays stopped until it is disabled and
enabled again.

Host address map
----------------

The table gives the ranges of the 20-bit byte address. Every other address
is unmapped, and the memory windows are read only.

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
extended to bits 15:12 and 31:28. A warm-start Q element reads as 16+16. The
warm-start window reads the stored Q of a slot whether or not it is valid.

Host memory
-----------

The AXI4 master uses 64-bit data, bursts of at most 16 beats that never cross a
4 KB boundary, ID 0 for weight-load reads and ID 1 for covariance and
statistics writes. The burst attributes are constant.

============================================ ====== ==========================================
outputs                                      value  meaning
============================================ ====== ==========================================
``m_axi_arid``                               0      weight-load reads
``m_axi_awid``                               1      covariance and statistics writes
``m_axi_arsize``, ``m_axi_awsize``           3      8 bytes a beat
``m_axi_arburst``, ``m_axi_awburst``         1      INCR
``m_axi_arlock``, ``m_axi_awlock``           0      normal access
``m_axi_arcache``, ``m_axi_awcache``         0      device, non-bufferable
``m_axi_arprot``, ``m_axi_awprot``           0      unprivileged, secure, data
``m_axi_arqos``, ``m_axi_awqos``             0      no QoS
``m_axi_bready``                             1      high in every cycle out of reset
============================================ ====== ==========================================

Weight loads come from a descriptor ring of 16-byte entries at ``RING_BASE``.
Bits 39:0 of the first 64-bit word are the address of the channel's weight set
and bits 7:0 of the second word are the channel. Address bits 2:0 are ignored,
because a weight set is 8-byte aligned, and so are bits 63:40 of the first word
and bits 63:8 of the second. The 1032-byte layout of a weight set is given in
the specification, section Weights.

The ring holds ``RING_SIZE`` entries. The host advances ``RING_TAIL`` past the
entries it has written and the block advances ``RING_HEAD`` past each entry
whose group has been handed to the weight store. The ring runs while it is
enabled and head differs from tail, one channel at a time. A read response
other than OKAY, on a descriptor or on weight data, stops the ring with the
channel uncommitted, sets the ring error status and raises its interrupt. The
staged beats of a failed set are dropped, so a channel never runs on part of a
set.

EXOKAY counts as an error, on reads and on writes. AXI4 gives EXOKAY only in
answer to an exclusive access, and the block issues none (``ARLOCK`` and
``AWLOCK`` are 0), so an EXOKAY response is a protocol error of the system and
is treated like SLVERR.

A covariance export record for slot s is placed at ``EXPORT_BASE + s * 8192``.
It holds 530 beats of 64 bits, written in order, the status beat last. The
next burst address may be raised while the last beat of the previous burst
waits for ``m_axi_wready``.

====== ========================================================================
beat   contents
====== ========================================================================
0      header: slot in 4:0, generation in 15:8, snapshot count in 30:16,
       clipped count in 46:32, record sequence number in 63:48
1-528  entry n - 1 of the triangle, real part in 31:0, imaginary part in 63:32
529    status: bit 0 complete, bit 1 truncated, blanked count in 30:16,
       sequence number in 63:48
====== ========================================================================

A slot with its export enabled is exported at every ``EXPORT_PERIOD``-th close
of that slot, whatever the close's outcome (a period of 0 or 1 exports every
close). Each slot counts its closes while its bit in ``EXPORT_ENABLE`` is set.
The count starts from zero at reset, at every write of ``EXPORT_PERIOD`` (for
every slot, also when the value is unchanged), at a write of ``EXPORT_ENABLE``
that sets the slot's bit from clear, and at each close that is due, whether its
export is written or skipped. A close carried out in the cycle after such a
write takes effect is the first close of the new count and is judged against
the new period, so it is due only when that period is 0 or 1.

The header's generation is the window's. The header's snapshot and clipped
counts and the status beat's blanked count are those of the window's close
(specification, section Covariance), so a blanked snapshot counts in the
blanked count alone. The sequence number is shared by all slots and is used up
by every record that is started on the bus, including one whose first address
timed out. A truncated record has status bit 0 clear and bit 1 set, and it
counts as done as well as truncated. An export that is due while the write side
is busy is skipped and counted. A first burst address raised in cycle r times
out unless it is accepted before cycle r + ``AW_TIMEOUT``. A timed-out address
is still held until it is accepted, that burst is then sent with write strobes
off and a correct WLAST, and the export is skipped and counted with no further
burst. An ``AW_TIMEOUT`` of 0 disables the timeout, so the record waits for its
address. The ACM's next pass waits for the export to read the slot's rows for
at most 1,024 cycles from the close. If the pass reaches the slot before every
row has been read, the remaining beats go out with strobes off and the status
beat marks the record truncated. A write response other than OKAY is counted in
``CNT_WRITE_ERRORS`` and raises ``WRITE_ERROR``, including the response to a
burst sent with strobes off.

Statistics records
~~~~~~~~~~~~~~~~~~

While ``STATS_PERIOD`` is not zero, a statistics record comes due at every
``STATS_PERIOD``-th spectrum boundary, counted from the cycle in which the
latest write of ``STATS_PERIOD`` takes effect, a write of the value already in
force included. A boundary in that cycle is the first of the new count. Writing
0 stops further records, and a record already on the bus is finished. Every
record is written to the same place, ``STATS_BASE``, so software copies a
record out before the next one is due.

The record is captured at the boundary that makes it due, accepted on
``s_axis`` in cycle A. The counter and clip-counter fields, beats 158 and 159
included, hold what a read sampling in cycle A + 1 returns, so they include
every event that reached the counter up to and including cycle A. The
``SLOT_STATUS`` words hold what a ``SLOT_STATUS`` read sampling in cycle A + 2
returns (section Slot status). The slot results (``SLOT_RESULT`` and its five
values) are copied in cycle A + 1 and are what a read sampling in that cycle
returns, so a solve whose result arrives in cycle A shows in the next record.
Nothing that happens while the record is being written changes it.

The record is 161 beats of 64 bits (1,288 bytes), written in order with the
status beat last. Its 32-bit words are placed with the lower-numbered word in
bits 31:0.

======= ===================================================================
beat    contents
======= ===================================================================
0       SEQUENCE in 15:0, FORMAT (2) in 23:16, SPECTRUM in 63:32
1-13    event counters 0x200 to 0x260 in offset order, two a beat, bits
        63:32 of beat 13 zero
14-29   clip counters 0 to 31, two a beat
30-157  four beats for slot s from beat 30 + 4s, which hold in turn
        ``SLOT_STATUS`` s and ``SLOT_RESULT`` s, lambda 0 and lambda 1,
        lambda 2 and lambda 3, and sigma^2 and a zero word
158     ``CNT_BLANKED`` in 31:0, ``CNT_BLANK_RESEEDS`` in 63:32
159     ``CNT_OUTCOME_BLANKED`` in 31:0, zero in 63:32
160     status: bit 0 complete, SEQUENCE in 63:48
======= ===================================================================

SEQUENCE is the statistics sequence number. It starts at 0 after reset and is
used up by every record started on the bus, one whose first address timed out
included. SPECTRUM is the schedule's number of the spectrum that the boundary
starts, counted from the schedule's last restart as in the specification,
section Snapshots and windows, modulo 2^32. It is 0 until the first restart
after reset and holds its last value while the schedule is stopped.

Lambda k is the Rayleigh-quotient estimate of column k of the slot's last
finished solve, and sigma^2 its noise eigenvalue (trace - sum of the kept
lambdas) / (32 - d), where d is the solve's column count. Each is an IEEE 754
binary32 value in the units of the exported covariance entries, R summed over
the window. The solver's 18-bit mantissa fills the top 18 bits of the
significand, so the conversion is exact. A column that was not kept, or lies
beyond the solve's column count, reads 0.0, and so do all five values of a slot
that has not finished a solve since reset.

A statistics record that comes due while the write side carries a covariance
record or an earlier statistics record is skipped and counted. When a
statistics record and a covariance export come due in one cycle, the
covariance record is written and the statistics record is skipped and counted.
The ``AW_TIMEOUT`` and write-response rules of the covariance export hold for
statistics records too. A record of either kind is done when the response to
its last burst arrives.

Where requests meet
-------------------

The table gives the outcome where two requests meet on one register or
resource in the same cycle, or while one is in progress, for the cases that
are not given with the register or function concerned.

============================================ ====================================================
requests                                     outcome
============================================ ====================================================
write of ``N_INT`` or ``CONTROL`` that       the boundary sees the new value, so a restart or a
takes effect in the cycle in which a         stop applies there. A write that takes effect one
boundary's sos beat is accepted              cycle later is seen from the next boundary
``TABLE_COMMIT`` or ``TABLE_WRITE`` that     the boundary does not see it. The commit applies at
takes effect in the cycle in which a         the next boundary, and the entry waits in the shadow
boundary's sos beat is accepted              for a later commit. A write that takes effect one
                                             cycle earlier is seen at this boundary
commit that the solver requests in the       the commit waits for the next boundary. One
cycle after a boundary's sos beat is         requested earlier applies at this boundary
accepted, or later
second ``TABLE_COMMIT`` with GO set, or one  neither write has an effect, so the next boundary
with GO clear, while a commit is pending     applies the shadow once, with every shadow write
                                             that the boundary sees
host memory-window read and any other user   the other user wins, and the host read waits for a
of that RAM (BF weight read, projector,      free cycle, at most as long as the table below
weight-load group, solver)                   gives. The read returns the word as it stands in
                                             that cycle, which is the word before or after a
                                             write by the design. Reads are served in order, so
                                             a word never reads older after it has read newer.
weight-load group and ingest inside the      the group waits until the channel's four beats have
channel                                      passed, so each spectrum sees all old or all new
weight-load group and the projector lock     the group waits until the projector's last quiescent
                                             read, and a commit already requested still applies
remap and commit at one boundary             the remap is applied first, so the commit is
                                             discarded and counted
remap of a slot during the warm-start store  every word that the store wrote before the boundary
of its solve                                 that applies the remap keeps the solve's value, and
                                             no word is written from that boundary on. The
                                             window can then read a mix of the two solves'
                                             columns, each four-element word whole, and the
                                             slot's warm start is invalid
write of ``BLANK_CONTROL``, ``BLANK_RUN`` or the boundary sees the new values, and every snapshot
``BLANK_FLOOR`` that takes effect in the     of the spectrum it starts uses them. An ENABLE set
cycle in which a boundary's sos beat is      there, after the previous boundary saw it clear,
accepted                                     unseeds every detector at this boundary. A write
                                             that takes effect one cycle later is seen from the
                                             next boundary
remap of a slot at the boundary right after  the snapshot is taken first. Its decision, its
beat 3 of one of its snapshots (channel 255  blanked tag in its own half and its counter event
at one beat a cycle, or an early sos after   stand. The detector is then unseeded, so the
the slot's channel)                          snapshot's change to the state is lost and the
                                             slot's first snapshot after the boundary seeds the
                                             detector
framing restart that brings a slot's channel the second snapshot sees the state left by the
back a few cycles after beat 3 of its        first, as at any distance. A remap of the slot at
previous snapshot, as an early sos right     the restart's boundary unseeds the detector between
after channel 0 does                         the two
blanked snapshot whose tag carries a close   the old window is read out and closed with its own
and a start of its slot together             counts. The new window then starts without a
                                             snapshot, reads as zero and holds the blanked
                                             snapshot in its blanked count
boundary that ends a whole spectrum while    the ACM takes a half in the cycle after its
the ACM still works on the half handed over  boundary and is free again from cycle A + 1 + P,
at the boundary accepted in cycle A          with the pass length P given at the end of this
                                             section. A boundary in that cycle or later hands
                                             its half over, and one in an earlier cycle is
                                             counted in ``CNT_ACM_OVERRUN``
write of ``CLIP_LIMIT``, ``BLANK_LIMIT``,    the close uses the values in force in the cycle C
``EXPORT_ENABLE`` or ``EXPORT_PERIOD`` that  in which it is carried out (given at the end of
takes effect during a pass that carries a    this section), so it sees a write that takes
close                                        effect before C and not one that takes effect in
                                             C or later. The close's outcome reaches its
                                             counter in cycle C + 2
============================================ ====================================================

A memory-window read that waits w cycles is answered with ``s_axil_rvalid``
6 + w cycles after its address handshake, for w up to 511. A read whose wait
reaches 512 cycles is answered with SLVERR and read data of zero, with
``s_axil_rvalid`` 518 cycles after its address handshake, and sets
``IRQ_STATUS.WINDOW_TIMEOUT`` (section Interrupts). The longest wait depends on
the window.

================= ============ ==================================================
window            longest wait users ahead of the host read
================= ============ ==================================================
quiescent weights 3 cycles     the BF weight read of the same beat row, one
                               projector read and one weight-load group write
projected weights 129 cycles   the BF weight read of 32 channels on projected
                               weights in a row, then one projector write
shift table       3 cycles     the BF shift read, the projector's lock read and
                               one weight-load group write
bank shift words  0            none
warm-start Q      1 cycle      one solver read or write
================= ============ ==================================================

These waits hold for whole spectra at up to one beat a cycle. An early sos
restarts the weight read at beat 0 of channel 0, so a run of cut spectra can
hold a read off for as long as the run lasts. This happens to a read of
projected weights when every channel that the cut spectra carry is on
projected weights, and to a read of the shift table or of the quiescent
weights of inputs 0 to 7 when an sos arrives in every cycle. Such a read ends
in SLVERR at the limit above, so a register read issued behind it is not held
for the length of the run.

A read that ends in SLVERR after it has reached the memory is still answered
by the memory, and that answer is discarded. A later read of the same window
is not passed to the memory until the discarded answer has arrived, so that it
cannot be taken for the later read. If it arrives d cycles after the later
read's address handshake, with d of 1 or more, the later read reaches the
memory d cycles late and its wait w includes those d cycles. Its wait still
counts from its own handshake, and it ends in SLVERR at the same limit. Reads
of registers and of the other memory are not held by a discarded answer.

The covariance pass over a half handed over at a boundary accepted in cycle A
starts in cycle A + 1 and lasts P cycles. With a accumulated snapshots (a of 1
or more), P is 15 + 33a when the half has no blanked snapshot, no start or
close mark on a slot without a snapshot, no close on its highest accumulated
slot and no close together with a start, and when no row read is granted to
the solver or the export while the pass issues rows. No pass with a
accumulated snapshots is shorter. In general P is at most 15 + 33a + 8b + 4n +
r, plus d + 8 for each close, where b counts the blanked snapshots, n the
slots with a mark and no snapshot and r the row reads granted during the pass.
d is 38 for a solved close and 1 for any other. A solved close and each
covariance export record read 33 rows. A pass that writes a slot whose export
is still reading it also waits for the export, at most 1,024 cycles from the
close. A half with no tag set takes 4 cycles.

A close whose mark is the only one in its half, with no row read granted
before it, is carried out in the cycle C below. m is the number of slots below
the closing slot that have a snapshot in the half, which for a whole spectrum
are its mapped slots below.

=================================== ==============
close                               C
=================================== ==============
after the slot's snapshot           A + 49 + 33m
slot's snapshot blanked             A + 11 + 33m
no snapshot of the slot, m = 0      A + 5
no snapshot of the slot, m > 0      A + 12 + 33m
=================================== ==============

A close that meets a start of its slot takes the rows without a snapshot of the
slot, whether the slot has a snapshot or not, because the old window is read
out before the start's snapshot is written. Each blanked snapshot below the
closing slot makes C 25 cycles earlier. A close that takes the rows without a
snapshot of its slot comes 8 cycles earlier still when the nearest snapshot
below it is blanked, or 7 when the next snapshot below that blanked one is
accumulated. Other marks in the half, a close of this half or an earlier one
that is still in progress, an export still reading a slot that has a snapshot
or a start in the half, and row reads only make C later, up to the end of the
pass. C is never earlier than A + 5, so a write that takes effect by cycle
A + 4 reaches every close of the half.
