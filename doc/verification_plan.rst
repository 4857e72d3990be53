Quahog-RFI verification plan
============================

The block is tested at its top level by a C++ testbench around the Verilated
``qh_top``. Every port is driven or answered by a testbench component, and every
output spectrum is compared with a transaction-level reference model written
from the specification. Tests run from a random initial state
(``--x-assign unique --x-initial unique`` at build, ``+verilator+rand+reset+2``
at run) with assertions on. Each test prints ``TEST PASSED name`` or
``TEST FAILED name: reason`` and exits nonzero on failure, and a cycle watchdog
fails a test that hangs. A stated target that a test measures is printed as a
``MEASURED`` line with its target, and a missed target fails the test.

The binary takes ``--test NAME --seed N``, and ``--list`` prints the registered
tests. ``--list-cycles`` prints each one with its watchdog cycles, by which
``scripts/run_tests`` starts the longest runs first. A list with no runs, or a
binary that cannot list its tests, fails the run. ``dv/tb/tests.list``
holds the tests and seeds that ``make test`` runs.

Testbench
---------

================= =================================================================
component         behaviour and checks
================= =================================================================
stream source     queues beats or whole spectra, one beat a cycle, two in three
                  cycles regularly or at random, or at a chosen random duty. Checks
                  that ``s_axis_tready`` is high in every cycle out of reset. Every
                  accepted beat is passed to the model.
stream sink       ready always, random per cycle at a duty, low bursts of up to N
                  cycles at an exact duty, or held low. Checks that an offered beat
                  stays unchanged until taken, the drop flag only on a first beat,
                  the error flag only with TLAST, and no spectrum longer than 1024
                  beats.
AXI4-Lite master  one read and one write outstanding, address and data together or
                  in either order with a skew, random ``bready`` and ``rready``.
                  Checks every response code and flags a response without a
                  request. A blocking read returns its own answer when a bench
                  monitor starts a read in the cycle that it ends.
AXI4 memory       sparse byte memory on ``m_axi``. Random stalls on every channel, a
                  mode that holds ``awready`` or ``arready`` low for N cycles, and
                  error responses on chosen read addresses or write bursts. Checks
                  that addresses and write data are held until accepted, bursts of at
                  most 16 beats of 8 bytes that never cross 4 KB, INCR bursts, WLAST
                  on exactly the last beat, write strobes all on or all off in a
                  beat, ID 0 on reads and ID 1 on writes.
irq monitor       level and rising edges of ``irq``.
reset             holds ``rst_n`` low with all inputs idle, checks that every valid
                  and ready output is low from the second reset cycle on, and records
                  the readies of the first cycle after reset. A test can drive the
                  inputs itself in reset and see the outputs of every reset cycle.
weight ring       writes weight sets and descriptors in host memory, advances
                  ``RING_TAIL``, and follows ``RING_HEAD``. A tail moved to any
                  entry queues the entries in between with what host memory
                  holds in them at the time.
================= =================================================================

The harness API (``dv/tb/harness.h``) gives a test ``step``, ``reset``, blocking
and non-blocking register access, host memory access with error and stall
injection, source and sink control, and the model. A test is registered from
any linked source file with ``QH_TEST(name, watchdog_cycles)``.

Reference model
---------------

The model (``dv/model/qh_model.h``) takes the accepted input beats in order and
keeps the framing state, the framing error counts by kind, the per-input clip
counts, the spectra as ingest saw them (completed channels and whether the
spectrum was aborted), the channel-to-slot table with its shadow, pending commit
and slot generations, and the history of weight sets of every channel. Beams are
computed as y_b = sum of conj(w_bi) x_i with the shift, round-half-up and
saturation rule of the interface document, and packed four beats to a channel.
Weight sets and descriptors are converted to and from their host memory
formats.

Output check
------------

Every delivered spectrum is matched against the next spectrum ingest accepted.

* A spectrum without the drop flag must be the next one. A spectrum with the flag
  must be a later one, and every spectrum passed over is counted as dropped.
* Copies of one spectrum can give a flagged spectrum several matches. Each match
  is followed through the spectra delivered after the flagged one, flagged ones
  included, as the set of expected spectra that the latest delivery can be. A
  match that a later delivery does not fit is left out. The flagged spectrum is
  settled when one match is left, or when the matches left can reach the same
  expected spectra, because later deliveries cannot then tell them apart. The
  latest of them is taken, which counts the copies passed over as dropped
  before the delivered one. If a delivery fits none of the matches, the
  earliest is taken and that delivery fails.
* A flagged spectrum still undecided is settled once the input is idle, the
  output FIFO is empty and 256 cycles have passed since the last input beat, at
  the end of a drain and before the drop counter is compared with the check's
  count. It is also settled at a reset. The match that reaches the latest
  expected spectrum is taken, which after a drain is the one that leaves no
  accepted spectrum undelivered. A test that ends with a flagged spectrum
  still undecided fails, because the deliveries behind it were not checked.
* A whole spectrum has 1024 beats, TLAST on the last and no error flag. An aborted
  spectrum has four beats for each channel it completed, and TLAST and the error
  flag on its last beat. An aborted spectrum that completed no channel leaves
  nothing.
* Every channel is bit-exact against one weight set of its history. Around a
  load either the old or the new set is accepted, but never a mix within a
  channel and spectrum, never an older set after a newer one, never a set before
  its load was issued, and never the old set in a spectrum that starts after
  ``RING_HEAD`` passed the load (unless the channel is mapped, because the
  projector may hold its lock). Which set each channel used is recorded.
* A channel not loaded since reset outputs zero.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - test
     - checks
     - measured target
   * - model_arithmetic
     - the model on hand-worked values: conjugation, rounding, saturation, beat packing, host formats, sample lanes
     - arithmetic cases, 1
   * - beam_random
     - all 256 channels loaded with random weights and shifts, a quarter full scale with small shifts to saturate, random spectra at 2/3 random duty, bit-exact beams, clip and framing counters, weight groups counted, quiescent and shift table read windows
     - spectra checked, 24
   * - beam_unloaded_zero
     - five channels loaded, every other channel zero under full-scale input at one beat a cycle
     - unloaded channels at zero, 251
   * - beam_full_scale_corners
     - every weight of a beam at one of eight corners of the 12+12 range and every sample of a channel at one of four corners of the 8+8 range, so that channel sums reach +-2^24, each corner pair met at all 16 shifts, then four spectra of random corner samples: the corner spectra against y = 32 conj(w) x scaled by a floor-division form of the rounding rule (saturation high and low, and 2^24 at shift 9 saturating to 32767), all spectra bit-exact against the model, every sample counted as clipped
     - spectra checked, 12
   * - framing_errors
     - beats before the first sos ignored, early sos mid channel, missing sos, skipped channel, channel change inside a channel, sos with a nonzero channel mid spectrum and at a start, an early sos before any channel completes, each counter by kind, TLAST and error on aborted spectra, FRAME_ERROR status
     - aborted spectra delivered, 4
   * - framing_random
     - 100 random spectra at 2/3 random duty, most damaged by a cut, a lost or repeated beat, a wrong channel, a stray sos or a missing sos, stray beats between them, ready low in bursts of up to 3,000 cycles at 75% so that aborted and whole spectra are dropped and flagged
     - aborted spectra checked, above 0
   * - framing_early_sos_boundary
     - early sos exactly after channels 1, 2, 37, 128 and 255 at one beat a cycle, and two aborts in a row
     - aborted spectra delivered, 7
   * - rate_random_ready
     - 1,000 spectra at the nominal rate, ready 80% random per cycle
     - drops, 0
   * - rate_ready_bursts
     - 1,000 spectra at the nominal rate, ready low in bursts of 1 to 700 cycles at 80% duty, each low burst followed by a high run four times as long
     - drops, 0
   * - drop_long_stall
     - output held low for 12 spectra: whole spectra dropped, the next flagged, counter and DROP interrupt, input and a weight load unaffected
     - drops, as replayed from the admission rule over beamformer latencies of 4 to 40 cycles
   * - drop_held_beat_fill
     - back-to-back spectra at one beat a cycle with ready low after k beats of the first and for all of the second: k = 512 and 513 admit with the FIFO exactly full, k = 511 and 0 drop, TLAST never lost
     - admission limit, 512 beats taken
   * - drop_fill_gap
     - the same with k = 510 back to back, which drops, and with a 32-cycle gap between the spectra so that the hold is empty at the second's first beat: k = 513 and 512 admit, k = 511 drops
     - drops as given by the admission rule
   * - drop_identical_spectra
     - copies of one spectrum dropped while ready is held low with an earlier spectrum in the FIFO, and more copies delivered once it has left, each run ended by a new spectrum: two dropped and one delivered, one and two, three and three. The spectra passed over by the drop flags must be exactly the dropped copies, with the drop counter read after each run. A check that takes the first matching copy fails the first run with a missing drop flag
     - dropped copies, 6
   * - drop_identical_last
     - copies of one spectrum dropped while ready is held low with an earlier spectrum in the FIFO, and one more copy delivered with the drop flag as the last spectrum: two and three dropped, each followed by a drain, and two dropped followed by the counter check without a drain. The spectra passed over must be exactly the dropped copies. A check that waits for a later delivery fails the first drain with the copies outstanding
     - dropped copies, 7
   * - drop_identical_reflag
     - copies dropped as in drop_identical_spectra, then one copy held in the FIFO while the spectrum behind it is dropped, and a last spectrum delivered with the drop flag after the held copy: two and three copies with a new last spectrum, and two copies with another copy as the dropped and the last spectrum. The spectra passed over must be exactly the dropped ones. A check that takes the earliest copy at the later drop flag fails the first run
     - dropped spectra, 10
   * - drop_flag_across_aborts
     - four runs in which ready is held low over two whole spectra at one beat a cycle, so that the second is dropped and its flag is owed, followed by an abort: an sos and one more beat ended by an early sos, an sos and one more beat ended by a channel error, three channels ended by an early sos and delivered, and three channels dropped behind the whole spectra. The two aborts that completed no channel must leave nothing and pass the flag to the whole spectrum behind them, the delivered abort must carry the drop flag on its first beat and the error flag with TLAST on its last, and the dropped abort must leave the flag to the next delivery. Exactly four drop flags and one error flag appear on ``m_axis``, and the drop, abort and framing counters match the output check
     - dropped spectra, 5
   * - weight_load_traffic
     - loads of random channels, half on four hot channels, under traffic at 2/3 random duty with 90% ready and 30% stalls on every AXI4 channel, ring and weight sets above 4 GB, per channel atomic weights and shift, each channel ending on its newest set, weight groups counted
     - loads landing under traffic, 100
   * - weight_load_peak
     - loads of random channels and shift table reads at one beat a cycle, 40 spectra back to back, per channel atomic weights and shift
     - loads landing at peak input, 20
   * - ring_large_wrap
     - a ring of 300 entries filled to 299 queued entries twice under traffic at 2/3 random duty, so that head and tail wrap twice and pass 64 and 256: every set lands in order with the output bit-exact on each, ``RING_HEAD`` on the tail, BUSY low, one weight group counted a load, and the quiescent and shift windows read the last set of 64 random words
     - loads landed, 598
   * - weight_ignored_bits
     - six weight sets whose words carry random bits in 15:12 and 31:28 and whose shift word has a random upper half, loaded through the ring: quiescent and shift window words as the 12-bit fields and the low shift word give them, beams bit-exact on the clean sets
     - spectra checked, 4
   * - weight_reload_nulled
     - a nulled channel reloaded with weights four times larger and shifts two larger runs on its projected bank and bank shift until the next commit, and its first commit meets whole-spectrum drops with every spectrum on one bank per channel. Up to spectrum 1,000 only the first and the last spectrum of each 32-spectrum period are whole and the others end after channel 0, and ready is held low from the close until the commit applies, so the run takes about 200,000 cycles instead of 1.15 million and the commit meets a refused spectrum in every seed. It makes the same checks and reaches ``c_drop_commit_pending`` as before
     - spectra on the bank after the reload, 25
   * - slot_table_boundary
     - a commit in mid spectrum leaves the active table, generation and PENDING unchanged until the next sos, which applies it once, and a move of one channel and a new channel remap both slots at one boundary
     - commit boundaries, 1
   * - slot_duplicate_reject
     - a second channel on a slot is rejected and flagged without changing the shadow, the flag holds until cleared, a same-channel rewrite and a freed slot pass
     - rejects, 1
   * - slot_unmap_ignores_slot
     - ``TABLE_WRITE`` with MAP clear naming a slot that another channel holds, and naming slot 31 for a channel never mapped: both answered OKAY without ``TABLE_STATUS.REJECT``, the other channel kept on its slot, and the freed slot taken by a new channel. Channel 0 on slot 0 and channel 255 on slot 31 in the shadow, and after a commit in the active table and in ``SLOT_STATUS`` (MAPPED and CHANNEL), with the unmapped slots clear
     -
   * - reset_mid_traffic
     - reset during spectra, weight loads and register reads with stalls on every port, every valid and ready low in reset, a beat and register read and write in the first cycle after reset accepted, weights unloaded, counters clear, ring off, then normal operation
     -
   * - ring_read_error
     - a read error on a descriptor and one on weight data: the ring stops, RING_STATUS.ERROR, RING_ERROR interrupt and counter, RING_HEAD held, the channel keeps its old weights, a re-enable clears the error and runs again
     - ring errors, 2
   * - ring_busy_covers_load
     - six loads queued at once under traffic at 2/3 random duty, polled by reads of RING_STATUS, RING_HEAD, STATUS and RING_HEAD back to back: BUSY and STATUS.RING_BUSY never low while RING_HEAD differs from RING_TAIL, and once both read low with the two equal, every set reads back from the quiescent and shift windows and every later spectrum of its channel runs on it. Then the stream stops after beat 1 of a channel and two loads are queued, that channel last: RING_HEAD reaches RING_TAIL, both bits stay high over 4,000 cycles of polls while the group waits in the weight store, and they fall once the stream resumes, with the set in the store
     - polls with BUSY high, 6 or more
   * - ring_busy_error
     - a read error in the middle of a weight set: ERROR set, BUSY and STATUS.RING_BUSY low within 4,000 cycles and over 5,000 cycles of polls after, RING_HEAD held past the set before it, which is in the store, and the failed channel on its old set. After a re-enable the stream stops after beat 2 of a channel, its load passes RING_HEAD and an entry whose descriptor read fails is queued behind it: both bits stay high over 4,000 cycles of polls while the group waits, whether or not the ring has stopped yet, and fall once the stream resumes and the ring has stopped, with RING_HEAD on the failed entry and the set in the store
     - ring errors, 2
   * - ring_error_each_beat
     - an error response on one beat of a descriptor (either word) or of a weight set (the first beat, a random middle beat and the shift word), each as SLVERR and as DECERR, with a good set of the channel loaded first and a second entry queued behind the failing one: RING_STATUS.ERROR set and BUSY low, RING_HEAD on the failing entry, RING_ERROR set and WRITE_ERROR clear, the interrupt, CNT_RING_ERRORS up by one and CNT_WEIGHT_GROUPS unchanged, the channel on its good set and the channel behind unchanged in the quiescent and shift windows. A clean load lands afterwards, and no write burst appears on ``m_axi``
     - error cases, 10
   * - ring_descriptor_ignored_bits
     - a ring of three entries above 4 GB kept full (two entries queued) through 24 loads, so that head and tail wrap eight times. Every descriptor has random bits in address bits 2:0 and 63:40 and in bits 63:8 of its channel word, the sets lie 8-byte aligned near the top of the 40-bit space, and ``RING_HEAD`` is written while entries are queued, which must answer SLVERR. Every read must fall on a ring entry or a set, ``RING_HEAD`` never passes ``RING_TAIL``, every set reads back and the output is bit-exact. Then the ring is disabled a few cycles after the first read of a set, with one more entry queued: that set lands, ``RING_HEAD`` passes it alone, and the set behind it is never read
     - loads landed, 24
   * - ring_export_errors_apart
     - slots 0 and 1 mapped, slots 0 to 2 exported, stalls on every ``m_axi`` channel. A weight read answered with an error (SLVERR or DECERR by seed) while slot 0's record is on the bus, then four loads while slot 1's record is on the bus with an error on its fourth burst after the header. Each error sets only its own status bit and counter, the ring keeps loading through the write error, and both records are exact. Slot 2's header address is then held past an ``AW_TIMEOUT`` of 64 and its masked burst answered with an error, which must be counted in ``CNT_WRITE_ERRORS`` and raise ``WRITE_ERROR`` while the export is counted as skipped
     -
   * - ring_settings_edges
     - the ring rules of the interface document, section Descriptor ring and export, with input at 2/3 random duty. A ``RING_SIZE`` of 0 and of 1 is accepted while the ring is disabled and its enable refused, and so is a ``RING_TAIL`` of 8, 9 and 0xFFFF in a ring of 8. While enabled, a tail of the size or more and every write of the base and the size are refused and read back unchanged, and a second enable is accepted. Two queues are frozen by a held read address, from entry 0 to 4 and from 7 to 3 across the end of the ring: a tail on each queued entry is refused, the same tail and an advance to seven queued entries are accepted, and a tail on the head of the full ring is refused. The ring disabled while a set is read keeps BUSY high and refuses an enable until the set has landed past ``RING_HEAD``. A ring of 4 at another base, written while disabled, refuses its enable with the tail at 4 and then loads from its own entries. EXOKAY on a descriptor word and on a middle beat of weight data stops the ring as SLVERR does, with ``RING_HEAD`` on the entry and the channel on its last set, and EXOKAY on a statistics record burst counts one write error and raises ``WRITE_ERROR`` alone. Every read falls on the ring in force or on a set, every set queued lands, and the output is bit-exact
     - loads landed, 19
   * - ring_4gb_line
     - a ring of 8 whose entries 4 to 7 lie above a 4 GB line (``RING_BASE_LO`` written with random bits 3:0 set, which must read back clear and move no read), harness sets on another line with ring entry 1 across it, and sets placed by hand at address 0, ending at the top of the 40-bit space, one beat below a 4 GB line, ending on one, with only the shift word above one, one beat below a 4 KB line and on a 4 KB line. Three rounds of 15 loads under input at 2/3 random duty, so head and tail wrap five times. Every read must fall on the ring or on a set, the bursts must start on the lines the sets cross, ``ARLOCK`` must stay low, every set must land (``RING_STATUS`` clear, ``CNT_WEIGHT_GROUPS`` 45, no ring error) and read back from the windows, and the output is bit-exact
     - loads landed, 45
   * - ring_tail_behind_head
     - a ring of 8 under input at 2/3 random duty takes seven loads and then three that wrap and give three of the channels newer sets, so that ``RING_HEAD`` and ``RING_TAIL`` stand at 2. ``RING_TAIL`` written back to 7 must be answered OKAY and taken as an advance, so entries 2 to 6 are read again in order with their first descriptors and the three channels go back to their first sets. Then two new entries are queued with their descriptor read held by ``arready``, a tail on one of them is refused, and ``RING_TAIL`` moved from 1 to 5 must add entries 1 to 4 behind them with their present contents. Each time the descriptors read must be exactly the entries queued, with one set read each, ``RING_HEAD`` must end on the tail, ``CNT_WEIGHT_GROUPS`` must count every load and ``CNT_RING_ERRORS``, the error bits of ``IRQ_STATUS``, ``RING_STATUS`` and ``irq`` (with both error bits enabled) must stay clear. The quiescent and shift windows must read the set of the last entry read for every channel, and the output is bit-exact
     - loads landed, 21
   * - ring_resize_while_finishing
     - the set read of entry 5 of a ring of 8 is held after its first burst, the ring is disabled, and ``RING_SIZE`` 4 and a new ``RING_BASE`` are written while the entry is finished. Those writes must be answered OKAY, BUSY must read high and an enable must be refused. Once BUSY falls the entry's set must be in the windows and counted, ``RING_HEAD`` must read 6 and keep it for 2,000 cycles, the new base and size must read back, and no other descriptor or set may be read, the entry queued behind included. After ``RING_TAIL`` 0 and an enable, ``RING_HEAD`` reads 0 and six loads run through the ring of 4 at the new base, wrapping once, with every read on its entries and every set in the windows. The output is bit-exact
     -
   * - ring_resize_last_entry
     - the same with entry 3, the last of a ring of 4, while ``RING_SIZE`` 16 and another base are written. The interface document says that a size written while the ring is disabled is used from the next enable, so ``RING_HEAD`` must wrap to 0 by the ring of 4. After the enable, five loads run through the ring of 16
     -
   * - ring_tail_meets_head_move
     - a ``RING_TAIL`` write that meets a move of ``RING_HEAD``. With the input idle, a ring of 4 whose entries have all been passed holds one queued entry, entry 0, so ``RING_TAIL`` 0 names a queued entry until ``RING_HEAD`` moves to 1. Runs forked from one point find the first ``RING_HEAD`` read handshake that returns 1 by a binary search, confirmed by seven reads around it, and place writes of ``RING_TAIL`` 0, with AW and W in one cycle and the response four cycles later, to be carried out from three cycles before that handshake to four after. Because the interface document gives no sampling cycle for that read, the test requires only that every write carried out up to the handshake cycle is refused and that the outcomes switch once from refused to accepted. The run itself then makes the first accepted write, which must read entries 1 to 3 again and land their sets
     -
   * - ring_error_while_finishing
     - the set read of entry 3 of a ring of 8 is held after its first burst, the ring is disabled, and a later beat of that set answers SLVERR. Once BUSY falls, ``RING_STATUS`` must read ERROR alone, ``RING_HEAD`` must stay on 3, ``IRQ_STATUS.RING_ERROR`` and ``irq`` must be set, ``CNT_RING_ERRORS`` must read 1 and ``CNT_WEIGHT_GROUPS`` must not count the set, the channel must keep its earlier set, and neither the entry behind nor anything else may be read. An enable after ``RING_TAIL`` 0 must clear ERROR and leave ``IRQ_STATUS.RING_ERROR`` set until it is cleared, and two loads must then land. Finally the ring is disabled while the first descriptor address it issues is held by ``arready``. The interface document gives no outcome for that case, so the test requires only that the entry either lands whole with ``RING_HEAD`` past it or leaves no trace, and logs which (it lands with seeds 1 and 2)
     -

