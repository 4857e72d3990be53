Quahog-RFI interface
====================

AXI4-Lite
---------

The host port is an AXI4-Lite slave with 32-bit data and a 20-bit byte
address. It takes one read and one write at a time, and the two run
independently of each other. ``s_axil_awready`` and ``s_axil_wready`` are high
whenever the slave holds no write address or no write data respectively, and
``s_axil_arready`` is high whenever no read is in progress. All three are low
while ``rst_n`` is low and high in the first cycle after it rises.

The write address and the write data may arrive in either order or together.
A second address or data beat is accepted while the response to the first
write is still waiting for ``s_axil_bready``, but it is not carried out until
that response has been taken. A write is carried out two cycles after both of
its halves are held, and ``s_axil_bvalid`` rises in the cycle after that. The
response to a ``TABLE_WRITE`` comes two cycles later still.

Register reads return ``s_axil_rvalid`` four cycles after the address
handshake. Reads of the memory windows are forwarded to the memory that owns
them and wait for a free RAM cycle, so their latency varies. ``s_axil_bvalid``
and ``s_axil_rvalid`` are low while ``rst_n`` is low.

Every access is one aligned 32-bit word. Address bits 1:0 are ignored, and so
are ``s_axil_awprot`` and ``s_axil_arprot``. A register write with
``s_axil_wstrb`` other than ``4'hf`` is rejected. The response is SLVERR, with
no effect and read data of zero, for:

* an address outside the register map and the memory windows, including the
  unused words of the register page,
* a write to a memory window,
* a write to a read-only register (marked RO below),
* a register write with a partial strobe,
* a write of an illegal value to ``N_INT`` or ``SOLVER_COLUMNS``.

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
register ``QH_<name>`` and every field ``QH_<register>_<field>_MASK`` and
``_SHIFT``. Bits not listed read as zero and are ignored on write.

Access types are RW (read and write), RO (read only, a write returns SLVERR),
W1C (write one to clear), WC (a write of any value clears) and WO (writes have
an effect, reads return zero).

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

A write to ``N_INT`` of a value below 1024, above 16384 or not a multiple of 32
returns SLVERR and leaves the register unchanged. A new value takes effect at
the first spectrum boundary after the write, which restarts the schedule and
starts its spectrum 0. A write of the value already in force does not restart
it. Setting ``CONTROL.ENABLE`` restarts the schedule at the next boundary.
Clearing it stops new window marks, and the windows left open are dropped by
the next restart without an outcome. ``STATUS.SOLVER_BUSY`` is high from the
start of a solve until its commit is applied or discarded. The schedule and its
rules are given in the schedule unit document.

Interrupts
~~~~~~~~~~

======= ============= ====== ========== ====================================================
offset  name          access reset      fields
======= ============= ====== ========== ====================================================
0x020   IRQ_STATUS    W1C    0          RING_ERROR (0), WRITE_ERROR (1), STALE (2), DROP (3),
                                        FRAME_ERROR (4), SOLVE_DONE (5)
0x024   IRQ_ENABLE    RW     0          same bits as IRQ_STATUS
0x028   STALE_SLOTS   W1C    0          SLOTS (31:0): slot s reached its stale limit
======= ============= ====== ========== ====================================================

The status bits are set by these events.

=========== ===================================================================
bit         event
=========== ===================================================================
RING_ERROR  the descriptor ring stopped on a read response other than OKAY
WRITE_ERROR an export write response other than OKAY
STALE       a slot's consecutive-failure count reached ``STALE_LIMIT``
DROP        an output spectrum was dropped
FRAME_ERROR a framing error of any kind
SOLVE_DONE  the subspace solver finished a solve
=========== ===================================================================

An event in the cycle that a write of one clears its bit leaves the bit set.
``irq`` is the OR of the status bits that are enabled, registered, so it
follows a status or enable change by one cycle.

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

