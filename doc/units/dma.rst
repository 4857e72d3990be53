Host memory master (qh_dma)
===========================

``qh_dma`` is the block's AXI4 master. Its read side, ``qh_dma_load``, fetches
weight-load descriptors and channel data with ID 0. Its write side,
``qh_dma_export``, writes covariance export records and statistics records
with ID 1, one record at a time, and ``qh_dma_stats`` reads the statistics
beats ahead of the bus. The record layouts and the rules seen by the host are
given in the Quahog-RFI interface document, section Host memory.

Ports
-----

=============== =========================== ==========================================
port            modport                     use
=============== =========================== ==========================================
``clk``         input                       600 MHz clock
``rst_n``       input                       synchronous reset, active low
``m_axi_*``     flat                        AXI4 master, 40-bit address, 64-bit data
``wload``       ``qh_wload_if.dma``         staged channels for the weight store
``close``       ``qh_close_if.exporter``    window closes, ``export_hold`` to the ACM
``acc``         ``qh_acc_rd_if.requester``  accumulator rows of a closed window
``csr``         ``qh_dma_csr_if.dma``       settings, events, statistics beat reads
=============== =========================== ==========================================

Read side
---------

``qh_dma_load`` carries out one ring entry at a time. It reads the 16-byte
descriptor as one burst of two beats, then reads the channel's 129 beats into
the weight store's staging buffer in bursts that end at 16 beats and at 4 KB
pages, hands the group to the store with ``wload.group_req`` and advances
``RING_HEAD``. A descriptor is read only while ``wload.busy`` is low, so the
staging buffer is never written while the store still copies the previous
group. An entry that has started is finished even if the ring is disabled,
and ``RING_HEAD`` then wraps by the size taken at the last enable, because a
size written after the disable applies only from the next enable. A
read response other than OKAY pulses ``csr.ring_error``, drops the staging
writes from that beat on and stops the ring until ``ring_enable`` is low.

The load relies on the register block for a sane ring. ``qh_regs_control``
refuses a base or size write while the ring is enabled, a tail write while
enabled that is outside the ring or on a queued entry, and an enable unless the
size is at least 2, the tail is below it and ``csr.ring_busy`` is low. The head
therefore stays below ``RING_SIZE`` and never passes the tail while the ring is
enabled, and every descriptor read falls inside the ring.

``m_axi_arvalid``, ``m_axi_awvalid`` and ``m_axi_wvalid`` are gated with
``rst_n``, so they are low from the first cycle of a reset, as AXI4 asks of a
master, while the flops behind them clear at the first clock edge.

``csr.ring_busy`` is a flop. It is set in the cycle after any of these holds,
and cleared otherwise:

* the ring is enabled and not stopped, and ``RING_TAIL`` differs from
  ``RING_HEAD``, where the first enabled cycle compares the tail with 0
  because the head is cleared a cycle later
* a descriptor or weight data is being read, or the group is being handed over
* ``wload.busy`` is high, so the store holds a group it has not finished
  writing

The bit therefore falls in the second cycle after the store completes the last
group, and it is high in every cycle in which ``wload.busy`` is.

Write side
----------

The write side is idle, or it carries one record from its start to the
response of its last burst. Both kinds are written in bursts of 16 beats from
a fixed base, with the status beat last.

============= ====== ====== ===================================================
record        beats  bursts first address
============= ====== ====== ===================================================
covariance    530    34     ``EXPORT_BASE`` bits 39:13, plus slot * 8192
statistics    161    11     ``STATS_BASE`` bits 39:12
============= ====== ====== ===================================================

Each slot has an 8-bit close count. A close of a slot whose ``export_enable``
bit is set is due when ``EXPORT_PERIOD`` is 0 or 1 or when the count plus one
reaches the period. A due close clears the count, and any other close of an
enabled slot adds one. ``qh_regs`` raises ``csr.export_period_written`` for one
cycle together with a newly written period, whatever its value, and every
count is cleared in that cycle. A slot's count is also cleared in the first
cycle in which its enable bit is set, found against a registered copy of
``export_enable``. A close in such a cycle is the first close of the new
count, so it leaves the count at 1, or is due if the period is 0 or 1. The
restart is applied after the add and compare rather than before them, because
``close.info`` starts the unit's worst setup path.

A record starts in a cycle in which the write side is idle. The cycle after
the response to a record's last burst, in which the record is reported done,
counts as idle, so a record that comes due in that cycle is started there.
``close.valid`` for a slot whose export is due starts a covariance record, and
otherwise ``csr.stats_due`` starts a statistics record. A close that is due
while the write side is busy is skipped, and so is a statistics record that is
due while it is busy or in the cycle a covariance record starts. Each burst
address is followed by its beats before the next address is raised, and the
address of the last burst waits until every earlier burst has its response, so
the status beat lands last.

While the first address of a record waits for ``awready``, a counter runs
against ``AW_TIMEOUT`` (0 disables it). If it expires, the address is still
held until it is taken, because AXI does not allow an address to be withdrawn.
That burst is then sent with ``wstrb`` low and a correct ``wlast``, no further
burst follows, and the record ends as skipped once its response has arrived.
Each record kind has its own 16-bit sequence number, which advances at the end
of every record, a skipped one included.

============================= ============================================================
event                         cycle
============================= ============================================================
``export_done``               cycle after the last response of a covariance record, a
                              truncated one included