The five tests from ring_error_each_beat on are in ``dv/tb/tests_axi_edges.cpp``,
and the five from ring_tail_behind_head on in ``dv/tb/tests_ring_meet.cpp``.

Assumptions
-----------

Where the specification is silent, the testbench assumes the following.

* A clip counter counts every sample of a well-framed beat that has a part equal
  to -128 or 127, whether or not the spectrum is later aborted. Beats that ingest
  discards are not counted.
* While beats are discarded after a framing error, no further error is counted
  until the next sos with channel 0.
* ``CNT_SPECTRA_ABORTED`` counts aborted spectra that were delivered, and may also
  count those that completed no channel and those that were dropped.
* An aborted spectrum that completed no channel is not counted as dropped. The
  drop flag on the next spectrum is accepted with or without it.
* A beat with neither sos nor the expected channel where a spectrum should start
  is one error, of either kind.
* The last beat of a spectrum is delivered even if no further input follows.

Covariance, export and solver
-----------------------------

Covariance model
~~~~~~~~~~~~~~~~

The covariance model (``dv/model/qh_model_cov.h``) works at spectrum
granularity and is bit-exact. It keeps the spectrum counter and its restarts,
the pending start and close marks of every slot, the tags of the capture half
and of a finished half waiting for the ACM, and per slot the generation, the
window's generation, a count of remaps that never wraps and its value at the
window's start, the exact 64-bit sums R_ij = sum of x_i conj(x_j) over the
528 upper-triangle entries in the specification's order, the snapshot and
clipped-snapshot counts, the OR of entry magnitudes and the consecutive-failure
count. Each close yields its outcome (unmapped, short, clipped, overrun or
solved), the list of spectra it summed and its export record, built beat for
beat in the host memory format.

The model raises a slot's failure count at every short, clipped and overrun
close, holds it at 15 and clears it at a remap or an applied commit. A solved
close leaves it unchanged. The commit request is not visible at the ports.
A test that compares the count after a solve therefore stops the input, waits
until the projector has written the shift word of the idle bank, which comes
just before the request, and reports the request to the model. The model
decides the commit at the next boundary, after any remap there, and applies it
only when the slot's remap count still equals that of the solved window. The
close is short on the same count, so a slot remapped a multiple of 256 times,
whose 8-bit generation has come back, is never taken as unchanged.

The model can also follow the solver itself. With tracking on, a solved close
makes the solver busy until the boundary that applies or discards its commit.
Every close carried out in between is an overrun unless an earlier rule
decides it, and this includes a later close of the same hand-over pass. The
model keeps each slot's last outcome, ``USE_PROJECTED``, ``ACTIVE_BANK`` and
the ``STALE_SLOTS`` bits as well, and at a boundary it applies a remap, then
the commit, then a stale revert. It has no solver arithmetic, so the test says
whether a commit writes a projected bank. The covariance tests load no
channel, and every commit there returns its slot to quiescent weights. Tests
without tracking set the solver's busy state themselves.

The boundary of a commit is not predicted. With tracking on, the bench reads
``CNT_COMMITS_APPLIED`` and ``CNT_COMMITS_DISCARDED`` once per spectrum, 48
cycles after each boundary, and reports the commit to the model before that
boundary. A commit seen while the model has no solve in flight, two commits at
one boundary, or a commit that the model decides the other way fails the test.
The spectra of such a run must therefore last at least about 64 cycles.

The bench (``dv/tb/cov_bench.h``) feeds the model from the accepted beats in
stream order, together with every register write that affects the schedule or
the table, and rejects a write that lands within eight cycles of a boundary
because its order against the boundary is not defined. Whether a boundary found
no free half is not visible from the ports, so where ACM overruns can occur the
bench reads ``CNT_ACM_OVERRUN`` once per spectrum, 16 cycles after each
boundary, and hands the model each spectrum's fate (captured, aborted or lost
to an overrun). A poll that cannot be tied to one boundary fails the test.

Every export record is assembled from the write bursts as they land, with the
strobes of each beat. A record is matched to the model's latest close of its
slot carried out at or before the spectrum in which its header address was
accepted, and its header, all 528 entries and its status must equal the
model's. The sequence number is only checked to be the same in header and
status. In a truncated record only the beats written with strobes on are
compared. At the end the export counters must equal the complete, truncated
and missing records, and the outcome, ACM overrun and stale counters must equal
the model's.

The model has its own self-test (``dv/model/qh_model_cov_test.cpp``), built
with g++ alone. It checks the stagger for N_int of 1024 and 1056, random aborts
and overruns, aborts and overruns on a slot's start and close spectra, every
other spectrum lost, remaps, unmapped slots, the clip and stale rules, the
failure count through a solve, an overrun during it, a remap, a discarded and
an applied commit and saturation, and an N_int restart, each window against a
direct sum over the spectra it captured. With the solver tracked, it checks
overruns during a solve, the clipped and short rules ahead of the overrun
rule, a commit that frees the solver and one discarded by a remap, a slot's
own commit clearing its count, and two closes of one half, of which the
first is solved and the second is an overrun. A slot moved at 256 boundaries
while its close waits behind ACM overruns must close short, and one moved at
256 boundaries during its solve must have its commit discarded, both with the
generation back at its old value. A slot remapped 0, 255, 256 and 257 times
during its solve, ending on its own channel, may have its commit applied
only without a remap. The windows the restart drops must add
no outcome and no failure count, and the restart must clear a start mark that
no half carried, because its spectrum and the first spectra after the restart
were aborted. Given the repository root and a folder, it also compares one
window with the sums numpy computes from the generator's own file.

Scenarios and reference projector
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/scenarios/qh_scenarios.py`` draws every input from a fixed seed (the
scenario's seed times 1000 plus the test seed) and writes int8 sample files, a
probe file, the quiescent weight set in host memory format and a JSON
description into ``build/scenarios`` (``QH_SCENARIO_DIR`` overrides it). The
tests run it themselves, so nothing is generated ahead of ``make test``.

The array is a 4 by 8 grid at half-wavelength spacing. The eight beams point at
u = -0.3, -0.1, 0.1, 0.3 and v = -0.2, 0.2, with conventional weights of
magnitude 2047 (full scale) or 128 (small). Interferers are constant-modulus
with a random phase in every spectrum. The noise power per element, quantization
included, is set so that the interferers and five noise standard deviations fit
in 120, which fixes the INR per element exactly.

=========== ===========================================================================
scenario    content
=========== ===========================================================================
cov         uniform samples in -100 to 100, 2% of snapshots with one part at -128 or
            127, 1% all zero, one column per channel
inr10/25/40 one interferer at (0.02, 0.58), 10, 25 or 40 dB INR per element
onset       one interferer at 30 dB that switches on halfway through the window
near_pair   30 dB at (0.02, 0.58) and 24 dB at (0.04, 0.595)
four        the near pair, 20 dB at (-0.45, 0.62) and 35 dB at (0.72, 0.31)
four_wide   40 dB at (0.5, -0.06), 30 dB at (-0.5, -0.06), 20 dB at (0.74, -0.02)
            and 10 dB at (-0.74, -0.02)
dead        one interferer at 30 dB with inputs 5, 17 and 30 at zero
zero        every sample zero
zero_then   one all-zero window, then the 30 dB interferer
=========== ===========================================================================

Tests that need a source the generator does not offer, or several lanes on one
stream, build their stimulus in C++ (``dv/tb/scene_bench.h``) on the same
array, looks, quiescent weights, noise budget and quantization. A lane is one
channel on one slot. Its sources are constant-modulus or complex Gaussian
(noise-like), each on a range of spectra, and it can carry DME pulse pairs
(section Pulse blanking). The lane writes the JSON description, the weight set
and the probe file of its channel, so the reference projector below evaluates
it like a generated scenario.

The interferer at (0.02, 0.58) sits in the near sidelobes (mean -16 dB over
the beams). With N snapshots an ideal projector leaves about 1/(N INR M SL) of
the quiescent interferer power, so at 10 dB INR and 4,096 snapshots an
interferer in a -30 dB sidelobe cannot be suppressed by 40 dB even in double
precision.

``dv/ref/qh_projector.py evaluate`` builds R from the window's exact sums,
takes Q from ``numpy.linalg.eigh`` with the solver's rank rule (sigma^2 =
(trace - sum of the top d eigenvalues)/(32 - d), rank = eigenvalues above 0 and
above alpha sigma^2), and projects the quiescent weights. The committed weights
are the projected bank read back over the memory window, scaled by its bank
shifts. It prints per beam the look-direction gain of the solver and of the
reference, and for every interferer its power in the beam with the committed
weights over its power with the quiescent weights, beside the same ratio for
the reference. ||Q^H w'|| is computed from the same read-back weights against
||w|| scaled by the channel shift, with Q from the reference subspace.

The effective weights of each beam are also fitted to the delivered probe
outputs by least squares. The fit must be one linear map without saturation
(largest residual 2 LSB) and must agree with the read-back weights to 10^-3 of
their largest part. It is not used for the ratios, because near -40 dB its own
error is close to the residual being measured.

The rank in ``SLOT_RESULT`` must equal the reference rank under the same alpha
and d. This is held on every window the evaluation sees, short ones included,
because both apply one rule to one covariance. On a 4,096-spectrum window the
evaluation also holds the targets below and prints each as a ``MEASURED`` line
that starts with the test name.

================================= ============================================== ==============
line                              value                                          held
================================= ============================================== ==============
``<test>.suppression_db``         the largest ratio over every beam and          -40 dB or less
                                  interferer, with its beam, interferer and the
                                  reference's ratio, requantized ratio and
                                  rounding floor in the same cell
``<test>.look_gain_vs_eigh_db``   the largest difference in look-direction gain  0.5 dB or less
                                  between committed weights and reference, with
                                  its beam
``<test>.qhw_over_w_log2``        log2 of ||Q^H w'|| / ||w|| in the worst beam   below -10
``<test>.rank``                   the rank in ``SLOT_RESULT``, against the       equal
                                  reference rank
================================= ============================================== ==============