``SOLVER_COLUMNS`` accepts 1 to 4, and any other value returns SLVERR. The
numeric meaning of the other fields is given in the specification, section
Solve and commit, and its solver sections. The five values are sampled when a
solve starts, so a change affects the next solve.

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
the table and sets ``TABLE_STATUS.REJECT``, which stays set until cleared. A
rejection that the table reports within three cycles of its write strobe is
visible to a status read issued after the write response. A rejection in the
cycle that a write of one clears the flag leaves it set. A write of ``TABLE_COMMIT`` with GO set
requests that the shadow becomes active at the next spectrum boundary, and
``TABLE_STATUS.PENDING`` is high until it has. ``TABLE_READ`` returns the
entry of the channel selected by ``TABLE_READ_SELECT``, from the shadow copy
when SHADOW is set and from the active copy otherwise.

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
0x220   CNT_COMMITS_DISCARDED   WC     0     commit discarded on a generation change
0x224   CNT_OUTCOME_SOLVED      WC     0     close outcome solved
0x228   CNT_OUTCOME_UNMAPPED    WC     0     close outcome unmapped
0x22C   CNT_OUTCOME_SHORT       WC     0     close outcome short
0x230   CNT_OUTCOME_CLIPPED     WC     0     close outcome clipped
0x234   CNT_OUTCOME_OVERRUN     WC     0     close outcome overrun
0x238   CNT_SATURATIONS         WC     0     projected weights saturated after a clamped
                                             shift, several per cycle
0x23C   CNT_EXPORT_DONE         WC     0     covariance export record completed
0x240   CNT_EXPORT_SKIPPED      WC     0     covariance export skipped
0x244   CNT_EXPORT_TRUNCATED    WC     0     covariance export record truncated
0x248   CNT_WRITE_ERRORS        WC     0     export write response other than OKAY
0x24C   CNT_RING_ERRORS         WC     0     descriptor ring stopped on a read error
0x250   CNT_WEIGHT_GROUPS       WC     0     weight-load group written to the weight store
0x254   CNT_SOLVES_DONE         WC     0     subspace solve finished
0x258   CNT_STALE_EVENTS        WC     0     slot reached its stale limit
======= ======================= ====== ===== ================================================

Every counter, the clip counters included, is 32 bits and saturates at
2^32 - 1. A write of any value with a full strobe clears it. When an event
arrives in the cycle the clear takes effect, the counter reads 1 afterwards
(or the event's weight, for ``CNT_SATURATIONS``). Events reach the counters one
cycle after they occur, and a read samples the counter in the cycle after its
address handshake, so it includes every event up to the cycle before the
handshake.

Slot status
~~~~~~~~~~~

============= ============= ====== ===== =======================================
offset        name          access reset fields
============= ============= ====== ===== =======================================
0x300 + 4 s   SLOT_STATUS s RO     0     see below
0x380 + 4 s   SLOT_RESULT s RO     0     RANK (2:0), ITERATIONS (15:8), VALID (31)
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
11:8  FAIL_COUNT    consecutive-failure count, saturating at 15
14:12 LAST_OUTCOME  0 solved, 1 unmapped, 2 short, 3 clipped, 4 overrun
15    OUTCOME_SEEN  LAST_OUTCOME holds an outcome
23:16 GEN           slot generation
31:24 CHANNEL       channel in the active table, valid when MAPPED
===== ============= ==========================================================

``SLOT_RESULT`` s holds the rank and iteration count of the slot's last
finished solve. VALID is set by the first solve of the slot after reset.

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
0x420   EXPORT_BASE_LO RW     0     ADDR (31:3): EXPORT_BASE bits 31:3
0x424   EXPORT_BASE_HI RW     0     ADDR (7:0): EXPORT_BASE bits 39:32
0x428   EXPORT_ENABLE  RW     0     SLOTS (31:0): export slot s when bit s is set
0x42C   EXPORT_PERIOD  RW     0     VALUE (7:0)
0x430   AW_TIMEOUT     RW     1024  VALUE (15:0): cycles
======= ============== ====== ===== =============================================

``RING_BASE`` is 16-byte aligned and ``EXPORT_BASE`` 8-byte aligned, so their
low address bits read as zero. ``RING_STATUS.ERROR`` is set when the ring stops
on a read error and is cleared when ``RING_CONTROL.ENABLE`` is written from 0
to 1, and an error in that same cycle leaves it set. The ring and export
behaviour is given in the specification, section Host memory.

Memory windows
~~~~~~~~~~~~~~

=================== ================== ======
range               contents           access
=================== ================== ======
0x40000 to 0x7FFFF  quiescent weights  RO
0x80000 to 0x8FFFF  projected weights  RO
0x90000 to 0x903FF  shift table        RO
0x90400 to 0x904FF  bank shift words   RO
0xA0000 to 0xA3FFF  warm-start Q       RO
=================== ================== ======

The word layout of each window is given in the specification, section Host
address map.