``export_truncated``          cycle after the last response of a truncated covariance record
``export_skipped``            cycle after a due close finds the write side busy, or after
                              the last response of a timed-out covariance record
``stats_done``                cycle after the last response of a statistics record
``stats_skipped``             cycle after a due statistics record does not start, or after
                              the last response of a timed-out statistics record
``write_error``               a write response other than OKAY
============================= ============================================================

Both skip outputs are driven from a flop, because a busy skip depends on
``close.info`` through the slot's close count, and a path from that input to a
port would carry both port delays. A busy skip and a timeout skip of the same
kind can fall in one cycle. One is then reported in the next cycle and the
other a cycle later, so ``qh_regs`` counts both.

Statistics beats
----------------

The record is assembled from copies that each owner takes of its own state, so
nothing that changes while the record is written reaches it.

============================ ============ =====================================
copy                         owner        taken in
============================ ============ =====================================
event counters               ``qh_regs``  the capture cycle
slot results and eigenvalues ``qh_regs``  the capture cycle
clip counters                ingest       the capture cycle
slot status and SPECTRUM     ``qh_sched`` the cycle after the capture cycle
============================ ============ =====================================

``qh_regs`` counts spectrum boundaries (``ingest_csr.boundary``, one cycle after
the port accepts the sos beat) against ``STATS_PERIOD`` and raises
``csr.stats_due`` at the boundary that makes a record due. The capture strobe is
that boundary when no statistics record is on the bus, so a skipped record may
refresh the copies but a record being written never sees them change. Each
copy is taken in the cycle in which a register read with its address handshake
in the boundary cycle samples the same state, which is why the status copy
trails the others by a cycle.

``qh_dma_stats`` presents a beat index on ``csr.stats_rd_beat`` and receives
the beat on ``csr.stats_rd_data`` two cycles later (``StatsReadLatency``).
``qh_regs`` decodes the index in the first cycle and reads the copies in the
second. The reader keeps three beats in flight or buffered, so the bus can
take a beat in every cycle. Reading starts in the cycle after the record
starts, which places the first read of the status copy after it has been
taken. The writer inserts the sequence number into the header and writes the
status beat itself.

The record is format 2 (``StatsFormat``) and 161 beats long (``StatsBeats``),
so its last burst is a single beat. Beats 0 to 157 are laid out as in format 1.
Beat 158 holds ``CNT_BLANKED`` and ``CNT_BLANK_RESEEDS``, beat 159 holds
``CNT_OUTCOME_BLANKED`` and a zero word, and beat 160 is the status beat. The
three blanking counters are copied with the other event counters in the capture
cycle, and ``qh_regs`` reads beats 158 and 159 as pairs 13 and 14 of that copy.
The covariance record is unchanged apart from its status beat, which carries the
window's blanked snapshot count (``close.info.blank_count``) in bits 30:16. The
count is 0 while blanking is disabled.

Eigenvalues
-----------

``qh_mgs`` converts lambda_k and sigma^2 at the end of a solve from its float
(value m * 2^(e - 17), mant bit 17 set) to binary32 in covariance units. The
sign is kept, the exponent is e + the close's block exponent + 127, and the 17
fraction bits of m fill the top of the 23-bit fraction. A column that was not
kept gives zero, and so does sigma^2 of a zero matrix, whose noise estimate is
skipped. ``qh_regs`` keeps the 26 meaningful bits of each of the five values
per slot and reads them as zero until the slot's first solve.

Checker
-------

``qh_dma_checker`` is bound by ``qh_dma_bind``. Beside the AXI rules of both
sides (addresses and ``wlast`` held until taken, bursts of at most 16 beats
inside a 4 KB page, ``wlast`` on the beat the burst length calls for, one read
burst at a time) it asserts:

* statistics bursts inside the 4 KB page at ``STATS_BASE``
* every due statistics record either started or reported skipped in the
  next cycle, which it always is when the write side is busy
* a statistics skip reported exactly when one is owed, for a due record that
  did not start or a statistics record that ended timed out
* a statistics record started only from idle, and no covariance hold or
  covariance event while it runs
* beat reads within the record and at most three beats in the reader
* the status beat of each record last in its burst and carrying the header's
  sequence number, with the window's blanked count in bits 30:16 and exactly
  one of the complete and truncated bits in a covariance record, and the
  complete bit alone in a statistics record
* FORMAT 2 in the header of every statistics record
* every close count at 0, or at 1 after a close in the same cycle that was not
  due, in the cycle after ``csr.export_period_written`` and in the cycle after
  the slot's enable bit rises
* ``csr.ring_busy`` high in the cycle after the ring has been enabled for two
  cycles, is not stopped and has its head and tail apart, in the cycle after a
  read address or an open read burst, and in every cycle in which
  ``wload.busy`` is high
* ``RING_HEAD`` and ``RING_TAIL`` below ``RING_SIZE`` once the ring has been
  enabled for two cycles

The formal harness ``dv/formal/qh_dma_export_formal.sv`` leaves the
statistics due strobe and beat data free beside the covariance inputs, so the
``axi`` task proves the write channel rules over both record kinds. The
``progress`` task proves that a record of either kind ends within a bound on a
bus whose waits are bounded, and that its end is reported. The period strobe
and the enable bits are free as well, and the ``axi`` task also proves the
close count restart above and that the covariance status beat carries the
blanked count taken with the record's close.