Every cell that misses -40 dB is printed with the reference's ratio, with
the ratio of the reference's w' requantized by the projector's 12-bit rule,
with the probe-fitted ratio and with the expected rounding floor of the beam.
A cell where the design is more than 3 dB worse than the reference is marked.
The requantized figure shows how much of such a gap the 12+12-bit weight
format leaves on its own. It is one rounding draw and can land in a lucky
cancellation, so the floor gives the mean rounding power
``(sum over i of |a_i|^2 / 6) * 2^(-2 s')`` against the quiescent
``|w^H a|^2``, where s' is the beam's bank shift under the 12-bit rule. On
1,024-spectrum windows the suppression is printed and not held, except in the
design review cases, which hold -40 dB on the output summed over the eight
beams.

``qh_ref_selftest.py`` runs the evaluation on an emulated 12-bit projector,
which must pass, and on one with a damaged subspace, which must fail. The
suppression target is held only in its 40 dB case, because at 10 dB, with four
interferers and with the near pair some beams miss it even in double
precision.

Solver flow
~~~~~~~~~~~

A solver test loads the scenario's weights into channel 77 through the ring,
maps it to slot 0, exports slot 0 on every close and streams the window. From
the close on, output spectra are held. After the window, 60 more scenario
spectra and then 64 probe spectra of uniform samples follow. Both projected
banks and their shift words are read back, and exactly one must reproduce every
probe output bit for bit. That bank is then added to the channel's weight
history and the held spectra go through the output check, so every spectrum is
bit-exact on the quiescent or the projected weights, switching once. The first
spectrum whose output differs from the quiescent weights gives the distance from
the boundary that ends the window to the first spectrum on new weights.

Some tests place an action against the commit, and take its timing from a
first run of the same stimulus. That run is not simulated again from reset.
The test process is forked, with Verilator's process-level clone calls
(``prepareClone`` and ``atClone``), at a boundary ahead of every action of the
second run. The child runs on alone until it has the timing, writes its own
coverage file and hands the timing back, and the parent then goes on as the
second run, so the window is simulated once.

Tests
~~~~~

Tests listed as long are in ``dv/tb/tests_long.list`` because each simulates 3
to 6 million cycles, and ``cov_full_scale_16384`` about 16.8 million. The
others take about 0.11 to 3.2 million. A long test that misses a target is
marked ``known-failure`` in its list.

Where a test needs a window only to reach a close, it cuts the spectra it
does not need after channel 0 (or later, where a register poll needs the
time) by an early sos. The first and the last spectrum of each period are
kept whole, so that every window starts and closes in its own spectrum, and
so are the spectra over which a solve must finish before the next close. A
spectrum cut after channel 0 takes four cycles instead of 1,024 and is not
captured. The smaller sums of such a window leave one branch of ``qh_bfp``
unreached in solver_rank_threshold, solver_remap_warm_start and
solver_projection_saturation, and cov_exact_peak, solver_drops_pending,
solver_full_weights and solver_abort_sos_pending reach it.

Every test that cuts spectra was run alone on the coverage build
(``make build/cover/top/obj/Vqh_top``) before and after the cut, and it still
makes all of its checks. Where a cut run no longer reaches a cover point or a
line of its uncut run, another test of the list reaches it. Most such lines
are entries of the reciprocal square root seed table, which a run reaches or
not with its own data. The exceptions are cov_export_read_in_pass, which
was written with its spectra cut and has not been run uncut, and
solver_overrun_stale_revert, solver_overrun_remap_store,
window_wait_whole_spectra and the four solver_remap_wrap tests, which were
written with their spectra cut and have run neither uncut nor on the coverage
build.

.. list-table::
   :header-rows: 1
   :widths: 30 60 10

   * - test
     - checks
     - list
   * - cov_stagger_1024
     - 32 slots at the nominal rate, N_int 1024: records in slot order, each in the spectrum after its window, all complete and exact, 32 closes solved, no ACM overrun, all counters. Once the 32 solves have finished, one statistics record is taken, and each slot's lambdas and sigma^2 are held against eigh of its window's exact sums (section Statistics records and active bank), which checks the triangle the solver read against the model. Spectra 1 to 991 are cut, so every slot accumulates in every spectrum from 992 on. The stream ends 30 spectra after slot 31's close, before slot 0 closes again, which leaves slot 31's solve and the record their time
     - short
   * - cov_stagger_1056
     - the same with N_int 1056 (P = 33), cut up to spectrum 1022
     - short
   * - cov_stagger_16384
     - N_int 16384 (P = 512), the largest window, at one beat a cycle, four slots mapped and all 32 exported. Every spectrum is cut after channel 0 by an early sos except those whose number is 0 or 511 modulo 512, so the 32,258 spectra of the schedule take about 270,000 cycles: records in slot order, each in the spectrum after its window, all complete and exact, 64 snapshots in each mapped window and none in the others, outcome and export counters, no ACM overrun, framing counters and every aborted spectrum on the output. The earlier cut after channel 3 made the same checks in about 650,000 cycles. Its commit requests fell in cut spectra and met ``c_abort_sos_commit_pending``, and they now fall in whole spectra, so that point is left to solver_abort_sos_pending
     - short
   * - cov_full_scale_16384
     - N_int 16384 with every input of slot 0's channel held at a full-scale corner for the whole window, so that R = 16384 x x^H reaches -534,773,760 and +536,870,912 and every snapshot is clipped: the record exact, the model's window equal to the direct sum, SLOT_RESULT rank 1 with kept mask 1, projected bank 1 within one step of ``w - x (x^H w) / |x|^2`` requantized, ``||Q^H w'|| / ||w||`` with ``Q = x / |x|`` measured from the read-back bank against 2^-10, and the output on that bank from the commit. About 16.8 million cycles
     - long
   * - cov_exact_peak
     - four slots at one beat a cycle, four exact records
     - short
   * - cov_output_stalled
     - four slots at one beat a cycle with output ready held low over spectra 40 to 699 and again from 1000 to five spectra before the end, across the four closes, and low in bursts at 80% between: whole spectra dropped and flagged, at least 600 of them, the drop counter and interrupt, while four records are exact and on the stagger, every window takes 1,024 snapshots, four solves finish, no ACM overrun, clip and framing counters as modelled
     - short
   * - cov_lost_marks
     - 32 slots, an early sos on slot 3's start spectrum, ACM overruns on slot 3's close and slot 4's start (placed by one full-rate spectrum and each confirmed by the poll), a channel error on slot 4's close, records exact, and in each of the two windows at most its whole spectra less the three lost ones (1021 in an uncut window). Spectra 1 to 89 and 136 to 991 are cut after channel 7, because the overrun poll needs about 25 cycles of every spectrum
     - short
   * - cov_lost_marks_close
     - the losses of cov_lost_marks, run on until the next windows of slots 3 and 4 have closed. Each of those windows starts in the spectrum that carries the previous window's lost or aborted close, and each of the four windows of slots 3 and 4 must be solved and must take exactly the spectra of its schedule window that were neither cut, aborted nor lost to an overrun. The other 30 slots are unmapped in spectrum 1160, after the first closes of slots 0 to 4, so that only the two later solves run and no close finds the solver busy. All 37 records are complete and exact, 7 closes are solved and 30 unmapped, and the outcome, ACM overrun and export counters are as modelled. Spectra 1161 to 2142 are cut after channel 7 as well, and from slot 3's second close on every spectrum is whole to give its solve its time. The uncut run makes the same checks, and the two branches of ``qh_mvu_norm`` that only it reaches are reached by cov_lost_marks. About 660,000 cycles
     - short
   * - cov_peak_overrun
     - 1024 spectra at one beat a cycle with 32 slots, every overrun tied to its boundary, records of slots 0 to 2 exact
     - short
   * - cov_export_stall
     - write data ready 3% of cycles over slot 0's close gives a truncated record, counted as done as well as truncated, awready held past AW_TIMEOUT over slot 1's gives a skipped export, slots 2 and 3 complete. Slot 1's record region receives exactly one burst, at its header address, with every strobe off and its response taken. Spectra 1 to 909 are cut. The read of a row in S2 (section Cover points) depends on the random write-ready pattern, and seed 1 reaches it with this length
     - short
   * - cov_export_busy
     - write data ready 0.1% of cycles from slot 0's close until four spectra after slot 1's: slot 0's record truncated, slot 1's export skipped while that record holds the write side and never started, slots 2 and 3 complete. Spectra 1 to 991 are cut
     - short
   * - cov_export_read_in_pass
     - Write data ready is held low from each of the four closes of slots 0 to 3, so the export has read row 0 when the ACM stops waiting 1,024 cycles after the close and takes the slot for its start snapshot. Ready returns 1,007 cycles after slot 0's header address and one cycle later for each later slot, and the export's read of row 1 then meets that row in S0, S1, S2 and S3 of the pass in turn (section Cover points). These offsets were found by moving the release one cycle at a time on the coverage build. Each record is truncated after row 0 and exact up to there, there is no ACM overrun, and the outcome and export counters are as modelled. Only the start and close spectra of the four windows and the spectra from the first close on are whole
     - short
   * - export_period_two
     - ``EXPORT_PERIOD`` 2 with every slot but slot 3 enabled, slots 1, 6 and 20 mapped, at one beat a cycle until slots 0 to 7 have closed twice: exactly one record for each of slots 0 to 7 but 3, each for its second close and exact, none for a first close whatever its outcome, export and outcome counters. Whole spectra are the ones that carry a close, every 64th before the first close and the 40 after each close of a mapped slot, which outlast its solve. The others are cut after channel 0, and every sos waits 64 cycles. The run reaches the same checks and cover points as the run on whole spectra
     - short
   * - export_period_restart
     - every slot unmapped and every spectrum cut after channel 0 except the ones that carry a close, seven rounds of closes with ``EXPORT_PERIOD`` 2 written again with the same value and later 3, ``EXPORT_ENABLE`` bits cleared, set from clear and rewritten while set, and ``awready`` held past ``AW_TIMEOUT`` over one due close, so that the next due close finds the write side busy. Exactly the closes that the count rule makes due are exported (the timed-out one as a masked header alone), the records are exact and numbered in order with the timed-out record using a number, and ``CNT_EXPORT_DONE`` and ``CNT_EXPORT_SKIPPED`` are as predicted. Then an ``EXPORT_ENABLE`` rise at period 1 and an ``EXPORT_PERIOD`` write from 1 to 2 are each swept cycle by cycle across one close. Each must reach the close up to one offset from the hand-over boundary and not after it, the two offsets must agree, and the change must fall between the hand-over boundary and the header address
     - short
   * - cov_remap_short
     - slot 2 moved and slot 1 unmapped in mid window: short and unmapped outcomes, sums over both channels exact. Spectra 1 to 575 and 640 to 991 are cut, and the table writes fall in spectrum 599
     - short
   * - cov_remap_start_pending
     - slots 1 and 2 whose window starts (spectra 32 and 64) fall in cut spectra, so both starts wait for the first captured half at spectrum 1,040, and slot 1 moved to another channel at boundary 200. The schedule unit document (section Short windows) makes slot 1's window short, because the remap comes after its first spectrum, although the ACM starts the window after the move. The design must close slot 1 short and solve slot 2, the model likewise, and both records must be exact. Listed as a known failure, because the covariance model judges the window from the start it carries out and solves it
     - short
   * - cov_stale_unmapped
     - slots 24 to 31 mapped, stale limit 3, three closes of every unmapped slot: no STALE status, interrupt or count, FAIL_COUNT as modelled. Spectra 1 to 1759, 2048 to 2783 and 3072 to 3775 are cut. The eight solves of a round run on whole spectra from a period before their first close to a period after their last, so no close finds the solver busy
     - short
   * - cov_solver_overrun
     - 32 slots at N_int 1024 and stale limit 2 with the solver's defaults (four columns, eight iterations), at the nominal rate, tracked solver. Every spectrum but the first and last of each 32-spectrum period is cut after 32 channels, so a solve outlasts the next two closes and in each round every third close is solved. Outcomes, records, the outcome, commit, ACM overrun, stale, solve and export counters, ``STATUS``, ``STALE_SLOTS``, the STALE and SOLVE_DONE interrupt bits and every ``SLOT_STATUS`` word against the model, at least 16 overruns, 8 solves and one stale event, and each commit within 40,000 cycles of its window's close. Seeds 1 and 2 each give 22 solved closes, 42 overruns and 10 stale events in about 880,000 cycles
     - short
   * - cov_overrun_same_pass
     - slots 1, 2 and 5 at stale limit 1, tracked solver. Slot 1's close spectrum and every spectrum up to slot 2's close are cut after 32 channels, so one half carries slot 1's close and next start and slot 2's close. Slot 1's close is solved, and slot 2's, later in that pass, must be an overrun that reaches the stale limit. The later closes find the solver free and are solved. The same checks as cov_solver_overrun at the end. About 780,000 cycles
     - short
   * - cov_overrun_own_slot
     - slots 0 and 1 at stale limit 1 with 47 iterations, tracked solver, at one beat a cycle with every spectrum cut after 24 channels but the window edges of the two slots. Slot 0's solve outlasts its own next close and both closes of slot 1, which are overruns. Slot 0's count reaches the limit and its commit then clears it, while slot 1's count ends at 2 with one stale event. The closes of the unmapped slots ride on the half of slot 0's second close, so one pass carries 30 closes and the exports that find the write side busy are skipped and counted. The same checks as cov_solver_overrun at the end, without the latency bound. About 260,000 cycles
     - short
   * - register_field_ends
     - slots 0, 8, 16 and 24 at N_int 1024 with ``CLIP_LIMIT`` K (1 with seed 1, 4 with seed 2), one column and a tracked solver. Slots 0 and 16 take exactly K clipped snapshots and must be solved, slots 8 and 24 take K + 1 and must be clipped, and slot 24 closes while slot 16's solve is still running (``STATUS.SOLVER_BUSY`` read at its close), so the clipped rule must come ahead of the overrun rule. ``SOLVER_MAX_ITER`` 0 must give one iteration in slot 0's ``SLOT_RESULT``, and 255, written between the two solves, 255 iterations in slot 16's. A write of 1 to ``CONTROL.ENABLE`` while it is set and refused ``N_INT`` writes of 0, 992, 1023, 1040 and 16416 come in spectrum 608 and must leave the schedule running. Records, outcomes, counters, ``STATUS``, ``STALE_SLOTS`` and every ``SLOT_STATUS`` word against the model, then every nonzero counter and clip counter cleared by a write of zero. Spectra other than the first and last of each 32-spectrum period are cut after 24 channels up to slot 24's close, and whole from there until slot 16's commit. The 255 iterations took about 306,000 cycles from the hand-over, and the run about 675,000
     - short
   * - cov_restart_open
     - slots 0 to 3 mapped, stale limit 1, N_INT changed from 1024 to 1056 in spectrum 600 with all four windows open: no short outcome, no stale event and FAIL_COUNT 0 sixteen spectra later, then one whole 1,056-snapshot window per slot, records exact, all counters. Spectra 1 to 575 are cut
     - short
   * - stale_revert_projected
     - slot 0 on channel 77 with samples on input 13 alone, one column, ``CLIP_LIMIT`` 0 and ``STALE_LIMIT`` 1: the first window commits the set with input 13 zeroed into bank 1, the second holds one clipped snapshot. The output returns bit-exact to the quiescent set at spectrum 2050 or 2051 (the close is handed over at 2049 and carried out within 1,400 cycles) and stays there, with ``USE_PROJECTED`` clear, ``ACTIVE_BANK`` 1, ``FAIL_COUNT`` 1, the clipped outcome, ``STALE_SLOTS``, ``STALE`` and its counter, and the first solve's ``SLOT_RESULT`` kept. A reset then clears the slot's status and result, ``STALE_SLOTS`` and ``irq``. Whole spectra are every 64th, the last 16 of the first window and the 90 after its close, the clipped one, and the last nine of the second window and those after it. The others are cut after channel 0, and the run reaches the same checks and cover points as the run on whole spectra
     - short
   * - solver_inr10, _inr25, _inr40
     - one interferer, 4,096-spectrum window: -40 dB in every beam, look gain within 0.5 dB of the reference, the invariant and the reference rank
     - long
   * - solver_four, solver_near_pair
     - the same checks with four interferers, and with the near pair
     - long
   * - solver_four_wide
     - the same checks with four interferers spread over 10 to 40 dB INR
     - long
   * - solver_small_weights_4096
     - inr25 with weights of magnitude 128, and the requantization checks of solver_small_weights
     - long
   * - solver_onset_4096
     - the onset scenario, the interferer switching on at spectrum 2,048 of the window
     - long
   * - solver_dead_elements_4096
     - the dead scenario, inputs 5, 17 and 30 at zero
     - long
   * - solver_full_weights, solver_small_weights
     - inr25 on 1,024-spectrum windows with full-scale and small weights: invariant and look gain held, suppression printed. In the read-back bank every beam whose shift is not clamped has its largest part between 1024 and 2048, and ``CNT_SATURATIONS`` counts no more weights than sit at a rail. With full-scale weights at least one beam must have a bank shift below its quiescent shift, so a beam outgrew 12 bits, and with small weights every beam must have been scaled up. With seed 1 every beam goes from shift 7 to 6 with full-scale weights and from 3 to 6 with small ones
     - short
   * - solver_onset
     - interferer switching on mid-window
     - short
   * - solver_dead_elements
     - three dead inputs
     - short
   * - solver_latency
     - four interferers at the nominal rate, rank 4 and 8 iterations required, close to first spectrum on new weights measured against 40,000 cycles. The window runs at one beat a cycle up to spectrum 1,000 and at the nominal rate from there on, so the close and the 24 spectra before it are at the nominal rate. It simulates about 1.3 million cycles and still reaches its checks, its measured latency and its cover points
     - short
   * - solver_zero_then_interferer
     - a valid rank-0 result with zero iterations and no kept column, and quiescent weights, after the zero window, and the next window nulled at rank 1
     - short
   * - solver_params_sampled
     - one column and eight iterations on random samples, with ``SOLVER_MAX_ITER`` 2 and ``SOLVER_COLUMNS`` 4 written about 20 cycles after ``STATUS.SOLVER_BUSY`` is seen: ``SLOT_RESULT`` shows eight iterations and column 0 alone kept, as sampled at the start (tolerance 0 never ends the loop early). Only every 64th spectrum of the window and its last 16 are whole, and the others are cut after channel 0. The run reaches the same checks and cover points as the run on whole spectra
     - short
   * - solver_unloaded_channel
     - slot on a channel never loaded: rank-0 commit, output zero in every spectrum from a random initial state
     - short
   * - solver_remap_at_commit
     - a first run finds the commit boundary, the second moves slot 0 to channel 180 at that boundary: commit discarded, both channels on quiescent weights throughout. The first run is forked at the window-end boundary and stops at the first spectrum on new weights, so the test simulates one window, about 1.2 million cycles, and still reaches its checks and cover points
     - short
   * - solver_remap_in_flight
     - the same move halfway through the solve, with the first run forked in the same way, in about 1.2 million cycles with the same checks and cover points. The solve ends with the slot's generation changed, so no warm-start column of slot 0 may have been written: none of the four reads back with unit norm (within 1%), as the random contents from reset never do
     - short
   * - solver_load_during_projection
     - a reload of channel 77 with its beams rotated, placed against the projector's lock. A load of the set channel 180 already holds, shortly before the close, gives the group latency from ``RING_TAIL`` at full-rate input. A first run forked at the window-end boundary gives the commit request (from reads of the idle bank's shift word) and the commit boundary, and the reload is issued so that, unheld, its group would land 287 cycles before the request, halfway through the 574 cycles of the rank-1 projector. The group must land at least 64 cycles later than that latency, so it was held, and before the commit boundary. The load lands in the quiescent store, the outputs are bit-exact on one set per spectrum, and the bank is the projection of the set in force before the reload (rank 1, invariant and look gain against it). With seed 1 the unheld latency is 160 cycles, and the reload's group landed about 400 cycles after ``RING_TAIL``, some 35 cycles before the commit request. About 1.2 million cycles
     - short
   * - solver_drops_pending
     - output held low for 40 spectra across the commit: drops counted and flagged, every delivered spectrum on one bank
     - short
   * - solver_remap_projection
     - four interferers at one beat a cycle, so the rank-4 projector outlasts a spectrum, and the move of solver_remap_at_commit taking effect one boundary before the commit boundary: commit discarded, both channels on quiescent weights throughout. The first run is forked as in solver_remap_at_commit, and the test simulates about 1.2 million cycles with the same checks and cover points
     - short
   * - solver_abort_sos_pending, solver_abort_channel_pending
     - a first run without aborts, forked four spectra before the close, times the commit request from the window-end boundary by reads of the idle bank's shift word, then every spectrum from the second after the close to the fourth before the probe is cut at channel 250 by an early sos, or by a channel error. The sos after the close is held back so that the request falls, by seed, in one eighth of an aborted spectrum between 32 cycles after its sos and 64 cycles before its aborting beat. The shift word must be seen written inside that spectrum before its aborting beat, and the next spectrum must be the first on new weights: outputs bit-exact with one bank per spectrum, ACTIVE_BANK equal to the bank that reproduces the probe, one commit applied. Each test simulates about 1.2 million cycles and still reaches its checks and cover points
     - short
   * - close_outcome_pairs
     - one close of every slot at the nominal rate with SOLVER_MAX_ITER 47, slots unmapped, moved in mid window, moved at the boundary after the window, or clipping on every snapshot under a clip limit of 16: close outcomes in the planned order, outcome counters and LAST_OUTCOME of every slot as modelled, 32 exact records. Spectra 1 to 959 are cut
     - short
   * - solver_collapse_first_column
     - one column, a window with a signal on input 0 alone and the next on input 1 alone, so that the second solve starts from a warm start orthogonal to its covariance and drops column 0: SLOT_RESULT rank 1 with kept mask 1 after 3 and then 4 iterations (tolerance 2^-8), warm-start column 0 a unit vector on input 0 and then on input 1, each projected bank equal to the quiescent set with that input cleared, ACTIVE_BANK 1 and then 0, outputs bit-exact on each set in turn, two exact records. The first window is cut from spectrum 1 to 1022. The second stays whole, because the solve on its full sums reaches a branch of ``qh_mgs_scalar`` that no shorter window reached
     - short
   * - solver_tolerance_max
     - ``SOLVER_TOLERANCE`` 0xFFFF with one column on a 25 dB interferer (scene stimulus). The first iteration starts from a dropped column and cannot converge, and the second ends the loop, because a Rayleigh quotient that grows from the basis vector's moves by less than 65535/65536 of itself. ``SLOT_RESULT`` must give rank 1, two iterations and kept mask 1, the bank that the probe outputs come from is held to the reference with d = 1 (rank, invariant, look gain) and the output is bit-exact on it
     - short
   * - solver_collapse_max
     - ``SOLVER_COLLAPSE`` 0xFFFF with four columns and eight iterations, a near-dependent pair (30 dB at (0.02, 0.58) and 24 dB at (0.04, 0.595)) on slot 0 and an exactly orthogonal pair (30 and 24 dB at u = 0.5 and -0.5, v = -0.06) on slot 2. Column 0 has nothing to be projected off and is always kept. Every other column is dropped, because in the first iteration its product with R leans on the dominant direction as column 0's does, and later its basis vector overlaps the dominant eigenvector by far more than 2^-8 in amplitude. Each slot must give rank 1, eight iterations and kept mask 1, with warm-start column 0 written and columns 1 to 3 not, and each bank is held to the reference with d = 1
     - short
   * - solver_alpha_max
     - ``SOLVER_ALPHA`` 0xFFFF (255.996). Slot 0 takes 40 dB and then 3 dB in two windows, and slot 4 a 10 dB window. Lambda over sigma^2 is about 32x + 1 for an INR of x, so the rule gives rank 1 at 40 dB and at 10 dB (330.7 times the noise eigenvalue with seed 1) and rank 0 at 3 dB. Every rank must equal the reference's under the same alpha. The rank-0 commit must clear ``USE_PROJECTED``, leave ``ACTIVE_BANK`` at 1 and return channel 77 bit-exact to its quiescent set, with three commits applied
     - short
   * - solver_rank_threshold
     - five slots 64 spectra apart at one beat a cycle, each window carrying on the first and the last spectrum of every 32-spectrum period the sum of 32 orthogonal directions (Hadamard columns with scrambled rows) on orthogonal Walsh sequences over those 64 snapshots, and zero on its other spectra, so that R is known exactly and its four interferer eigenvalues are 225, 64, 16 and 4 times the noise eigenvalue. The solver registers are rewritten between closes: four columns with alpha 3.5 and 10 (rank 4 and 3, 8 and 10 iterations), two columns with alpha 38 (rank 2, which needs the noise eigenvalue over 30), three columns with alpha 14 and 13 iterations (rank 3, which needs it over 29), and four columns with alpha 250 and a tolerance of 2^-6 under a limit of 30 (rank 0, convergence before the limit). SLOT_RESULT rank against the rule on the exact eigenvalues, kept mask, iterations equal to the limit at tolerance 0, USE_PROJECTED and ACTIVE_BANK, each projected bank within one step of the exact projection and its bank shift against the requantization rule, warm-start column k the eigenvector of direction k, records exact, outputs bit-exact on the read-back banks. Before the first close the other spectra are cut after channel 0, and from it on every spectrum is whole to give each solve its time, about 470,000 cycles against 1.45 million with 1,024 snapshots a window. R is 1/16 of the 1,024-snapshot sum, a power of two that block floating point takes out, and every solve logs the same rank, iteration count, nearest-weight count and warm-start columns as with whole windows. The test makes the same checks and reaches the same cover points
     - short
   * - solver_stale_revert
     - slot 0 with the stimulus of solver_rank_threshold, clip limit 0 and stale limit 1: the first window is solved and committed to bank 1, the second holds one clipped snapshot, so its close is clipped and reaches the stale limit. The output must run on the quiescent set, then on the read-back bank from the first commit, then on the quiescent set again from exactly the boundary after the second close, with USE_PROJECTED clear, ACTIVE_BANK still 1, FAIL_COUNT 1, STALE_SLOTS bit 0, the STALE interrupt, two exact records and the outcome counters as modelled. The spectra are whole at every period edge, over the 64 after the first close and from eight before the second close on, and the others are cut after channel 0, about 220,000 cycles against 2.1 million, with the same checks and cover points reached
     - short
   * - solver_stale_revert_commit
     - slot 0 with the stimulus and solver settings of solver_stale_revert and stale limit 1. The first window is cut as there. The second is cut after channel 0 in every spectrum but its first and its last, so its close is handed over about 6,100 cycles after the first one and finds the solver still busy, and that overrun reaches the stale limit. The input then stops after the next spectrum until the first solve has finished and projected bank 1 reads back within one step of the exact projection, so the stale revert and the commit are decided at the same boundary. Before that boundary the overrun outcome, ``FAIL_COUNT`` 1, ``STALE_SLOTS`` bit 0, ``SOLVER_BUSY`` and no applied commit must show. After it ``ACTIVE_BANK`` must be 1 with ``USE_PROJECTED`` clear, with ``FAIL_COUNT`` 0, one commit applied and none discarded, the STALE interrupt and the outcome counters as modelled, and every spectrum of the channel must be bit-exact on the quiescent set. The run takes about 110,000 cycles. The weight store unit testbench drives the same meeting with the revert in the cycle of the commit request (Weight store unit document, section Verification)
     - short
   * - solver_fail_count_discard
     - slot 0 on channel 40 with clip limit 0 and stale limit 3. Its first two windows hold clipped snapshots, its third carries the stimulus of solver_rank_threshold and is solved, and its fourth closes during that solve as an overrun, which reaches the limit because a solved close leaves the count. The slot is then moved to channel 41 at the boundary after the fifth window's first spectrum, that window closes short, and the input stops until the projector has written the shift word of bank 1, so that the next boundary discards the commit. The input also stops after every close and after the move, and each time ``FAIL_COUNT`` (1, 2, 2, 3, 0, 1 and 1 after the discard), ``STALE_SLOTS``, the STALE interrupt and the outcome, ACM overrun, stale and commit counters must equal the model's. ``SOLVER_BUSY`` must stay high up to the discard, and the channel must stay on its quiescent set. Spectra are whole at the first and the last of every window, at the period edges of the solved window and from the discard on, and the others are cut after channel 0. The run takes about 125,000 cycles
     - short
   * - solver_commit_then_stale
     - the other order of solver_stale_revert_commit, with the commit requested before the failing close. Slot 31 on channel 40 takes the stimulus and solver settings of solver_stale_revert_commit in its first window (spectra 992 to 2015), and stale limit 1. Its second window is cut after channel 0 in every spectrum but its first and its last, and slots 0 to 30 are mapped to channels 128 to 158 for that last spectrum alone, so the pass that carries slot 31's close handles 31 snapshots before it. The input stops after that spectrum, and the hand-over sos is let through 1,200 cycles after the SOLVE_DONE interrupt. Reads of the shift word of bank 1 place the commit request about 450 cycles after the hand-over and about 770 cycles before the STALE interrupt of the overrun close, and the test fails unless the request falls between the two. The next sos is held until that interrupt. Before that boundary the overrun outcome, ``FAIL_COUNT`` 1, ``STALE_SLOTS`` bit 31, ``SOLVER_BUSY`` and no applied commit must show. After it ``ACTIVE_BANK`` must be 1 with ``USE_PROJECTED`` clear, with ``FAIL_COUNT`` 0, one commit applied and none discarded, the STALE interrupt and the counters as modelled, bank 1 within one step of the exact projection, and every spectrum of the channel bit-exact on the quiescent set. The run takes about 115,000 cycles
     - short
   * - solver_remap_warm_start
     - slots 0 and 1 with the stimulus of solver_rank_threshold under a tolerance of 2^-6 and a limit of 30 iterations, on channels never loaded. Both first solves start from the basis vectors and must take the same number of iterations, and slot 1's second solve, from its warm start, must take fewer. Slot 0 is moved to another channel with the same stimulus in its second window, which is short, and its next solve must take exactly as many iterations as its first, because the remap cleared its warm start. Rank against the rule, records exact, outcome counters as modelled. The spectra are whole at every period edge, from the first close to 20 spectra after the remap and from slot 0's third close on, and the others are cut after channel 0, about 350,000 cycles against 3.2 million. Each solve takes as many iterations as with whole windows, and the test reaches the same checks and cover points
     - short
   * - solver_overrun_stale_revert
     - slot 0 with the stimulus and solver settings of solver_stale_revert, slot 31 on a channel never loaded, stale limit 2 and the solver tracked. Slot 0's first window is solved and commits bank 1, and each of its next two closes is handed over 32 spectra after a solved close of slot 31 and finds that solve in flight. ``SLOT_STATUS`` must show bank 1 in use with ``FAIL_COUNT`` 0 after the commit and 1 after the first overrun, with no stale event. The sos after the second overrun is held until the STALE interrupt, and ``USE_PROJECTED`` must still be set there with ``FAIL_COUNT`` 2, ``STALE_SLOTS`` bit 0 and one stale event. From that sos on ``USE_PROJECTED`` is clear and ``ACTIVE_BANK`` stays 1. The channel's beams must be bit-exact on the quiescent set up to the commit boundary that the bench sees, on the read-back bank 1 from it, and on the quiescent set from exactly the boundary after the second overrun. Records, counters and every ``SLOT_STATUS`` word are compared against the model at the end. Spectra that carry no stimulus, no window edge of slots 0 and 31 and none of the 48 after the first close are cut after 24 channels. About 455,000 cycles
     - short
   * - solver_overrun_remap_store
     - slot 0 with the first window of solver_stale_revert, which commits bank 1 and leaves the eigenvectors as its warm start, and scattered samples in its second window, whose solve is tracked. Slot 2's close during that solve is an overrun. The input then stops, and runs forked there, which pass no boundary, find the cycle of SOLVE_DONE and, one run per word, when each warm-start store word changes, by reads from 2,000 cycles before SOLVE_DONE. The sos that moves slot 0 from channel 40 to channel 41 is then placed at the cycle that leaves most store words clearly on each side. A word whose change a forked read had returned two or more cycles before the sos must hold the new solve's value, a word still unchanged at a read issued three or more cycles after it must hold the old value, and no word may mix the two. The commit must be discarded at a boundary after the move, with one discard counted, ``USE_PROJECTED`` clear, ``ACTIVE_BANK`` 1, ``FAIL_COUNT`` 0 and channel 41 in ``SLOT_STATUS``. Channel 40 must run on bank 1 from the commit and on its quiescent set from the move, and channel 41 on its own quiescent set throughout. Records, counters and every ``SLOT_STATUS`` word are compared against the model at the end. With seed 1 the 32 words are written about five cycles apart, and the move falls between words 15 and 16. Built with ``qh_mgs`` as it was before its store compared the generation for every word, the same seed fails with all 32 words from the new solve. About 350,000 cycles, with one forked run of about 15,000 cycles and 32 of about 2,000
     - short
   * - solver_remap_wrap_256
     - slot 0 on channel 40 with the stimulus of solver_rank_threshold, which gives rank 4, under 24 iterations with tolerance 0, and the solver tracked. Once ``SOLVING`` shows after the close, channel 40 is unmapped and mapped back, one table commit and one boundary for each of the 256 remaps, so that ``SLOT_STATUS.GEN`` reads the window's generation again. ``MAPPED``, ``CHANNEL`` and ``GEN`` are read in every spectrum against the table written and one increment per remap, and after the last remap ``SOLVER_BUSY`` must still be high with no commit counted. The commit must then be discarded, by the model as well, with ``CNT_COMMITS_DISCARDED`` 1, ``CNT_COMMITS_APPLIED`` 0 and ``USE_PROJECTED`` and ``ACTIVE_BANK`` clear. Projected bank 0 of slot 0, the channel's quiescent set and slot 0's warm-start store must read back as they were before the solve, ``SLOT_RESULT`` must give rank 4 after 24 iterations, the counters and every ``SLOT_STATUS`` word must equal the model's, and every spectrum of the channel must be bit-exact on its quiescent set. The window is cut as in solver_overrun_stale_revert, the spectra that carry the remaps after 32 channels, and the rest is whole. About 260,000 cycles
     - short
   * - solver_remap_wrap_255 and solver_remap_wrap_257
     - the same with 255 and 257 remaps. An odd count takes the slot once through channel 41 (unmapped, then channel 41, then channel 40), so that it still ends on channel 40, with ``GEN`` one below or one above the window's
     - short
   * - solver_remap_wrap_0
     - the same stimulus without a remap, where the commit is applied. Bank 1 must be within one step of the exact projection and the warm start must hold the eigenvectors, and the channel must run on bank 1 from the commit boundary
     - short
   * - solver_projection_saturation
     - slot 0 with the stimulus of solver_rank_threshold and every beam of the quiescent set equal to 2047 u_0 with one input flipped, so that the rank-4 projection takes that input to -3582 u_0. Beams 0 to 3 have a quiescent shift of 0 and saturate, beams 4 to 7 a shift of 1, which the requantization lowers to 0. The bank within one step of the exact projection under the requantization rule, and ||Q^H w'|| / ||w|| against 2^-10 on every beam with Q the exact subspace. Listed as a known failure, because the saturated beams give about 2^-4.4. The window is cut as in solver_rank_threshold and the 60 spectra after the close are whole, about 140,000 cycles against 1.1 million, with the same ratio in every beam and the same cover points
     - short
   * - cov_export_timeout_due
     - 30 slots at the nominal rate. A probe pair finds from reads of CNT_EXPORT_SKIPPED whether a timeout is counted at its expiry or after its masked burst, and when the next close is counted. Thirteen pairs then step AW_TIMEOUT, or the release of awready, one cycle at a time across that estimate: the first slot of each pair sends one 16-beat burst with strobes off, the second nothing or, where the masked burst ended first, an exact record, and both cases must occur. The skip and done counters match the records, and the sequence numbers count the masked records too. Spectra 1 to 991 are cut
     - short

export_period_restart is in ``dv/tb/tests_export_ring.cpp`` with the two ring
busy tests of the first table. The sos of a cut spectrum waits 24 idle cycles,
and the one after a hand-over 800, so that the record's header address comes
before the next boundary. ``awready`` is held for 4,000 cycles, past the next
hand-over and short of the one after. The test reaches the same checks and
cover points as it did with 64 idle cycles and a hold of 5,000. The ring tests
simulate about 40,000 cycles each.

Long runs in CI
~~~~~~~~~~~~~~~

``make ci`` runs ``make test-long`` as one of its stages, which share one pool
of ``JOBS`` make slots with coverage, the formal tasks, lint, elaboration and
the mutants. ``make test-long`` builds the top level without coverage and runs
the long list with a limit of 3,600 s of wall-clock time a run. A known
failure is reported and does not fail the target, so every ``MEASURED`` line
of the list appears in the CI log. Every run of the list is in CI.

The figures below were taken on a shared 8-core machine under a load of 14 to
24, so wall times are inflated. The list held the first eight solver runs,
and ``make ci`` ran it beside the proofs, which at that time ran one task
after another. Single runs were timed two at a time.

==================================== ===================== ===============
step                                 processor time        wall time
==================================== ===================== ===============
top-level build, ``-j 2``            182 s                 112 s
one long run (each of the eight)     91 to 99 s            178 to 249 s
the eight runs, ``JOBS=2``           about 13 min          734 s
the eight runs beside the proofs     929 s                 912 s
==================================== ===================== ===============

In both list runs the binary was already built. Beside the proofs the runs
went one at a time (``JOBS=1``), and the proofs passed in 212 s. Each run
peaks at 370 MB. By these figures the list and its build need about 16
processor-minutes. On two cores that is about 8 minutes of wall time, part of
it beside the proofs, and on eight cores the runs go in one round of about one
run's length after the build.

``solver_four_wide`` and ``cov_full_scale_16384`` came after these figures.
``cov_full_scale_16384`` took about 450 s of wall time on the same machine,
run beside one other simulation, and peaked at 1.4 GB. It is therefore the
longest run of the list, and on eight cores the list now takes about that long
after the build.

Assumptions
~~~~~~~~~~~

* Every boundary counts as one spectrum of the schedule, including spectra that
  are aborted or lost to an overrun. The first boundary after ``CONTROL.ENABLE``
  is set, or after ``N_INT`` changes, is spectrum 0.
* At a boundary, a waiting half is handed over, and its carried marks stop being
  pending, before the new capture takes the pending marks.
* A close takes ``EXPORT_ENABLE`` and ``EXPORT_PERIOD`` no later than its
  outcome is counted.
* A commit reaches ``CNT_COMMITS_APPLIED`` or ``CNT_COMMITS_DISCARDED`` before
  the bench's poll after the boundary that decides it, and a close carried
  out in the pass of a boundary comes after a commit decided at that
  boundary. The documents give neither.
* The projector writes the idle bank's shift word no later than the cycle
  before its commit request, which the ports do not show otherwise. A request
  in the cycle after a boundary's sos beat is accepted waits for the next
  boundary, but the request cycle is not seen at the ports, so where the
  bounds on it hold a boundary, that boundary and the next are both accepted.
* The cycle in which a close is carried out is not seen at the ports. The
  sweeps of export_period_restart check that a write reaches a close when it
  takes effect up to one cycle, which lies between the hand-over boundary and
  the record's header address, and not after it, and that an ``EXPORT_ENABLE``
  rise and an ``EXPORT_PERIOD`` write change side at the same cycle. They cannot
  show that this cycle is the close's own.
* A window's generation is the one on its start tag, and a remap that takes
  effect before the close is carried out makes the window short. The remap test
  also accepts a header carrying the generation at the close, and prints which.
* The solver parameters are encoded as unsigned 8.8 for ``SOLVER_ALPHA`` and as
  0.16 fractions for ``SOLVER_TOLERANCE`` and ``SOLVER_COLLAPSE``. The tests use
  alpha 4, collapse 1/4096, tolerance 0, four columns and eight iterations.
* Window close, for the latency target, is the boundary that ends the window's
  last spectrum.

Design review cases
-------------------

The second-reading cases of the design review on the window marks, the close
readout, the collapse rule and the projector's lock have tests of their own in
``dv/tb/tests_review.cpp``. They reuse the solver flow and the covariance bench
above, run in ``make test`` and simulate 1.2 to 3.1 million cycles each. Where
a check below names -40 dB, the suppression target is held on the
1,024-spectrum window.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - test
     - checks
   * - review_load_input_stopped
     - Slot 0 on channel 77 with the inr25 scenario at N_int 1024. The input
       stops in the second spectrum after the close, after channel 150, with
       ``STATUS.SOLVER_BUSY`` high. Once the solve is done and 4,000 more cycles
       have passed, channel 77 is reloaded with its beams rotated. With the
       input still stopped, ``RING_HEAD`` must pass the load, the group must be
       counted and read back from the quiescent window, and the solver must stay
       busy with no commit applied. At the first boundary after the restart the
       commit applies, every later spectrum of the channel is bit-exact on the
       projected bank, and the projection is that of the set in force before the
       load.
   * - review_marks_reverse_map
     - Slots 0 to 31 on channels 31 down to 0, so that ingest captures slot 31
       first and the ACM reaches it last. N_int 1024 at the nominal rate, export
       on every slot: 32 records in slot order, each exact with 1,024
       snapshots, 32 solved closes, no overrun outcome, no ACM overrun, and no
       export skipped or truncated.
   * - review_collapse_rank
     - Four columns, ``SOLVER_COLLAPSE`` 1 and alpha 4, with the inr40
       scenario in slot 0 on channel 77 and the inr25 scenario in slot 2 on
       channel 180 in one stream. Slot 2 closes 64 spectra after slot 0, well
       after the first commit, so both closes are solved and both commits
       apply. Each solve must give rank 1 in ``SLOT_RESULT`` and hold -40 dB,
       the invariant and the look gain. The warm-start columns that were
       written must be orthonormal, with exactly one on the interferer, and at
       25 dB all four must have been written. The two windows share one stream
       of about 1.3 million cycles, and the test still reaches its checks and
       cover points.
   * - review_late_close_or
     - Slot 0 on channel 140 carries slot 1's samples divided by 16 (2^-8 in
       power), slot 1 on channel 77 the inr25 scenario, and slot 1's closing
       spectrum 1055 is aborted by a channel error at channel 200. Both records
       must be exact, slot 1's window must hold 1,023 snapshots ending with
       spectrum 1054, and the solve must give rank 1 and hold -40 dB, the
       invariant and the look gain.

A column dropped in the last iteration is not written to the warm start, and
the words of a slot never written hold random contents from reset, so a written
column is recognised by its unit norm. At 40 dB INR a noise column can still
collapse through rounding, because its leftover overlap with the interferer is
multiplied by about 3e5, so only the 25 dB solve must keep every column. The
fixed basis of the solver cannot be seen at the ports, so the interferer is not
placed on a basis vector. At either power any basis vector that is not nearly
orthogonal to the interferer collapses in the first iteration at this fraction,
so the case arises without it.

Host port, interrupt and reset tests
------------------------------------

The tests in ``dv/tb/tests_regs.cpp`` check the AXI4-Lite port, the register
map, the memory windows, the interrupt sources and the reset against the
interface document (sections Reset, AXI4-Lite, Registers, Host address map and
Host memory). A monitor records the cycle of every AXI4-Lite handshake, the
rise of ``s_axil_bvalid`` and ``s_axil_rvalid``, and every edge of ``irq``. The
master always drives a full strobe and zero prot, so the same monitor forces a
partial ``s_axil_wstrb`` or a nonzero prot onto the pins ahead of the clock
edge where a test asks for one. A test collects every deviation and fails at
its end with all of them in the log.

Collisions of an event with its clear are placed from the documented timing
alone. A clear is issued with address and data in one cycle, and the cycle in
which it is carried out is taken as the one before ``s_axil_bvalid`` rises. The
cycle in which an event reaches a counter is the first address-handshake cycle
whose read includes it, because a read samples the counter in the cycle after
its handshake. This is found by placing a read at every offset from 0 to 30
cycles after the stimulus, and the results must switch once from excluded to
included. For an interrupt status bit the set is applied two cycles before
``irq`` rises with the bit enabled, and reads placed the same way must agree.
The clear is then carried out at every offset from three cycles before to
three cycles after that cycle, with an earlier event of the same kind making
the value nonzero first. The event must be kept by every clear up to and
including its own cycle (the counter reads 1, the bit stays set and ``irq``
does not fall) and by no later one.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - test
     - checks
   * - regs_map
     - Reset value of every register. AW and W together, AW first and W first
       with skews of 0 to 4 cycles, each answered at a fixed latency after the
       later half, and a ``TABLE_WRITE`` answered two cycles later still.
       Register reads answered four cycles after the handshake, a read beside
       a write. Read-back of every RW register through its field masks,
       including unlisted bits, with a ``RING_SIZE`` of 2 while
       ``RING_CONTROL`` is written, because a smaller ring cannot be enabled.
       SLVERR with no effect and zero read data for
       RO writes, illegal ``N_INT`` (below 1024, above 16384, not a multiple of
       32) and ``SOLVER_COLUMNS`` (0, 5 to 7) values, all 868 unused words of
       the register page (every register compared before and after), random
       addresses outside the page and the windows, the gap from 0x90500 to
       0x9FFFF, and writes to every memory window (the loaded words unchanged).
       Strobes 0x0, 0x1, 0x7, 0xE and 0x3 refused on counters, RW, W1C, WO, RO
       and table registers without effect. Byte offsets 1 to 3 and prot 7
       ignored. W1C on ``IRQ_STATUS``, ``STALE_SLOTS`` and
       ``TABLE_STATUS.REJECT`` (writes of zero and of other bits change
       nothing, ``PENDING`` is not writable). Every counter that the ports can
       raise cheaply (all clip counters, the three framing counters, sent,
       aborted, dropped, weight groups, ring errors) cleared by a full write of
       a random value, and every other counter answered OKAY and left at zero.
   * - regs_unlisted_bits_checked
     - Writes whose listed field is legal and whose unlisted bits are set, and the reverse: ``N_INT`` with every unlisted bit set and 2048 or 16384 in the field answered OKAY, with 1000, 0 or 16416 in the field SLVERR, ``SOLVER_COLUMNS`` 0xFFFFFFF9 and 0xC answered OKAY (1 and 4), 0xFFFFFFF8 and 0x80000005 SLVERR, each read back. ``TABLE_WRITE`` and ``TABLE_READ_SELECT`` with every unlisted bit set map channel 50 to slot 6, read it back and unmap it, and a second channel on slot 6 is rejected. ``TABLE_COMMIT`` with every bit but GO set leaves ``PENDING`` and ``STATUS`` clear, and a boundary after it leaves the shadow entry inactive until a commit with GO.
   * - regs_counter_collision
     - The collision sweep above on ``CNT_FRAME_EARLY_SOS`` (an sos of
       channel 0 inside a spectrum), ``CLIP_COUNT`` 0 and 31 (a full-scale part
       on beat 0 and on beat 3), ``CNT_SPECTRA_ABORTED`` (an early sos after one
       complete channel), ``CNT_FRAME_CHANNEL`` (a wrong channel after an sos),
       ``CNT_FRAME_MISSING_SOS`` (a beat without sos after a whole spectrum),
       ``CNT_SPECTRA_SENT`` (a whole spectrum) and ``CNT_SPECTRA_DROPPED`` (a
       channel 0 with the output FIFO holding a spectrum and ready low), and on
       ``IRQ_STATUS.FRAME_ERROR`` and ``IRQ_STATUS.DROP``. Input runs at one beat
       a cycle.
   * - counter_collision_host_memory
     - The same rule on two counters raised by the host memory master.
       ``CNT_WEIGHT_GROUPS`` counts a group after ``RING_TAIL`` is advanced
       by one entry and ``CNT_STATS_DONE`` a record made due by an early sos
       under ``STATS_PERIOD`` 1, with no stalls on ``m_axi``. The arrival is
       found by a binary search over read offsets and confirmed by seven reads
       around it, and clears are carried out from three cycles before to three
       after it, each after an earlier event of the same kind. The counter must
       read 1 for the clears up to the arrival cycle and 0 after.
   * - error_collision_host_memory
     - The same on ``CNT_RING_ERRORS`` and ``IRQ_STATUS.RING_ERROR``, raised by
       a descriptor read answered SLVERR after the ring is disabled, rewound
       and enabled again, with the descriptor address held by ``arready`` until
       the anchor so that the error falls clear of those writes, and on
       ``CNT_WRITE_ERRORS`` and ``IRQ_STATUS.WRITE_ERROR``, raised by an error
       response on the first burst of a statistics record.
   * - counter_collision_closes
     - The same on ``CNT_OUTCOME_UNMAPPED`` and ``CNT_EXPORT_DONE``, raised by
       the close of an unmapped slot with export on. Input runs at one beat a
       cycle with every slot unmapped, so every close runs alike 32 spectra
       after the one before, and each read probe or clear uses one close,
       anchored at the boundary that starts the window's last spectrum. Only
       that spectrum and the one on either side of it are whole. The others
       are cut by an early sos, after channel 0 before the first close and
       after channel 55 from then on, which keeps each close more than 8,192
       cycles after the one before. The run reaches the same checks and cover
       points as the run on whole spectra.
   * - regs_memory_window
     - Five channels loaded through the ring, then input at one beat a cycle
       throughout. Channel 77 is mapped to slot 0 and carries, for its first
       window, samples of +-90 on input 13 alone, so R has one nonzero entry and
       Q = e_13 exactly. With one column, alpha 4 and tolerance 0, the solve
       must give rank 1 after eight iterations, projected bank 1 of slot 0 must
       equal the quiescent set with input 13 zeroed, the bank shift word must
       equal the channel's, and warm-start column 0 must be zero except element
       13 of unit magnitude (within 1%). Each beam of the set has its largest
       part between 1100 and 1999 on another input, so the requantization keeps
       its power and shift. Random reads of all five windows run for the
       whole window, quiescent and shift words are compared with the loaded
       sets, and a read that takes 1024 cycles or more fails. The output of
       channel 77 must switch to the predicted projected set and stay
       bit-exact.
   * - reset_each_port_first_cycle
     - Four resets of 1 to 5 cycles: input at one beat a cycle with a write
       address held alone, output ready low with a beat offered and write data
       held alone, weight-set bursts in flight on ``m_axi`` with read data
       stalls and both AXI4-Lite responses held, and all of these at once. The
       first reset cycle is evaluated with the inputs idle and every valid and
       ready output must be low, as the harness checks for the later cycles. In
       the first cycle after reset an sos beat, AR, and AW and W (together,
       AW alone or W alone) must be taken, with ``m_axis_tvalid``,
       ``s_axil_bvalid``, ``s_axil_rvalid`` and the ``m_axi`` valids low. Then
       ``ID`` reads right, the first-cycle write reads back, registers and
       counters are at reset, a two-channel ring load completes and reads back,
       and three spectra are delivered bit-exact.
   * - host_write_behind_response
     - The host port driven pin by pin, with the clock run by the test, because the testbench master holds one write at a time. With ``s_axil_bready`` low after a first write, a second write (AW and W together, W three cycles ahead, or AW two cycles ahead) must be taken, the first response must stay unchanged, reads must go on at their fixed latency and return the register as it was before the second write, and the second response must follow the first with its own code (OKAY then OKAY, SLVERR then OKAY, OKAY then SLVERR). Afterwards the second write has taken effect and no third response appears.
   * - host_read_write_same_register
     - A read of ``CLIP_LIMIT``, ``AW_TIMEOUT`` or ``EXPORT_ENABLE`` started from 6 cycles before to 8 cycles after a write of the same register, in all three write orders: the read returns the old or the new value, both occur over the offsets, and a read after the response returns the new value.
   * - irq_low_in_reset
     - ``irq`` high from an enabled ``FRAME_ERROR``, then resets of 1, 2 and 6 cycles: ``irq`` low after the first clock edge with ``rst_n`` low and after every later one, and ``IRQ_STATUS`` and ``IRQ_ENABLE`` zero after reset.
   * - reset_clears_table
     - Eight slots mapped with the schedule running, then inside the next spectrum a shadow rewrite with its commit pending, a rejected write and a shadow read selection, and a reset before that spectrum ends. Afterwards ``CONTROL``, ``STATUS``, ``TABLE_STATUS``, ``TABLE_READ_SELECT``, every ``SLOT_STATUS`` and ``SLOT_RESULT`` are zero and every active and shadow entry of the 256 channels is unmapped, still so two spectra later (the old commit does not apply), and a fresh commit maps a slot with the model's generation.
   * - irq_sources
     - ``FRAME_ERROR`` (a channel error), ``DROP`` and ``RING_ERROR`` (a
       descriptor read error, the ring disabled and enabled again before the
       second one) each raised masked (bit set, ``irq`` low), enabled (``irq``
       rises in the cycle after the write response), left by writes of zero and
       of the other bits, cleared by a write of one (``irq`` falls in the cycle
       after the response), and raised again unmasked. Then slots 0 and 1 are
       mapped to unloaded channels with export of slot 0, an error response on
       its first write burst, ``CLIP_LIMIT`` 0, ``STALE_LIMIT`` 1 and one
       clipped snapshot in slot 1's window. ``WRITE_ERROR`` stays masked,
       ``SOLVE_DONE`` is enabled, ``irq`` holds while either enabled bit is
       set, each slot's close raises ``STALE`` and its ``STALE_SLOTS`` bit, and
       the counters of write errors, solves, outcomes, stale events and commits
       and both slots' status are checked. At every poll ``irq`` must equal the
       OR of the enabled status bits. Until 24 spectra before slot 0's close
       only every 32nd spectrum and the clipped one are whole, and the others
       are cut after channel 0. The test reaches the same checks and cover
       points as with whole spectra.
   * - regs_meet_read_write
     - A read started from three cycles before to six cycles after a write
       of the same address, in all three write orders, with AR, AW and W
       taken in one cycle at offset 0. The writes are clears of
       ``CNT_FRAME_CHANNEL`` and ``CLIP_COUNT`` 0 and writes of one to
       ``IRQ_STATUS.FRAME_ERROR`` and ``TABLE_STATUS.REJECT``, each raised
       again before every meet by a channel error or a rejected
       ``TABLE_WRITE``. They are followed by refused writes of ``ID`` and
       ``TABLE_READ``, strobe 0x3 on ``CLIP_LIMIT`` and 0xE on
       ``CNT_FRAME_CHANNEL``, the unused word 0x00FFC, the unmapped
       addresses 0x01000 and 0x90500, a loaded quiescent window word and
       ``TABLE_COMMIT``. Every read returns the value before or after the
       write with the documented response, an SLVERR read returns zero, and
       a read after the write response returns the value after it.
   * - regs_meet_window_load
     - Channel 141 loaded 22 times through the ring, two sets at once in
       every fourth round, under input at one beat a cycle, while one
       quiescent word of each of its four rows and its shift table word are
       read back to back. The sets differ in every word read. Each read must
       answer OKAY with the word of one of the channel's sets, no word may
       go back to an older set, and every word must read the newest set once
       ``RING_HEAD`` equals ``RING_TAIL`` with ``RING_STATUS.BUSY`` low.
       The output is bit-exact with one set per channel and spectrum, and at
       least one read must see its word change while the load is under way.
   * - regs_meet_window_solver
     - Channel 200 is mapped to slot 2 and carries, in the slot's first
       window, samples of +-90 on one input k (by seed) alone, with input at
       one beat a cycle throughout, so the solve with one column, alpha 4 and
       tolerance 0 gives Q = e_k. From four spectra before the close to three
       spectra after the commit, reads run back to back over two words of
       each beam in bank 1 (input k and one input of another row), the bank 1
       shift word, one element of each stored word of warm-start column 0
       (element k among them), and four words that nothing writes (two in
       bank 0, the bank 0 shift word and one element of warm-start column 1).
       A run of the same stimulus without the reads, forked four spectra
       before the close, gives the cycle of the ``SOLVE_DONE`` interrupt. The
       reads are placed by it on the warm-start words, taken from both ends
       of the column in turn, from 400 cycles before it to 40 after, and on
       bank 1 and its shift word for the 2,000 cycles after that. Every read
       must answer OKAY within 1,024 cycles with the word before the solve or
       the word after it, no word may read the old value after the new one,
       and the words that nothing writes must keep theirs. Afterwards bank 1
       must equal the quiescent set with input k zeroed, its shift word the
       channel's, and warm-start column 0 must be zero except element k of
       unit magnitude (within 1%). In bank 1 and in warm-start column 0, at
       least one read must return an old word after another word of the same
       window has returned its new one. The interrupt cycle, the first
       spectrum on bank 1, a hash of every output beat, ``SLOT_RESULT``
       (valid, rank 1, eight iterations, column 0 kept), ``SLOT_STATUS`` and
       the commit and outcome counters must equal those of the run without
       the reads, and the output is bit-exact against the model.
   * - regs_meet_table_pending
     - Slots 3, 6 and 9 active, then in mid spectrum a shadow write and a
       commit. Behind the pending commit, channel 20 is moved from slot 6 to
       7, channel 50 is mapped to slot 6 (free in the shadow, still active
       for channel 20), channel 60 is mapped to slot 12 (taken in the
       pending shadow only, so rejected), channel 30 is unmapped and mapped
       back, channel 10 is rewritten unchanged, and GO is written a second
       time, followed by a write with GO clear. Until the next boundary the active
       table, the generations and ``PENDING`` are unchanged and the shadow
       holds every accepted write. That boundary applies the shadow once
       and remaps slots 6, 7 and 12 only, ``PENDING`` falls, and a later
       write without a commit stays in the shadow over two boundaries until
       its own commit.
   * - regs_write_at_boundary
     - Writes placed to take effect one cycle before, in and one cycle after
       the cycle in which a boundary's sos beat is accepted, three of each
       kind. ``CONTROL.ENABLE`` is set while the schedule is stopped and
       cleared at the boundary that sets slot 1's first start mark, 32 spectra
       after the restart. ``N_INT`` is changed while the schedule runs.
       ``TABLE_COMMIT`` applies a changed shadow with slot 0's window open, and
       ``TABLE_WRITE`` maps a channel while a commit is pending. Each write has
       AW and W in one cycle, and its handshake and ``s_axil_bvalid`` cycles
       must be those the interface document gives, with the sos beat held to
       its planned cycle. The covariance model takes each write before or after
       that boundary as the interface document gives it (section Where requests
       meet), and the statistics record of every boundary must match the
       model's ``SPECTRUM`` and slot fields (marks, ``WINDOW_OPEN``, ``SHORT``,
       ``MAPPED``, ``CHANNEL``, ``GEN``). The counters are read against the
       model at the end. Spectra are cut after channel 0 and each sos waits 400
       cycles after the beat before it. No half is handed over, so the clear
       that takes effect one cycle after its boundary leaves slot 1's start
       mark pending, and the next restart must clear it.
   * - schedule_restart_after_start
     - ``CONTROL.ENABLE`` restarts the schedule at boundary 4, which sets slot
       0's start mark, and an ``N_INT`` write of 1056 restarts it again at
       boundary 5, where the half carrying that mark is handed over. Slot 0
       is mapped and exported, and every spectrum is whole. The model must
       close slot 0's first window of the new schedule over spectra 0 to 1055
       with 1,056 snapshots, as the specification opens it (section Snapshots
       and windows), the export record must match the model's, and the
       statistics records up to boundary 19 must match its marks.
       Records stop before the close, so that none is on the bus when the
       export is due.
   * - regs_meet_stale_slots
     - Slot 0 alone mapped under ``STALE_LIMIT`` 1, with only the three
       spectra around each of its closes whole and the others cut after
       channel 0. Slot 0 is moved between two channels inside every window, so
       each close is short and a stale event of slot 0. The collision sweep
       above is carried out on ``STALE_SLOTS`` bit 0 (arrival by a search over
       read offsets, which the ``irq`` rise with ``STALE`` enabled must
       match) and then on ``IRQ_STATUS.STALE``. The moves then stop, each
       window of zero samples is solved, and the sweep is carried out on
       ``IRQ_STATUS.SOLVE_DONE``. ``STALE_SLOTS`` never shows another slot,
       and ``CNT_OUTCOME_SHORT``, ``CNT_STALE_EVENTS``,
       ``CNT_OUTCOME_SOLVED`` and ``CNT_SOLVES_DONE`` equal the number of
       closes of each kind.
   * - regs_meet_table_reject
     - A rejected ``TABLE_WRITE`` (a second channel on slot 9) and a write of
       one to ``TABLE_STATUS.REJECT``, in both orders, with REJECT clear
       before a rejection and set before a clear. The port is driven pin by
       pin, so the second write's address and data are offered while the
       first is in flight, each from cycle 0 to 8 after the first write
       starts and never before the first's half on the same channel is
       taken. The first write's halves are skewed by up to two cycles either
       way, and its response is taken at once or held three cycles. The
       first response must rise 6 cycles (``TABLE_WRITE``) or 4 cycles after
       its later half, both responses must be OKAY, and the second must rise
       only after the first is taken. REJECT must then read clear after a
       clear that followed the rejection and set after a rejection that
       followed the clear, and the rejected channel must stay unmapped in the
       shadow. The offsets at which the second write's later half was taken
       are logged.
   * - window_wait_whole_spectra
     - Slots 0 to 31 are mapped to 32 channels in a row (first channel by
       seed), each loaded with a set for which one interferer on an input k
       (by seed) gives Q = e_k, and 12 other channels are loaded with random
       sets. One column and two iterations are solved. Until slot 31's first
       close only every 16th spectrum and the 12 spectra from each close on
       are whole, and the others are cut after channel 0. Every slot must be
       on projected bank 1 after its first close. Then, with whole spectra,
       96 spectra at one beat a cycle, 48 at two beats in every three cycles
       and 48 at 2/3 random duty run while the other channels are loaded
       through the ring and the second round of closes solves and commits
       slots 0 to 5 into bank 0. Window reads are issued at random times
       into all five windows, and a quarter of the spectra also get a read of
       projected bank 1 placed 0 to 23 cycles after the first beat of the
       run is offered. Each read must be answered 6 cycles after its address
       handshake plus at most the longest wait of its window (interface
       document, section Where requests meet), and each register read 4
       cycles after. Quiescent and shift table words must hold one of the
       channel's sets and never go back, bank 1 and its shift words the
       projection and the channel's shift, bank 0 the same once it has read
       so, and warm-start column 0 a unit element k and zeros. At least 200
       reads of each window are required, more than 32 commits must have
       applied, and the output is bit-exact with every run channel on its
       projected set at the end. The longest latency of each window is
       printed as a measured target.
   * - window_wait_cut_spectra
     - One channel loaded, then 6,000 beats of channel 0 with sos at one
       beat a cycle. In that run a shift table read, a ``STATUS`` read, a
       quiescent read of an input from 0 to 7, a ``STATUS`` read, a second
       read of each word and a last ``STATUS`` read are issued back to back.
       Each window read must be answered SLVERR with zero data 518 cycles
       (6 + 512) after its address handshake, and each ``STATUS`` read OKAY
       4 cycles after its own. After the run two whole spectra follow, and
       both words must read back OKAY with the loaded values within 9
       cycles. ``CNT_FRAME_EARLY_SOS`` must equal the model's count.
   * - window_wait_cut_projected
     - Channel 0 is loaded with a set for which one interferer on an input k
       (by seed) gives Q = e_k, mapped to slot 0 and solved with one column
       and two iterations. In its first window only every 16th spectrum is
       whole and the others are cut after channel 0, and every spectrum after
       the window is whole until slot 0 is on projected bank 1. Then 2,500
       spectra cut after channel 0 run at one beat a cycle, so every channel
       they carry is on projected weights. In that run two reads of bank 1
       must each answer SLVERR with zero data 518 cycles after the address
       handshake, and a ``STATUS`` read between them OKAY 4 cycles after its
       own. After the run and two whole spectra, a bank 1 word of input k
       must read zero within 135 cycles and the bank 1 shift word the loaded
       shift. The output is bit-exact, ends on the projected set with no
       drop, and ``CNT_FRAME_EARLY_SOS`` equals the model's count.
   * - window_warm_after_remap
     - Channel 0 is solved onto projected bank 1 as in
       window_wait_cut_projected. Warm-start column 0 of slot 0 must read a
       unit element k and zeros, and all four columns are recorded. The
       schedule is then stopped and slot 0 moved to another channel, which
       clears its warm start (solver unit document, section Warm start).
       Once the move has applied, every recorded word must read unchanged.
       Outputs are not checked after the move.
   * - window_timeout_irq
     - One channel loaded, then beats of channel 0 with sos at one beat a
       cycle until the last read below. With ``WINDOW_TIMEOUT`` alone
       enabled, reads of 0x01000, of the unused word 0x00FFC, of the gap at
       0x90500 and of 0xA4000 must answer SLVERR with zero data, a bank shift
       read OKAY 6 cycles after its handshake, and a warm-start read and a
       quiescent read of an input from 8 to 31 OKAY before the wait limit,
       the quiescent word with its loaded value. Each must leave the bit
       clear and ``irq`` low. A shift table read with the bit masked and a
       quiescent read of an input from 0 to 7 with it enabled must each
       answer SLVERR with zero data 518 cycles after the handshake, and an
       ``IRQ_STATUS`` read whose handshake is in the cycle after the SLVERR
       is taken must show the bit. While masked, ``irq`` must stay low. It
       must rise in the cycle after the response to the enable write, stay
       high through writes of zero and of every other bit, and fall in the
       cycle after the response to a write of one. With the bit enabled,
       ``irq`` must rise once for the timeout, 520 cycles after the
       handshake, because the interface document places the event in the
       cycle in which the SLVERR rises (section Interrupts). A warm-start
       read behind the timeout must answer within 7 cycles. The clear of the
       collision sweep above is then carried out at every offset from three
       cycles before to three after that cycle, each on a further shift table
       timeout, and ``irq`` must follow the bit after each. Last, a quiescent read is held 470 cycles by the
       run, which then ends, and it must answer OKAY with its word before
       the limit and leave the bit clear. After two whole spectra both words
       read back OKAY with the bit still clear, and ``CNT_FRAME_EARLY_SOS``
       must equal the model's count.
   * - window_read_response_held
     - One channel loaded, the input idle and ``s_axil_rready`` high in 30%
       of cycles at random. Each of 80 reads of the channel's quiescent and
       shift words, bank shift words and warm-start words must rise 6 cycles
       after its handshake plus at most its window's longest wait, OKAY and
       with the loaded value where there is one. Then, with sos in every
       cycle and ``s_axil_rready`` low, a shift table read must rise with
       SLVERR and zero data 518 cycles after its handshake and stay 40
       cycles until ``s_axil_rready`` returns, and ``IRQ_STATUS`` read after
       it must show WINDOW_TIMEOUT. After the run and two whole spectra a
       quiescent read under random ``s_axil_rready`` must return the loaded
       word. A monitor requires every response that waits for
       ``s_axil_rready`` to stay valid with its data and response unchanged.
   * - window_read_ignored_bits
     - One channel loaded. The first and last word of every memory window,
       six random words of each and the channel's quiescent and shift words
       are read aligned, then at byte offsets 1 to 3 with ARPROT 0 and with a
       random nonzero ARPROT, and at offset 0 with that ARPROT. Every read
       must answer OKAY with the word of the aligned read, and the channel's
       two words must hold their loaded values.

The three collision tests above, the four tests from
host_write_behind_response to reset_clears_table, regs_write_at_boundary and
schedule_restart_after_start are in ``dv/tb/tests_host_gaps.cpp``, together
with weight_ignored_bits,
export_period_two, solver_params_sampled, stale_revert_projected,
stats_aw_timeout_zero, stats_period_rewrite_same and schedule_stop_restart.

Where the documents leave a choice, these tests assume the following.

* A half is held from the cycle after its handshake or from the handshake
  cycle itself, so a write response 3 or 4 cycles after the later half is
  accepted, provided it is the same for every order and skew.
* The word read from a memory window of a store that was never written is not
  checked, only its OKAY response.
* The upper 32 bits of the 64-bit word that carries a weight set's shift word
  are ignored, as the bits of a weight word outside its two 12-bit fields are.
* Whether an ``N_INT`` or ``SOLVER_COLUMNS`` write is legal is judged on the
  listed field alone, because unlisted bits are ignored on write
  (regs_unlisted_bits_checked).

The five tests from regs_meet_read_write on and regs_meet_table_reject are
in ``dv/tb/tests_reg_meet.cpp``, and the window_wait tests,
window_warm_after_remap, window_timeout_irq and the two window_read tests are
in ``dv/tb/tests_window_wait.cpp``.
regs_meet_window_solver allows each memory window read 1,024 cycles, one
spectrum at one beat a cycle, which is more than the longest waits that the
interface document gives. Where the interface document gives no outcome, the
tests assume that a second channel on a slot is looked for in the shadow, so a
slot freed in the shadow can be mapped while the active table still holds it.

No top-level test runs a counter to 2^32 - 1, so the unit testbench
``dv/unit/regs_edges/tb_qh_regs_edges.sv`` drives ``qh_ingest_clip``,
``qh_regs_events`` and ``qh_regs_axil`` alone for 40,000 cycles with a reset
halfway. Every few thousand cycles it places some clip and event counters
within 40 counts of saturation by hierarchical assignment, and it checks every
counter, its read port and its record pairs in every cycle against its own
model of the counter rules of the interface document. Events arrive at
random, with clears, ``IRQ_STATUS`` and ``STALE_SLOTS`` writes often in the
cycle of an event. The host port is driven with random valids and ready
signals, a responder answers writes one cycle and reads two cycles after the
command. The bench checks the ready signals and the order of the commands,
a write command two cycles after the later half is accepted or after the
previous response is taken, whichever is later, each response four cycles
after its handshake when nothing waits ahead of it, and that a response holds
its code and data until it is taken. The run must reach
saturated counters, clears on an event, writes behind a waiting response and
100 reads. It is run by ``make build/unit/regs_edges/passed``.

The same bench drives a second instance, ``qh_regs_control`` with its bound
checker, through its own host port, with the other units quiet and a model of
each memory that answers a request 3 + d cycles after it, d being set for each
read. Directed reads cover a memory that answers 600 cycles late, a register
read and a warm-start Q read issued right behind it, a second read of the
same window that must wait for the late answer and return its own word, waits
of 511 and 512 cycles, a late answer that arrives from two cycles before a new
read's handshake to two cycles after it, a held read that reaches the limit
before the late answer arrives, and a late answer still owed at the reset.
Random reads of both windows, of registers and of unmapped addresses follow
on both sides of the reset, with waits of 0 to 3, up to 40, 506 to 518 and
592 to 712 cycles. A monitor checks every memory request (its address, that
nothing is owed and the cycle in which it is due) and every response (its
cycle, code and data) against the memory map and the wait limit of the
interface document (section Where requests meet). The run must see late
answers, held reads, an answer at the limit and one a cycle before it, and a
late answer in the handshake cycle and in the cycle after it.

The same port also writes ``IRQ_STATUS`` and ``IRQ_ENABLE``, and the monitor
keeps a model of both and of ``irq`` under the rules of the interface document
(section Interrupts), against which it checks ``IRQ_STATUS`` and ``irq`` in
every cycle and every read of the two registers. Directed steps check that
WINDOW_TIMEOUT is not set by answered reads of either window or by SLVERR reads
of the window gap, an unused register word and an address outside the map,
that a read issued right after a timed-out answer sees it, that a write of the
other bits leaves it and a write of one clears it, and that ``irq`` follows it
only while it is enabled. A write of one is placed to take effect a cycle
before, in and a cycle after the cycle in which the timed-out answer rises, and
the bit must stay set in the first two cases and be clear in the third. The
random reads then run beside random writes of the two registers. The run must
reach 40 such writes and 10 rises of ``irq``.

Reset by port
~~~~~~~~~~~~~

The block has one clock and one reset, so every reset is a whole-block reset.
The testbench checks every valid and ready output from the second reset cycle
on in every test. The table names, for each port, the tests that reset the
block with traffic on that port, that check in the first reset cycle that the
port takes no transfer, that keep the port's inputs live on the clock edges in
reset, and that make an access on it in the first cycle after reset and check
the outcome against the interface document (section Reset and the port's own
section).

.. list-table::
   :header-rows: 1
   :widths: 12 25 21 21 21

   * - port
     - reset in mid-traffic
     - no transfer in the first reset cycle
     - inputs live in reset
     - access in the first cycle after reset
   * - ``s_axis``
     - reset_mid_traffic, reset_each_port_first_cycle, reset_stream_backpressure,
       reset_live_inputs, reset_live_mid_traffic
     - reset_each_port_first_cycle, reset_stream_backpressure,
       reset_live_inputs, reset_live_mid_traffic
     - reset_live_inputs, reset_live_mid_traffic
     - reset_mid_traffic and reset_each_port_first_cycle (an sos beat),
       reset_stream_backpressure (a beat inside a spectrum),
       reset_live_inputs (both), reset_live_mid_traffic (a beat inside a
       spectrum)
   * - ``m_axis``
     - reset_mid_traffic, reset_each_port_first_cycle, reset_stream_backpressure,
       reset_live_inputs, reset_live_mid_traffic
     - reset_each_port_first_cycle, reset_stream_backpressure,
       reset_live_inputs, reset_live_mid_traffic
     - reset_live_inputs, reset_live_mid_traffic
     - reset_each_port_first_cycle, reset_stream_backpressure,
       reset_live_inputs, reset_live_mid_traffic
   * - ``s_axil`` write
     - reset_each_port_first_cycle, reset_host_port_in_flight
     - reset_each_port_first_cycle, reset_host_port_in_flight,
       reset_live_inputs, reset_live_mid_traffic
     - reset_live_inputs, reset_live_mid_traffic
     - reset_mid_traffic, reset_each_port_first_cycle, stats_reset_mid_record,
       reset_host_port_in_flight, reset_live_inputs, reset_live_mid_traffic
   * - ``s_axil`` read
     - reset_mid_traffic, reset_each_port_first_cycle, reset_host_port_in_flight,
       reset_live_mid_traffic
     - reset_each_port_first_cycle, reset_host_port_in_flight,
       reset_live_inputs, reset_live_mid_traffic
     - reset_live_inputs, reset_live_mid_traffic
     - reset_mid_traffic, reset_each_port_first_cycle, stats_reset_mid_record,
       reset_host_port_in_flight, reset_live_inputs, reset_live_mid_traffic
   * - ``m_axi`` read (weight loads)
     - reset_mid_traffic, reset_each_port_first_cycle, reset_load_address_held,
       reset_load_descriptor_owed, reset_load_data_owed,
       reset_load_data_offered, reset_live_mid_traffic
     - reset_each_port_first_cycle, reset_load_address_held,
       reset_load_descriptor_owed, reset_load_data_owed,
       reset_load_data_offered, reset_live_inputs, reset_live_mid_traffic
     - reset_live_inputs, reset_live_mid_traffic
     - reset_load_address_held, reset_load_descriptor_owed,
       reset_load_data_owed, reset_load_data_offered
   * - ``m_axi`` write (records)
     - stats_reset_mid_record, reset_export_address_held,
       reset_export_data_part_way, reset_export_data_part_way_2_cycles,
       reset_export_responses_owed, reset_live_mid_traffic
     - reset_export_address_held, reset_export_data_part_way,
       reset_export_data_part_way_2_cycles, reset_export_responses_owed,
       reset_live_inputs, reset_live_mid_traffic
     - reset_live_inputs, reset_live_mid_traffic
     - reset_export_address_held, reset_export_data_part_way,
       reset_export_data_part_way_2_cycles, reset_export_responses_owed
   * - ``irq``
     - irq_low_in_reset, reset_stream_backpressure, reset_live_inputs
     - irq_low_in_reset
     - no inputs
     - reset_mid_traffic, irq_low_in_reset, reset_stream_backpressure,
       reset_live_inputs, reset_live_mid_traffic

The tests below are in ``dv/tb/tests_reset.cpp``. In those of the first four
rows, the first reset cycle is evaluated before its clock edge twice, once with
the inputs of the cycle before, as a source reset by the same ``rst_n`` would
still drive them, and once with every valid and ready input high. No valid or
ready output may be high in either. The two tests with live inputs instead
drive every input themselves in every reset cycle, clock edges included, and
check the outputs of each. The first cycle after reset is then checked, and
each test ends with the block working again, with its output bit-exact against
the model.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - test
     - checks
   * - reset_host_port_in_flight
     - Six resets of 1 to 3 cycles, each falling 1 to 6 cycles after the
       handshakes of a write (``CLIP_LIMIT``, ``TABLE_WRITE``,
       ``STALE_LIMIT``, ``IRQ_ENABLE`` or ``N_INT``) and of a read (``ID``, a
       loaded quiescent word or a bank shift word), under input at one beat a
       cycle. In the first cycle after reset, AW and W (together, AW alone or
       W alone) and AR must be taken where the case makes them, with no
       response valid. The write response must rise 4 cycles after the later
       half, with SLVERR for a write of ``ID``, a register read must answer
       after 4 cycles, an unmapped read with SLVERR and zero data, a
       quiescent read after 6 to 9 cycles and a bank shift read after 6, each
       with the word it held before the reset. A case without a first-cycle
       access must see no response. The write in flight at the reset must be
       lost, with its register at its reset value and the shadow table entry
       unmapped.
   * - reset_stream_backpressure
     - Channels loaded, ``DROP`` and ``FRAME_ERROR`` interrupts enabled, input
       at one beat a cycle and output ready held low or at half duty, until
       spectra have been dropped and ``irq`` is high. The reset (1 or 3
       cycles) falls inside the fourth spectrum with an output beat offered.
       From the first cycle after reset the rest of the cut spectrum is
       offered, then two whole spectra. The first beat must be taken in that
       cycle with ``m_axis_tvalid`` low, and the beats before the sos must be
       discarded without a framing error. Exactly the two whole spectra must
       come out, bit-exact on unloaded channels and with no drop or error
       flag, and ``irq`` must stay low. The framing, drop and abort counters
       and ``IRQ_STATUS`` must read zero and ``CNT_SPECTRA_SENT`` 2. A new
       load and two more spectra follow.
   * - reset_load_address_held, reset_load_descriptor_owed, reset_load_data_owed, reset_load_data_offered
     - A load of channel 9 under input at one beat a cycle, caught by a reset
       of 1, 2, 1 or 4 cycles with its descriptor address held by
       ``m_axi_arready`` low, with the descriptor data owed, with the weight
       data owed part way through the set, or with a weight beat offered in
       the cycle before the reset. In the first cycle after reset a write of
       ``RING_BASE_LO`` and a read of ``RING_STATUS`` (zero) must be taken
       with every ``m_axi`` valid low. With the ring off no read burst may
       follow, the ring registers and ``CNT_WEIGHT_GROUPS``,
       ``CNT_RING_ERRORS`` and ``IRQ_STATUS`` must read as after reset, a
       channel loaded before the reset must keep its words in the quiescent
       window, and channel 9 must stay unloaded. A ring at a new base must
       then read descriptor 0 first and load channel 9.
   * - reset_export_address_held, reset_export_data_part_way, reset_export_data_part_way_2_cycles, reset_export_responses_owed
     - Slot 0 alone exported with every slot unmapped, so its first record
       is written in spectrum 1024, and filler spectra cut after channel 0.
       The record is caught by a reset of 2, 1, 2 or 3 cycles with its first
       address held by ``m_axi_awready`` low, with write data part way
       through the record under 70% write-ready stalls, or with every write
       response held back. In the first cycle after reset a write of
       ``EXPORT_BASE_LO`` to a new base and a read of ``CNT_EXPORT_DONE``
       (zero) must be taken with every ``m_axi`` valid low, and the export
       registers and counters must read as after reset. No write address
       or data may be offered before the next record is due, and none ever in
       the old record range. The schedule is then run again to slot 0's first
       close, and one complete record must be written at the new base, with
       sequence number 0, equal to the covariance model's.
   * - reset_live_inputs
     - Resets of 1, 2 and 16 cycles, each inside the second of two spectra
       at one beat a cycle with a channel error between them, so ``irq`` is
       high, with channel 3 loaded, output ready at half duty and
       ``IRQ_ENABLE``, ``CLIP_LIMIT``, ``AW_TIMEOUT`` and ``N_INT`` away from
       their reset values. In every reset cycle ``s_axis_tvalid`` is high
       with random data and user bits (sos with channel 0 in half the
       cycles), the AXI4-Lite AW, W and AR valids are high, each write aimed
       at one of 13 registers with a value away from its reset value, and
       ``m_axis_tready``, ``s_axil_bready``, ``s_axil_rready``,
       ``m_axi_awready``, ``m_axi_wready``, ``m_axi_arready``,
       ``m_axi_bvalid`` and ``m_axi_rvalid`` toggle at random with random
       IDs, responses and data. Every one of them is high in the first reset
       cycle. Every valid and ready output must be low in every reset cycle,
       and ``irq`` from the second on. The run after reset is given below.
   * - reset_live_mid_traffic
     - Channel 3 loaded and slot 0 exported as in the export tests above.
       Resets of 1 and 16 cycles with the same live inputs fall while the
       record is part way through its bursts (write-ready stalls 50%, read
       data 50%, write responses 30%), a load of channel 9 has taken 3 to 62
       of its 131 read beats, a quiescent read of channel 3 has been taken
       and not answered, and the input runs at one beat a cycle. The same run
       after reset follows, and channel 3's quiescent word must still read as
       loaded.

After a reset with live inputs, the input offers the rest of a spectrum from
the first cycle (an sos beat after the reset of one cycle in
reset_live_inputs), output ready is random at 80% and every ``m_axi`` channel
stalls at 30%. In the first cycle the input beat, a write of
``SOLVER_MAX_ITER`` and a read of ``ID`` must be taken with ``m_axis_tvalid``,
``irq`` and every ``m_axi`` valid low, and both must be answered OKAY 4 cycles
later. No write offered in reset may have taken effect, so each of the 13
registers must read its reset value, and ``TABLE_STATUS``, ``STATUS``,
``RING_HEAD``, ``RING_STATUS`` and both entries of channel 5 must read zero.
The beats before the first sos must be discarded without an error, two
spectra must come out bit-exact on unloaded channels, and no read burst may
be issued with the ring off. A ring at a new base must then read descriptor 0
first and load channel 9, and two more spectra must match on it. The framing,
drop, abort, ring error, export, write error, statistics and ACM overrun
counters and ``IRQ_STATUS`` must read zero, ``CNT_SPECTRA_SENT`` 4 and
``CNT_WEIGHT_GROUPS`` 1, with no ``m_axi`` write, no flagged output beat and
``irq`` low throughout.

Where the documents leave a choice, these tests assume the following.

* On ``m_axi`` the block is the master, so the access in the first cycle
  after reset is the host's write of that port's base register, with every
  ``m_axi`` valid low in that cycle, followed by the port's first burst at the
  new base. ``m_axi_rready`` is low in that cycle while no read is
  outstanding, which AXI4 allows, and no test requires it high.
* A reset of one cycle is enough, since the interface document gives no
  shortest reset.
* With live inputs the AXI4-Lite valids stay high from the last reset cycle
  into the first cycle after it, where the interface document has every port
  accept a transfer. The ``m_axi`` responses after reset come from a slave
  reset with the block, because the document asks for the interconnect to be
  reset with it, so what the block does with a response offered without a
  request is not tested.
* ``irq`` is checked from the second reset cycle on, since the document makes
  it low from the first clock edge with ``rst_n`` low. The data and payload
  outputs are not checked in reset, because the document gives no value for
  them.

Statistics records and active bank
----------------------------------

The statistics model (``dv/model/qh_model_stats.h``) packs and unpacks the
159-beat record and keeps the register state that a record copies as a list
of changes. Each change carries the first and the last cycle in which it can
reach its register, because the interface document gives a cycle count for
some events only. The state at a boundary is taken twice, once with the
changes certain by then and once with those possible by then, and a field
whose two values differ is left open. A strict test fails on an open field
unless the change is the solver's (a solve finishing, or a discarded commit,
whose cycle depends on the solver's run time).

=========================================== ================================== ===================================
change                                      reaches its register               taken from
=========================================== ================================== ===================================
framing error, clipped sample               2 cycles after its beat            the accepted beats
spectrum sent, aborted, dropped             1 to 64 cycles after its last      the accepted beats and the output
                                            beat, aborting beat or channel 0   check's dropped spectra
                                            beat 3
close outcome, ``LAST_OUTCOME``,            1 to 1,400 cycles after the        the covariance model's closes
``FAIL_COUNT`` raised, ``SOLVING`` set      hand-over that carries the close
marks, ``WINDOW_OPEN``, ``SHORT``,          in the boundary cycle              the covariance model after each
``MAPPED``, ``GEN``, ``CHANNEL``,                                              boundary
``SPECTRUM``, and a remap clearing
``USE_PROJECTED`` and ``FAIL_COUNT``
commit: ``USE_PROJECTED``, ``ACTIVE_BANK``  in the boundary cycle              the first output spectrum on the
                                                                               read-back bank
commit: ``CNT_COMMITS_APPLIED``,            1 to 64 cycles after the boundary  as above
``FAIL_COUNT`` and ``SOLVING`` cleared
solve finished: ``CNT_SOLVES_DONE``,        from the hand-over to the commit   the solved closes
``SLOT_RESULT``, lambdas, sigma^2           boundary
record done, write error                    1 to 64 cycles after the last      the AXI4 memory
                                            write response
statistics record skipped                   from the due boundary, or from a   the due boundaries and the masked
                                            masked header's address, to 64     header bursts
                                            cycles after
=========================================== ================================== ===================================

A record is due at every ``STATS_PERIOD``-th boundary counted from the cycle
in which the write takes effect, taken as the cycle before ``s_axil_bvalid``
rises. The bench (``dv/tb/stats_bench.h``) assembles records from the bursts
at ``STATS_BASE`` and matches each to the latest due boundary before its
header address, or a masked header to the earliest one left. It checks
bursts of 16 beats in order with the last of 15, every strobe on, a masked
header burst with no burst after it, and no record of either kind starting
on the write channel before the previous one's last response. SEQUENCE must
count the records started since reset. A stimulus for a strict test holds
every sos beat until 64 cycles after the previous accepted beat, so that the
output events of a spectrum settle before the next boundary.

Solver fields are held to rules rather than values. Without VALID the slot's
result and values are zero. With it, KEPT lies within ``SOLVER_COLUMNS``,
RANK is at most the number of kept columns, a column not kept reads 0.0,
every value is a binary32 with its low six fraction bits clear and is neither
infinite nor subnormal, and RANK equals the number of kept lambdas above
alpha sigma^2 unless one lies within 2^-10 of that threshold. A slot's values
change only when one of its solves finishes, in the same record as
``CNT_SOLVES_DONE``, and the last record's ``SLOT_RESULT`` equals the one read
over AXI4-Lite after the run. ``qh_projector.py lambdas`` compares a record
with ``numpy.linalg.eigh`` of the window's exact sums from the covariance
model.

============================================ =====================================
check against eigh                           bound
============================================ =====================================
RANK, under the same rule with the           equal, unless an eigenvalue lies
programmed columns and alpha                 within a factor of 2 of the threshold
kept lambdas within the reference rank,      2^-7 of the eigenvalue
in descending order
every kept lambda                            between the smallest eigenvalue less
                                             2^-12 of the largest, and the largest
                                             plus 2^-7
sigma^2 against (trace - sum of the kept     2^-13 of trace / (32 - d)
lambdas) / (32 - d) from the record
sigma^2 against the least that orthonormal   the same tolerance
kept columns allow (Ky Fan)
============================================ =====================================

A window of noise alone is checked with ``--noise``, which leaves out the
bound on kept lambdas within the reference rank, because columns whose
eigenvalues lie close together seldom settle on eigenvectors in eight
iterations (in cov_stagger_1024 the kept lambdas came out up to 5% below the
eigenvalues). cov_stagger_1024 and cov_stagger_1056 check their windows this
way, with alpha 0 as after reset.

``qh_ref_selftest.py`` also feeds the check values made from eigh, which must
pass, and the same values with lambda 0 moved by 5% or the rank raised by one,
which must fail.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - test
     - checks
   * - stats_model_layout
     - The record layout, the status word, the reserved bits and the solver
       float rule on hand-worked values, and the bounds of the change list.
   * - stats_model_reads
     - The run of ``stats_record_traffic`` without records, with about 30,000
       reads of every counter that existed before the statistics writer,
       every clip counter and five slot status words, each against the model
       at its handshake cycle. It checks the model on the design as it stands.
   * - stats_record_traffic
     - Slots 0 to 2 on channels 77, 140 and 200 with the inr25, near_pair and
       four scenarios at the nominal rate, every framing error kind, clips on
       channel 5, output ready low for six spectra, a write error on a record
       burst and covariance export of the three slots. A record every fourth
       spectrum, two spectra away from every close, about 280 records in all,
       each compared field by field and strict. Each slot's lambdas against
       eigh, ``SLOT_RESULT`` against the last record, and the statistics
       counters at the end.
   * - stats_export_collisions
     - Every slot unmapped and exported, and every spectrum aborted after
       channel 0 except the one that carries each close, so that every close
       comes alone after its hand-over and the record due at the early sos
       after the hand-over meets its export. In the first round that sos
       comes 2,000 cycles on, both records are written, and each slot's export
       header address is found. In the second the sos comes from 12 cycles
       before that address to 3 after it, no earlier than 4 cycles after the
       hand-over. Every close must give exactly one of the two records, the
       same one wherever the sos stands the same number of cycles from the
       header address, and the covariance record from one point on. Then
       ``STATS_PERIOD`` 1 with a boundary 40 cycles after a due one (skipped
       while the record is on the bus), and ``STATS_PERIOD`` 0 (no record).
       The counters of both kinds must equal the records.
   * - export_due_after_response
     - The last write response of a record is held and given from 2 cycles
       before the next record comes due to 2 cycles after, the offsets in
       random order. A record is done in the cycle its last response arrives,
       so the next record must be written when that response comes in its due
       cycle or earlier and skipped and counted when it comes later. Ten pairs
       of statistics records at ``STATS_PERIOD`` 1 run first, each offset
       twice, with each due sos placed exactly 700 cycles after the one
       before. Then
       every slot is unmapped and exported, spectra are cut as in
       stats_export_collisions, and ``STATS_PERIOD`` 32 puts one due sos after
       each hand-over. The test finds each header address from the hand-over
       and takes a close's due cycle as that of the statistics sos that it
       meets in one cycle, where the covariance record wins, from a sweep of
       that sos across the close. It then holds a covariance record's
       response against the next due sos, and a statistics or covariance
       record's response against the next close, each offset once. Every
       record is checked against the models, together with the written and
       skipped records of both kinds and all counters. The test is in
       ``dv/tb/tests_export_ring.cpp`` and simulates about 260,000 cycles.
   * - stats_aw_timeout
     - ``AW_TIMEOUT`` 64 and ``awready`` held for 40, 200 and 3,000 cycles
       from three due boundaries. The first record is written, the other two
       send their header burst with strobes off and a correct WLAST and no
       further burst, use up a sequence number and are counted as skipped.
   * - stats_aw_timeout_zero
     - ``AW_TIMEOUT`` 0, which disables the timeout (host memory master unit
       document, section Write side), and ``awready`` held for 3,000, 1,500
       and 200 cycles from three due boundaries: every record waits for its
       address and is written whole, and none is masked or skipped.
   * - stats_period_change
     - No record out of reset, period 4, then period 3 taking effect in the
       cycle of a boundary that period 4 makes due (no record there, the next
       two boundaries later), and period 5 taking effect one cycle after a
       boundary that period 3 makes due (a record there, the new count from the
       next one). Period 0 while a record is on the bus finishes that record.
   * - stats_period_rewrite_same
     - Period 4 from boundary 10, then 4 written again before boundary 19: records at 13 and 17, then 22, 26 and 30, because the rewrite restarts the count.
   * - schedule_stop_restart
     - Every slot unmapped and exported, a record every eighth spectrum. The schedule is enabled at boundary 20, ``N_INT`` 1024 is written again at 520, ``CONTROL.ENABLE`` is cleared at 1020 with every window open and set again at 1100. SPECTRUM is 0 before the first restart, counts from it, holds 999 while stopped and counts again from the restart. No close, outcome or export record appears, every record equals the model strictly, and slots 0 to 2 show an open window with no outcome or failure at the end. The four spectra in which the writes fall are whole, and every other spectrum is cut after channel 5 by an early sos. The run reaches the same checks and cover points as the run on whole spectra.
   * - stats_reset_mid_record
     - Reset after three bursts of a record with write stalls. AR, AW and W
       taken in the first cycle after reset, ``STATS_PERIOD`` and the
       statistics counters at zero, no write burst until a period is written,
       and records from sequence 0 after that.
   * - stats_counters_kept
     - Every counter and clip counter read twice in two spectra, between
       records every second spectrum. Records and the final reads, taken
       twice, must equal the model's running totals.
   * - stats_active_bank
     - Slots 0 to 2 with the inr25 scenario. ``SLOT_STATUS`` of slot 0 is read
       around each boundary in the last sampling cycle that must return the
       old bits and six cycles after the boundary, and of slot 1 four cycles
       before the boundary and in the first sampling cycle that must return
       the new bits, the cycle after the boundary. Each commit is so pinned to
       one boundary from both sides. Output ready is low over slot 0's commit,
       which falls in a dropped spectrum, while every spectrum around slot 1's
       is delivered. The output must switch to the read-back bank at exactly
       the commit boundary. At boundary 1092 the table swaps the channels of
       slots 0 and 1 and unmaps slot 2 while slot 2's solve is in flight:
       ``USE_PROJECTED`` falls at that boundary and ``ACTIVE_BANK`` stays, both
       channels are back on quiescent weights from it, and slot 2's commit is
       discarded with its bank unchanged. A record at every boundary. Before
       spectrum 1000 only every 16th spectrum is whole, and the others are
       cut after channel 39, which leaves each record time to finish before
       the next boundary. The run reaches the same checks and cover points as
       the run on whole spectra.
   * - stats_result_capture
     - Slot 0 on channel 77 with the inr25 scenario and a record at every
       boundary, spectra cut as in stats_active_bank. The stream is held
       after the hand-over of the first close. Back-to-back reads of
       ``SLOT_RESULT`` in a forked run, then single reads one cycle apart,
       find the first sampling cycle S that returns the solve. Eight forked
       runs place the next boundary from S - 5 to S + 2. Each record must
       hold the solve's ``SLOT_RESULT``, four lambdas and sigma^2 when its
       boundary is S - 1 or later and all zero before, agree with a
       ``SLOT_RESULT`` read sampling in the cycle after its boundary, and be
       followed by a record and a read that hold the solve. The main run
       places the boundary 200 cycles after S, and its records are checked
       strictly, with the commit boundary taken from the output, its lambdas
       against eigh and ``SLOT_RESULT`` against the last record. The solve's
       values in the forked runs must equal those of the main run.

Where the documents leave a choice, these tests assume the following.

* A solved close does not raise ``FAIL_COUNT``, as the specification states
  in section Solve and commit.
* A commit applied at a boundary shows in ``USE_PROJECTED`` and
  ``ACTIVE_BANK`` of the record taken at that boundary, while
  ``CNT_COMMITS_APPLIED``, the cleared ``FAIL_COUNT`` and the cleared
  ``SOLVING`` show from the next record, because the weight store reports
  the commit in the cycle after the boundary.
* ``CNT_SPECTRA_ABORTED`` counts every abort of an open spectrum. The tests
  keep aborted spectra admitted with at least one channel, so that the other
  readings give the same count.
* A record answered with a write error on one burst is still done.
* A remap leaves ``ACTIVE_BANK`` unchanged.
* Whether a statistics record and a covariance record come due in the same
  cycle cannot be seen at the ports, so the sweep checks one switch and
  exactly one record at every offset.

Pulse blanking
--------------

The covariance model runs the 32 detectors of the specification, section Pulse
blanking, on every complete snapshot of a mapped channel in stream order, with
the parameters sampled at each boundary, and leaves a blanked snapshot out of
its window. The bench writes the blanking registers clear of a boundary and
mirrors each write into the model, and it logs every decision with the cycle in
which the snapshot's beat 3 was accepted. The blanking counters are then held
against the model with the outcome counters, and the export record's status
beat carries the window's blanked count.

Three helpers of ``dv/tb/blank_bench.h`` tie the design's timing to the model.

=============== ===============================================================
helper          use
=============== ===============================================================
counter watch   reads ``CNT_BLANKED`` and ``CNT_BLANK_RESEEDS`` in turn whenever
                the read port is free and, after the run, holds each read
                against the decisions whose beat 3 came at least 8 cycles
                before its address handshake, so every decision is tied to its
                counter event
timed write     a register write whose handshake falls in a planned cycle, so
                that it takes effect three cycles later. Its model side enters
                the event stream just ahead of the first boundary that sees it
                (the effect cycle for the blanking registers, one later for
                ``TABLE_COMMIT``)
timed read      a register read whose address handshake falls in a planned
                cycle
=============== ===============================================================

A test that must place a write or an sos exactly holds the source at an sos,
writes, and releases the sos at a planned cycle. Exact powers come from
vectors with the same sample on every input, so that P = 32 (re^2 + im^2):
S = 800 from (3, 4), 100 S from (30, 40).

The long runs build their channels with the scene lanes (section Scenarios
and reference projector). A DME lane adds pulse pairs at Poisson times, 3.5 us
pulses 12 us apart, and every spectrum of 2.56 us that a pulse overlaps
carries the burst at its full power with a random phase, which is the
specification's picture of a burst filling one to three spectra. A lane that
copies another without its pulses is placed one slot period later, so that its
window holds the same samples. The amplitude budget includes the pulses, so a
40 dB burst beside a 25 dB steady source does not clip.

Tests
~~~~~

The short tests are in ``dv/tb/tests_blank.cpp`` and the long runs in
``dv/tb/tests_blank_long.cpp``. Every short test holds every decision,
accumulator, count and outcome against the model: the export records of its
closes, the three blanking counters and the outcome counters at the end, and
the counter watch through the run. Filler spectra are cut as in the solver
tests.

.. list-table::
   :header-rows: 1
   :widths: 28 62 10

   * - test
     - checks
     - list
   * - blank_last_channel_peak
     - channel 255 on slot 0 alone at one beat a cycle, bursts on 15% of spectra 1 to 199, so every decision arrives after its half has been handed over and the ACM reads the slot's blanked bit at its first row. The window takes all 208 whole spectra as kept or blanked snapshots (Design review, case 24)
     - short
   * - blank_across_overrun
     - 32 slots at one beat a cycle, every other boundary an ACM overrun, hold 0 and bursts on a quarter of the snapshots of spectra 0 to 127 and 992 to 1130. Both a captured burst before a quiet uncaptured snapshot and a captured quiet snapshot before an uncaptured burst must occur in the windows of slots 0 to 3, whose records are exact (Design review, case 24)
     - short
   * - blank_remap_after_beat3
     - slot 0 moved between channel 255 and channel 200, 36 times stronger, at every sixth boundary up to 114, ten times at the boundary right after channel 255's beat 3. Channel 200's first snapshot must seed each time in the model, where a surviving write-back would make it a detection (Design review, case 25)
     - short
   * - blank_restart_same_slot
     - channels 0 and 1 on slots 0 and 1, spectra cut after channel 0 (snapshots of slot 0 four cycles apart) up to 300 and after channel 1 up to 600, with seven swaps of the two slots by a timed ``TABLE_COMMIT`` at the restart one cycle after channel 1's beat 3. The slot that held channel 1 must seed on channel 0 four cycles later (Design review, case 25, and interface document, section Where requests meet)
     - short
   * - blank_param_change_boundary
     - ``THRESHOLD``, ``FLOOR``, ``HOLD``, ``RUN``, ``SHIFT`` and ``ENABLE`` both ways, each written by a timed write taking effect in the cycle of a boundary's sos and, in a second trial, one cycle later, on channel 0 whose snapshot starts there, with channel 255's snapshot in flight. The snapshots of each trial make the two placements decide one snapshot differently, and the model's decision there must be the one its placement gives. ``THRESHOLD`` is then changed between beats 1 and 2 of channel 100, whose snapshot must keep the value of its boundary (Design review, case 25)
     - short
   * - blank_seed_on_burst
     - seeds on a burst of 100 S by an enable, a remap and a re-seed at the run limit, each followed by 12 or 13 snapshots of S and a second burst. The model's detector must give 13 as the fewest kept snapshots at T = 8, as the specification's table does, and the second burst must be kept after 12 and blanked after 13 (Design review, case 23)
     - short
   * - blank_shortest_spectrum_32_slots
     - 32 slots at N_int 1024, whole spectra from 991 at a fixed sos period. Runs forked there with blanking disabled find by binary search the shortest period with no ACM overrun over 68 spectra that include slot 0's close and export. The run then enables blanking with bursts on every slot and goes on at that period through three closes with no ACM overrun (Design review, case 26). Seeds 1 and 2 find 1,138 cycles
     - short
   * - blank_mode_changes
     - three runs from reset. ``ENABLE`` toggled and every field and ``BLANK_LIMIT`` changed inside the windows of two slots. A close spectrum aborted after the slot's snapshot, so the close rides with the next window's start on a burst: the old window closes with its own counts and the new one holds the blanked snapshot alone, while a burst on another slot's close spectrum counts in its closing window. Two windows of bursts alone, 7 with ``BLANK_LIMIT`` 3 (outcome blanked, ``LAST_OUTCOME`` 5) and 8 with ``BLANK_LIMIT`` 8 (solved at rank 0 with no iteration), and an all-zero window whose nonzero close snapshot is a detection from a mean of zero
     - short
   * - blank_reset_mid_burst
     - reset held 16 cycles from beat 2 of a burst snapshot inside a blanked run, ``BLANK_CONTROL`` written and ``BLANK_RUN`` read in the first cycle after it, both taken there. The other registers read their reset values and the counters zero, and a run against a fresh model seeds on its first snapshot
     - short
   * - blank_registers
     - reset values and field masks of the four registers. With channel 2's beat 3 at sos + 11, a burst's counter event reaches ``CNT_BLANKED`` (and, at L = 0, ``CNT_BLANK_RESEEDS``) at sos + 19: reads with their handshake at sos + 18, 19 and 20 and clears taking effect there are held to the counter rules. A statistics record captured clear of every event has FORMAT 2, 161 beats and the counters in beats 158 and 159, the export status beat carries the blanked count, and ``CNT_OUTCOME_BLANKED`` counts the blanked close and is cleared by any value
     - short

Long runs
~~~~~~~~~

The long runs use 4,096-spectrum windows at one beat a cycle, the solver at
four columns, eight iterations and alpha 4, and the reset blanking values
(T = 8, a = 10, H = 1, L = 8) unless a row says otherwise. Suppression is
measured from the committed bank read back over the memory window, as the
worst beam's interferer power over its power with the quiescent weights.
Every run also holds its records, counters and ranks against the model and the
reference projector.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - run
     - figures
   * - blank_dme_one_steady
     - a 25 dB steady source and DME at 40 dB, about 2,700 pairs a second, on slot 0, and the same samples without the pulses on slot 1. Held: rank 1, suppression of the steady source of 40 dB or more, and within 1 dB of slot 1's. After a reset the pulsed lane runs again with blanking disabled, and its rank and suppression are printed
   * - blank_dme_four_steady
     - four steady sources at 40, 30, 20 and 10 dB (the first two exactly orthogonal) and DME at 40 dB, beside the copy without pulses, at T = 1.5, because the steady total is 1.1 times the burst. Held: rank 4 and each source's suppression within 1 dB of the copy's
   * - blank_weak_dme_beside_steady
     - steady sources at 40, 20, 15 and 10 dB with a 30 dB DME at T = 8, beside the copy without pulses. Printed: both ranks, the blanked count and each source's suppression
   * - blank_false_noise
     - 32 channels of noise alone for 4,096 spectra with the schedule stopped, T = 1.5 and H = 0. The count of blanked snapshots is held within four standard deviations of the specification's 6.3e-3 for the mean over kept snapshots
   * - blank_false_steady
     - the same with one noise-like steady source at 30 dB on every channel at T = 8, against the specification's 3.4e-4
   * - blank_level_sweep
     - eight slots with a noise-like 25 dB source and DME at 27, 30, 33, 35, 37, 40, 43 and 45 dB on unloaded channels, T = 8. Printed: each window's burst snapshots and the share its record counts as blanked, against the detection limit of (T - 1) times the steady power, 33.5 dB
   * - blank_onset
     - a 30 dB source switching on at spectrum 3,968 of the first window. Held: at most L snapshots blanked and one re-seed, and the next window's rank and suppression within 1 dB of a run forked before the onset with blanking disabled. Only spectrum 0 and the spectra from 3,840 on are whole
   * - blank_release_targets
     - the release 1.0 targets with blanking on. Four interferers at 20 to 35 dB and DME at 40 dB at T = 2.5, N_int 1024, one beat a cycle up to spectrum 1,000 and the nominal rate after: rank 4 at eight iterations and the close to the first spectrum on new weights within 40,000 cycles. Then, after a reset, 32 slots with bursts at the nominal rate for 1,000 spectra with output ready at 80% random: no dropped spectrum and every spectrum bit-exact

The figures below are from seed 1, run two at a time (``JOBS=2``) on a shared
8-core machine. The cover points that the short tests reach were read from
their runs, seed 1 each, on the coverage build (section Cover points). Both misses come from the detector as specified, which the
design follows bit for bit: the model makes the same decisions.

============================ ======================================================== ===============
run                          result                                                   wall, processor
============================ ======================================================== ===============
blank_dme_one_steady         rank 2 (missed), -47.1 dB (met), 3.5 dB short of the     129 s, 124 s
                             copy's -50.7 dB (missed); 184 blanked, 3 re-seeds.
                             Blanking disabled: rank 2, -49.3 dB
blank_dme_four_steady        rank 4 (met). -61.4, -53.1, -40.5 and -35.4 dB against   59 s, 50 s
                             the copy's -54.1, -55.2, -39.6 and -35.4 dB, so the two
                             strongest sources miss the 1 dB agreement
blank_weak_dme_beside_steady nothing blanked, rank 4 in both lanes. -60.9, -38.7,     65 s, 52 s
                             -37.8 and +0.6 dB against -58.1, -41.3, -37.7 and
                             -38.7 dB: the DME takes the 10 dB source's column
blank_false_noise            6.51e-3 from spectrum 1,024 on (6.75e-3 over the whole   66 s, 50 s
                             run), against 6.3e-3
blank_false_steady           3.56e-4 from spectrum 1,024 on (4.65e-4 over the whole   69 s, 49 s
                             run), against 3.4e-4
blank_level_sweep            burst snapshots blanked at 27 to 45 dB: 0, 0, 23%,       74 s, 62 s
                             100%, 100%, 100%, 100% and 97%
blank_onset                  8 blanked, 1 re-seed, rank 1 and -47.1 dB in the next    123 s, 119 s
                             window with and without blanking
blank_release_targets        26,112 cycles from close to new weights, no drop in      47 s, 31 s
                             1,000 spectra
============================ ======================================================== ===============

In blank_dme_one_steady two pulse pairs overlap often enough that a blanked
run reaches L = 8, and the detector then re-seeds on a burst and keeps the
bursts that follow until its mean has come down. Two burst snapshots enter the
window, and each is worth about 80 times the noise eigenvalue, so the rank
becomes 2. With the same stimulus the model leaks nothing at L = 12, and with
seeds 2 and 3 nothing at L = 8. Seed 2 gives rank 1 and -47.3 dB, 3.1 dB
better than its copy (-44.2 dB), and the reference projector's worst beams on
the two windows differ by about 2 dB as well (-47.7 and -45.8 dB): losing 5%
of its snapshots moves a null of about 45 dB by a few dB. In
blank_dme_four_steady the reference projector's figures for the strongest
source agree within 2 dB beam by beam between the two windows, while the
design's, at -54 to -85 dB, lie near the floor that the solver's fixed-point
arithmetic and the 12-bit weights leave and differ by up to 30 dB in one beam. Seed
2 of blank_dme_four_steady leaks as well, and its fifth eigenvalue, at half the
fourth, keeps eight iterations from settling the subspace, so ||Q^H w'||
reaches 2^-7.9 against the reference.

Cover points
------------

Cover points mark the cases where two mechanisms meet on one resource or in one
cycle, which line and branch coverage cannot show. Each is an SVA
``cover property`` in a bound checker, and ``make coverage`` prints its count
(Coverage and formal verification, section Cover points). ``qh_top_checker`` watches the
interfaces inside ``qh_top`` and reaches the internal signals of ``qh_bf``,
``qh_wstore``, ``qh_sched`` and ``qh_dma`` by hierarchical reference. The ACM,
BF, blanking, ingest and solver checkers are also bound in their unit
testbenches, so their points count there as well.

A close is classed by its outcome, and a short outcome by its cause. It is
``short`` when a remap of the slot took effect inside the window, and
``stale_gen`` when the remap took effect after the window's last spectrum but
before the close was carried out. Pairs are two consecutive closes of the
block, whatever their slots.

The third column names the tests that reached each point in the
``make coverage`` run (``JOBS=2``) of the tree that first held the cover
points, or says why none does. That tree had 86 points. The three added since
(``c_mark_full``, ``c_stats_skip_busy`` and ``c_stats_skip_timeout``) were
first hit in the coverage stage of a later ``make ci`` run. Its report sums the
hits over all tests and does not show which test reached them. Eight tests that
reach the earlier points came after the ``make coverage`` run
(solver_remap_projection, solver_abort_sos_pending,
solver_abort_channel_pending, close_outcome_pairs, drop_fill_gap,
cov_export_busy, solver_collapse_first_column and cov_export_timeout_due). They
were run alone on the coverage build, all passing, and every point named for
them below was hit in that run. The two abort tests were also run with seeds 2
to 8 and close_outcome_pairs with seeds 2 to 4, each hitting the same points.
The figure in the README (section Measured results) is from the coverage
stage of ``make ci`` on the present tests, which hit 86 of the 89 points and
waived the other 3. The abort tests have
since been changed to place the commit request by seed. Later the first runs of
the abort, remap and load tests were forked, review_collapse_rank was put on
one stream and solver_latency was moved to one beat a cycle up to spectrum
1,000. The eight tests that these changes shortened were run alone on the
coverage build with seed 1 before and after the changes. Afterwards each hit
every user, line and branch point it hit before, with one exception. The new
inr25 window of review_collapse_rank no longer reaches one case line of
``qh_rsqrt_seed.sv`` (line 27), which review_late_close_or still reaches. A
point without a test would be listed in ``dv/coverage/cover_waivers.txt`` as
``no test yet``, and none is.

The tests of ``dv/tb/tests_host_gaps.cpp`` came later still. Of them,
export_period_two, stale_revert_projected, solver_params_sampled,
schedule_stop_restart and counter_collision_closes have been run alone on the
coverage build with seed 1, before and after most of their spectra were cut,
and the others have not been run on it. Nor have drop_identical_spectra,
drop_identical_last and drop_identical_reflag, which came after them.

cov_export_read_in_pass came after them. It was run alone on the coverage
build with seeds 1 to 5 and 17, all passing, and every run hit each of
``c_read_row_in_s0`` to ``_s3`` once. cov_export_stall, run alone there with
seed 1 beside it, still hit ``c_read_row_in_s2`` once.

ring_4gb_line, export_base_4gb_line, register_field_ends,
drop_flag_across_aborts, slot_unmap_ignores_slot and
regs_unlisted_bits_checked came last and have not been run on the coverage
build.

.. list-table::
   :header-rows: 1
   :widths: 28 16 56

   * - point
     - where
     - what reaches it
   * - ``c_close_solved``
     - ``qh_top_checker``
     - every covariance and solver test
   * - ``c_close_unmapped``
     - ``qh_top_checker``
     - cov_stale_unmapped, and the solver tests, which leave the other slots
       unmapped
   * - ``c_close_short``
     - ``qh_top_checker``
     - cov_remap_short
   * - ``c_close_stale_gen``
     - ``qh_top_checker``
     - close_outcome_pairs, with six slots moved at the boundary right after
       the window's last spectrum
   * - ``c_close_clipped``
     - ``qh_top_checker``
     - irq_sources
   * - ``c_close_overrun``
     - ``qh_top_checker``
     - close_outcome_pairs
   * - ``c_<first>_then_<second>``, 36 points over the six outcomes above
     - ``qh_top_checker``
     - solved then solved (the cov tests), solved then unmapped and unmapped
       then unmapped (the solver tests), unmapped then solved
       (cov_stale_unmapped, review_collapse_rank,
       solver_zero_then_interferer), unmapped then short and short then
       solved (cov_remap_short), solved then clipped and clipped then clipped
       (irq_sources). close_outcome_pairs plans the other 28 in one pass.
       Solved then solved cannot follow there, because its solve is made
       long enough to meet the next two closes.
   * - ``c_close_start_pending``
     - ``qh_top_checker``
     - a close mark and a start mark of one slot pending together in
       ``qh_sched`` after a lost spectrum: cov_lost_marks, cov_peak_overrun,
       review_late_close_or
   * - ``c_close_start_carried``
     - ``qh_top_checker``
     - the same pair carried to the ACM by one hand-over: cov_lost_marks,
       review_late_close_or
   * - ``c_remap_solve``
     - ``qh_top_checker``
     - a remap of the slot being solved while ``qh_bfp`` or ``qh_mgs`` holds
       the solve: solver_remap_in_flight
   * - ``c_remap_projection``
     - ``qh_top_checker``
     - the same while the projector runs, before its commit request:
       solver_remap_projection
   * - ``c_remap_commit_pending``
     - ``qh_top_checker``
     - a remap of the slot whose commit is pending, at the boundary that
       decides the commit: solver_remap_at_commit
   * - ``c_drop_commit_pending``
     - ``qh_top_checker``
     - a commit pending while the output stage discards a refused spectrum:
       solver_drops_pending, weight_reload_nulled
   * - ``c_abort_sos_commit_pending``
     - ``qh_top_checker``
     - a commit pending at an abort by early sos, whose own boundary decides
       it: solver_abort_sos_pending
   * - ``c_abort_channel_commit_pending``
     - ``qh_top_checker``
     - a commit pending at an abort by a channel error, after which it waits
       for the next sos: solver_abort_channel_pending
   * - ``c_fill_below_hold_empty``, ``c_fill_below_hold_full``,
       ``c_fill_at_hold_empty``, ``c_fill_at_hold_full``,
       ``c_fill_above_hold_empty``, ``c_fill_above_hold_full``
     - ``qh_top_checker``
     - FIFO count of 511, 512 or 513 when the first beat of a spectrum reaches
       admission, with the serializer's hold register empty or full. The
       spectrum is admitted when count plus hold is at most 512.
       drop_held_beat_fill reaches 511 and 512 with the hold full, and
       drop_fill_gap reaches 513 with the hold full and all three with the
       hold empty.
   * - ``c_export_skip_busy``
     - ``qh_top_checker``
     - a covariance export due while the write side is busy:
       cov_export_busy
   * - ``c_export_skip_timeout``
     - ``qh_top_checker``
     - a first address not accepted within ``AW_TIMEOUT``: cov_export_stall
   * - ``c_export_skip_both``
     - ``qh_top_checker``
     - both skips in one cycle, where the busy skip is reported a cycle
       later. A timed-out record is counted as skipped once its masked burst
       has been answered, so the release of ``awready`` places it:
       cov_export_timeout_due
   * - ``c_stats_skip_busy``
     - ``qh_top_checker``
     - a statistics record due while the write side carries a record, or due
       in the cycle a covariance export is: stats_export_collisions
   * - ``c_stats_skip_timeout``
     - ``qh_top_checker``
     - a statistics record's first address not accepted within
       ``AW_TIMEOUT``: stats_aw_timeout
   * - ``c_mark_full``
     - ``qh_bf_checker``
     - the output marker queue full: the BF unit testbench, whose capacity
       phase requires it
   * - ``c_frame_early_sos_beat0`` to ``_beat3``, ``c_frame_channel_beat0``
       to ``_beat3``
     - ``qh_ingest_checker``
     - each framing error kind at the beat position ingest expected for the
       offending beat: the ingest unit testbench, framing_errors,
       framing_random, framing_early_sos_boundary and regs_counter_collision.
       A channel error at beat 3 is reached by framing_random alone.
   * - ``c_frame_missing_sos_beat0`` to ``_beat3``
     - ``qh_ingest_checker``
     - beat 0 as above. Beats 1 to 3 cannot be reached, because a missing
       sos is only looked for at beat 0 of channel 0, where a spectrum must
       start.
   * - ``c_read_row_in_s0`` to ``_s3``
     - ``qh_acm_checker``
     - a port read of a row that the pass holds in S0, S1, S2 or S3 at the
       grant. Rows in S1 and S2 are forwarded from the write path, a row in
       S3 is read from the RAM, and a row in S0 is returned as it was before
       that accumulation. The ACM unit testbench reaches all four. At the
       top level cov_export_read_in_pass reaches each of the four once by
       construction, and cov_export_stall reaches S2 once through its random
       write-ready pattern.
   * - ``c_collapse_column0`` to ``_column3``
     - ``qh_mgs_checker``
     - a column dropped by the collapse test in the Gram-Schmidt pass.
       Columns 1 to 3 are reached by the solver unit testbench and the
       one-interferer solver tests. Column 0 has no projection to lose, so it
       collapses only when R v_0 = 0 for a nonzero R, which needs a window
       whose covariance is zero along the first column kept by the slot's
       previous solve: solver_collapse_first_column
   * - ``c_rank0`` to ``c_rank4``
     - ``qh_mgs_checker``
     - the rank handed to the projector. All five are reached by the solver
       unit testbench. At the top level rank 0 comes from
       solver_zero_then_interferer, rank 1 from the one-interferer solver
       tests, rank 2 from review_late_close_or and rank 4 from the cov tests.
   * - ``c_warm_used``
     - ``qh_mgs_checker``
     - a warm-start column read at the start of a solve: cov_stale_unmapped
       and the solver unit testbench
   * - ``c_warm_refused``
     - ``qh_mgs_checker``
     - a solve that ends after its slot's generation changed, so its columns
       are not kept: solver_remap_in_flight and the solver unit testbench
   * - ``c_blank_seed``, ``c_blank_detect``, ``c_blank_hold_only``,
       ``c_blank_reseed``, ``c_blank_floor``
     - ``qh_blank_checker``
     - an unseeded detector seeded, a snapshot blanked on a detection and on
       hold alone, a re-seed at the run limit, and a power above T x mean kept
       by the floor: the blanking unit testbench, in its random spectra. At
       the top level every blank test seeds and detects, most blank on hold,
       blank_restart_same_slot and blank_seed_on_burst re-seed, and
       blank_param_change_boundary keeps a power by the floor
   * - ``c_blank_enable``, ``c_blank_remap_unseed``, ``c_blank_discard``,
       ``c_blank_param_change``
     - ``qh_blank_checker``
     - a boundary that enables blanking, a remap that unseeds a seeded
       detector, a write-back dropped by an unseed, and parameters changed at a
       boundary with a snapshot in flight: the blanking unit testbench, whose
       restarts of one slot put these boundaries 1 to 7 cycles after its beat 3.
       At the top level every blank test enables, blank_remap_after_beat3 and
       blank_restart_same_slot unseed by remaps and drop write-backs, and
       blank_param_change_boundary changes parameters with channel 255's
       snapshot in flight
   * - ``c_blank_forward``
     - ``qh_blank_checker``
     - a state read that takes the write-back of the same cycle: the blanking
       unit testbench, which restarts one slot at one beat a cycle, and
       blank_restart_same_slot and blank_param_change_boundary
   * - ``c_acm_blanked_snapshot``, ``_start``, ``_close``, ``_close_start``,
       ``c_acm_blanked_late``, ``c_acm_blanked_window``
     - ``qh_acm_checker``
     - blanked snapshots by their marks: every blank test, with starts in
       blank_across_overrun and blank_mode_changes, and closes, a close with a
       start and a close with no snapshot in blank_mode_changes. A blanked bit
       that changed after the hand-over and was read in cycle 8:
       blank_last_channel_peak and blank_remap_after_beat3
   * - ``c_sched_blanked_outcome``, ``c_sched_blanked_at_limit_solved``,
       ``c_sched_blanked_window_solved``, ``c_sched_blanked_window_blanked``
     - ``qh_sched_checker``
     - blank_mode_changes reaches all four, blank_registers the first
   * - ``c_regs_blank_*`` (register writes, counter events, a clear meeting
       an event, a record with nonzero blanking counters)
     - ``qh_regs_checker``
     - the writes and counter events in every blank test, the clear meeting an
       event and the nonzero record in blank_registers
   * - ``c_close_blanked``, and the pairs with a blanked close
     - ``qh_top_checker``
     - blank_mode_changes and blank_registers close blanked, and
       blank_mode_changes reaches unmapped then blanked and blanked then
       solved. The other eleven pairs with a blanked close are reached by no
       top-level test

Stress tests
------------

The tests in ``dv/tb/tests_stress.cpp`` look for hangs and data corruption
where host accesses, bus errors and table rewrites meet a stream at one beat a
cycle. Each checks every delivered spectrum against the model as above, and an
output watch fails the test when no beat is taken for 8,192 cycles while input
is accepted and ready is not held low.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - test
     - checks
   * - stress_host_storm
     - 1,300 spectra at one beat a cycle with every slot mapped to a channel never loaded, export and statistics records on, random ready (80% per cycle, 80% in bursts of up to 700, 97%, or held low for 2,000 to 6,000 cycles), stalls on every AXI4 channel, write responses held for about 100 cycles or refused, and ``awready`` held past ``AW_TIMEOUT``. Random host accesses in between: every counter (never going back), every RW register against its last write, quiescent and shift window words against the loaded sets, the other windows, ring loads, rewrites of slots 16 to 31 with ``TABLE_STATUS.REJECT`` and the shadow against the model, commits, export and statistics periods, export mask and ``AW_TIMEOUT``, refused ``N_INT`` values and W1C writes. At the end the solver, the table and the ring must go idle, the statistics writer and the ring must still work, and the counters must equal the model (framing, clip, output, weight groups), the records seen on the bus (statistics and export done, truncated, write errors), the due statistics records (done plus skipped), the solved closes (solves done, commits applied plus discarded). ``EXPORT_PERIOD`` and ``EXPORT_ENABLE`` change only while every close so far has been counted and the next hand-over is more than one boundary away, so the setting in force at each close is known. The outcome counters must sum to the closes that the schedule gives up to the boundary at which ``CONTROL.ENABLE`` was cleared, exports done plus skipped must equal the closes due under those settings, no header may come for a slot without a due close, and the skips must be at least the headers sent with strobes off.
   * - stress_table_sos_sweep
     - A ``TABLE_WRITE`` that takes effect from three cycles before to three cycles after the sos that copies an earlier commit, and a ``TABLE_COMMIT`` at the same offsets: the write is in the active table, and the commit applied, at that sos exactly when it takes effect before the sos cycle, otherwise at the next commit or sos. Active and shadow entries, slot generations and ``PENDING`` after each.
   * - stress_export_write_errors
     - Eight slots exported at every close and a statistics record every third spectrum at one beat a cycle, with write responses delayed up to about 200 cycles, write data stalled, and error responses on random bursts. Every export record exact or truncated as modelled, the export, statistics and write error counters against the records and responses seen, ``WRITE_ERROR`` and ``irq``, the outcome counters against the covariance model. Stalls and error responses start at spectrum 1000, and from spectrum 8 to 991 only every eighth spectrum is whole. The others are cut after channel 39, which leaves each statistics record time to finish, and the run still reaches its checks and cover points.
   * - stress_remap_during_solve
     - Four channels with one interferer each on slots 0 to 3 at one beat a cycle, and after each of their closes a table rewrite (move to a free slot, unmap, or swap) aimed at the slot that ``SLOT_STATUS.SOLVING`` shows, at a random point of its solve. Export records and outcomes against the covariance model, and solves against solved closes. The idle bank's shift word of the closing slot is read continuously through each solve, which bounds its commit request. Each solver commit is taken to act at the first boundary after its request and each table commit at the first boundary after its write, a remap before a commit at one boundary, and from these the test predicts the one set (quiescent, or slot and bank) of every spectrum of the four channels, each of which must be bit-exact on it. Where the request bounds hold a boundary, that boundary and the next are both accepted for the switch, and no other spectrum may differ. Commits applied and discarded, and ``USE_PROJECTED`` and ``ACTIVE_BANK`` of slots 0 to 7 at the end, must match the same prediction. Output ready is held high over the last eight spectra, so that the last spectrum is delivered and no drop goes unflagged. Before spectrum 992 only every eighth spectrum is whole, and the others are cut after channel 39, so that channel 30 keeps every cut spectrum distinct at the output. The run still reaches its checks and cover points.
   * - export_base_rewrite
     - Twenty slots mapped and every slot exported at each close at one beat a cycle, with stalls on the write address, data and response channels (``dv/tb/tests_base.cpp``, without the output watch). ``EXPORT_BASE`` is rewritten to random 8 KB aligned bases while records are on the bus, at the header address, inside a burst, after a burst, after the burst before the status beat's burst and between records, as one half or both in either order. Every record must be placed whole at a base in force between the end of the record before it and its header address, each burst at the offset the interface gives, so a record on the bus keeps its base and the next one takes the new base. Records exact against the covariance model, export and outcome counters against the records. The 1,000 spectra before the closes are cut after channel 15, which leaves the overrun poll its time, except the first and the last of each 32-spectrum period, so the run takes about 830,000 cycles instead of 1.7 million with the same checks and cover points reached.
   * - stats_base_rewrite
     - A statistics record at every boundary for 160 spectra with the same stalls, and ``STATS_BASE`` rewritten to random 4 KB aligned bases at the same points. Placement as in export_base_rewrite, in bursts of 16 beats, and every record against the statistics model.
   * - export_base_alignment
     - ``EXPORT_BASE_LO`` written with bit 12 and random lower bits set and ``STATS_BASE_LO`` with bit 11 and random lower bits set, under random upper halves. Both read back with the low bits clear, the covariance records of slots 0 and 1 and about a dozen statistics records are placed at the aligned bases, and no burst is written anywhere else. The spectra from 48 to 1,015 are cut after channel 0 except the first and the last of each 32-spectrum period, so the run takes about 170,000 cycles instead of 1.1 million with the same checks and cover points reached.
   * - export_base_4gb_line
     - ``EXPORT_BASE`` one to three records below a 4 GB line (by seed) with slots 0 to 3 mapped and exported, so that the later records lie above the line, and ``STATS_BASE`` on the last 4 KB of the 40-bit space with a record every third spectrum for a while. Every burst at its place by the rule of export_base_rewrite, each header at ``EXPORT_BASE + s * 8192``, the four covariance records exact and complete, at least ten statistics records against the model, the export counters against the records, and ``AWLOCK`` and ``ARLOCK`` low. Spectra are cut as in export_base_alignment, and the test is in ``dv/tb/tests_base.cpp`` with it.

Mutation testing
----------------

``dv/mutants/table.tsv`` holds 30 deliberate one-line faults, drawn once by
``scripts/mutants draw`` with ``shuf`` over the units' RTL, 15 in control
logic and 15 in datapath, each from a fixed, ordered list of operators. Each
row names the test that must catch it. ``make mutants`` applies every row to a
copy of the RTL under the build folder, never to ``rtl/``, builds the named
test against the copy and runs it with seed 1. A failing test or a tripped
assertion or watchdog is a kill. A build error or a wall-clock time-out is not.

The first full run killed 28 of 30. Mutant m14 (a collapsed column left marked
kept) survived because the solver bench never checked which columns were kept,
and the bench now does. Mutant m25 changes the default of a read mux whose
default only reaches a read that is answered with SLVERR and zero data, so it
cannot be seen at the ports, and it is waived in the table with that reason.
