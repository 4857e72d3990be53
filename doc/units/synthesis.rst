Synthesis and timing
====================

The block is synthesized for ASAP7 with the stock OpenROAD flow scripts
(ORFS), found through ``$FLOW_HOME``. Yosys reads the RTL through its slang
front end with ``QH_ASAP7`` defined, so every array over 4,096 bits is tiled
from the platform's memory macros and the macros are kept as black boxes
from their Liberty views. Each unit is synthesized on its own, with its
interface ports brought out as flat ports named ``interface.signal`` (slang's
``--allow-toplevel-iface-ports``), so no wrapper modules are needed. The full
top is synthesized from the same config as ``qh_top``, hierarchically, with
each unit kept as one module.

Targets
-------

All targets are run from ``syn/`` and write only under ``build/syn/``.

======================== =====================================================
command                  result
======================== =====================================================
``make synth``           ``qh_top`` synthesized and timed at WC and BC
``make synth-unit UNIT`` one unit (``UNIT=bf``, ``acm``, ...) synthesized and
                         timed at WC and BC, or with ``PNR_DESIGN`` one
                         layout design of that unit (a sub-unit read from the
                         unit's file list, or a reduced size)
``make paths``           worst setup path into each endpoint group of
                         ``PATH_ENDPOINTS`` after ``make synth-unit``
``make storage``         on-chip storage counted from the ``QH_ASAP7``
                         netlist against 3,400,000 bits
``make pnr``             the stock flow through routing, the final report and
                         the signoff table for the designs in ``PNR_UNITS``
``make pnr-report``      the signoff table again from the last layout run
======================== =====================================================

``make pnr`` is a release step and is not part of CI. The flow reports land in
``build/syn/{logs,reports,results}/asap7/qh_<unit>/base``, and the timing
report of a unit is ``logs/.../timing.log`` there. ``make synth`` also writes
the cells and area of each unit of the full run to ``reports/.../unit_area.txt``
(``syn/unit_area.py``).

Flow settings
-------------

``syn/config.mk`` is the one config for every unit and for the top, selected
by ``UNIT``. It takes the unit's file list from ``rtl/qh_<unit>.f`` without
the bound checkers. Synthesis runs with ``SYNTH_ARGS = -noabc`` on the coarse
passes, and ORFS maps the result with its ABC speed script. The platform
adder map is left out. Timing uses two corners, WC (slow, 100 C, 0.63 V) and
BC (fast, 25 C, 0.77 V), each with the standard cells and the six memory
macros.

The full top is too large for one ABC run (about 700,000 cells), so it is
synthesized with ``SYNTH_HIERARCHICAL = 1``. The twelve units of ``TOP_UNITS``
are kept by their elaborated names (``qh_bf$qh_top.u_bf`` and so on, in
``SYNTH_KEEP_MODULES``), and ``SYNTH_MINIMUM_KEEP_SIZE`` is set above the size
of any sub-unit, so every unit is flattened and mapped as in its own run.
Keeping the sub-units as well is hardly faster and loses the optimization
across their boundaries. With the platform's keep size of 1,000 gate
equivalents (128 modules kept), yosys took 66 minutes against 70, the netlist
had 6% more cells, and the shift select of the projector, which crosses into
``qh_proj_quant``, failed setup by 128 ps.

``SYNTH_MEMORY_MAX_BITS`` is raised to 10,240 bits because two arrays above
4,096 bits are meant to be logic: the triangle order table in ``qh_tri_lut``
is a 160x64 constant ROM, and the V and Z vector files of ``qh_mvu`` are
flops of 4,608 bits each. Every other array over 4,096 bits is a macro,
which the storage count confirms.

Constraints
-----------

``syn/constraint.sdc`` serves every unit, the top and layout.

=================== ======= ===================================================
constraint          value   reason
=================== ======= ===================================================
clock ``clk``       1667 ps 600 MHz
input delay, max    500 ps  neighbour's clock-to-q and wire, 30% of the period
input delay, min    20 ps   half a fast-corner clock-to-q, no wire
output delay, max   500 ps  receiver's wire and setup, 30% of the period
output delay, min   -20 ps  receiver's hold time at the fast corner
port delay origin   a flop  clock at one flop of the design, see Layout
=================== ======= ===================================================

Before placement the timing script treats two nets differently from the
layout flow. The reset input is a false path, because ``rst_n`` is one
unbuffered net until the floorplan buffers it. High-fanout nets are buffered
with ``repair_design -pre_placement`` first, because yosys leaves the address
and enable nets of the macros unbuffered (one gate driving 151 macro pins
in ``qh_acm`` reads as a 4 ns path). Wires are of zero length and clocks are
ideal. Buffering without placement builds chains rather than trees, so nets
with a fanout in the hundreds are pessimistic and every other path is
optimistic. Besides the worst paths, the log lists every failing setup
endpoint, up to 500.

Results
-------

Cells and area are those of the yosys netlist, macros included, before
buffering. Setup slack is the worst at WC and hold slack the worst at BC.

Full top
~~~~~~~~

=================================== =========================================
figure                              value
=================================== =========================================
cells                               732,848
area                                227,266 um2
area after pre-placement buffering  236,766 um2
setup WC                            +98.1 ps
hold BC                             +10.8 ps
yosys run time and peak memory      23 minutes, 2.4 GB
whole ``make synth``                28 minutes
=================================== =========================================

The run was taken on the RTL with pulse blanking, on an 8-core machine with
simulation builds beside it at a load average of 1 to 2.5.

The ten worst setup paths are all in ``qh_bf``: the four-beat accumulator
(``u_bf/u_acc.acc[312]`` to ``u_acc.ser_sum[337]``, +98.1 ps) and the
multiplier stage (``u_bf/u_array.sample_sum`` to ``u_cmac.k3``, +106.3 ps).

At the top every macro pin is driven by a flop, so the port-to-macro hold
failures of the unit runs do not appear. The worst hold path runs from the
beat register of ``qh_ingest`` (``u_frame.beat_data``) to the write data of a
capture macro.

``make synth`` reports each unit of the full run.

======== ======= ========== ======
unit     cells   area (um2) share
======== ======= ========== ======
wstore   92,989  93,887     41.3%
acm      131,329 52,488     23.1%
bf       178,126 27,881     12.3%
mvu      84,057  11,988     5.3%
mgs      25,754  8,853      3.9%
regs     58,996  8,525      3.8%
ingest   49,253  7,764      3.4%
proj     42,683  5,345      2.4%
bfp      23,594  4,363      1.9%
blank    22,994  3,037      1.3%
sched    12,637  1,611      0.7%
dma      10,436  1,524      0.7%
total    732,848 227,266
======== ======= ========== ======

Units
~~~~~

Each unit was also synthesized and timed alone, from its present RTL.

======== ======= ========== ============= ============
unit     cells   area (um2) setup WC (ps) hold BC (ps)
======== ======= ========== ============= ============
bf       181,292 28,192     +100          +9
acm      128,421 52,096     +385          +8
wstore   99,186  94,240     +401          -30
bfp      23,491  4,358      +563          -30
sched    12,180  1,545      +245          +12
regs     56,517  8,299      +346          +12
dma      10,304  1,499      +236          +7
ingest   49,737  7,835      +291          -0.2
mvu      83,598  11,946     +198          +24
mgs      24,509  8,616      +213          -7
proj     42,342  5,343      +233          +23
blank    23,250  3,066      +339          +23
======== ======= ========== ============= ============

The ``wstore`` row was taken before the bank choice of a read was registered
in ``qh_wstore_bank``, a change that moves two flops between sub-units and
leaves the logic as it was.

The statistics export added its snapshot copies and record multiplexers to
``qh_regs``, ``qh_sched`` and ``qh_ingest``, which is why they have grown
since the first runs. ``qh_dma`` drives ``stats_skipped`` from a flop, and
its worst setup path now runs from ``close.info`` into the close count of the
slot. Before that flop the worst path ran from ``close.info`` to the
``stats_skipped`` output with +16 ps, because it carried both 500 ps port
delays of the SDC. The hold failures of up to 30 ps run from input ports
straight to macro pins and do not appear at the top.

Setup fixes
-----------

Every unit meets setup at WC in its own run. Four units failed in the first
run and were fixed in the RTL. In ``qh_acm`` a read-port request granted in
its own cycle became the pass stall, which gated the update of
``snap_count_q[begin_slot]`` through a 32-way select in the same cycle
(-167 ps), so the RAM read of a granted request now happens one cycle after
the grant, from registered address and flags, with the port's latency
unchanged. The projector's vector
command was an unregistered beam multiplexer driving ``vec.cmd`` (-140 ps),
the scalar unit of ``qh_mgs`` selected its operands in the cycle of the first
multiply stage (-5 ps), and the export's skip event came straight from the
close information (-0.6 ps). The table above is from the re-synthesized
units. The rows of ``qh_proj`` and ``qh_ingest`` were taken again beside
their reduced-size layout designs (section Layout, Reduced sizes).

The four-beat accumulator of ``qh_bf`` is its worst path (``u_acc.acc`` to
itself, +100 ps), followed by the multiplier stage (``u_array.sample_sum`` to
``u_cmac.k3``, +106 ps). Neither the scaling stage nor the output marker
queue is among its ten worst endpoints.

ABC keeps the delay of the longest path it sees in a unit and recovers area
on every other path up to that delay, turning fast adders into ripple chains
where they fit. The adders of a unit therefore end close to its worst slack,
and shortening the longest cycle raises the slack of the others too.

Vector engine rework
--------------------

``qh_mvu`` was reworked for area and setup margin with bit-identical results.
The first run gave 130,443 cells, 16,892 um2 and +61 ps, with two thirds of
the area in the V and Z files, whose elements each took up to four writers
through a priority chain and fed three read ports indexed by column and
element. Each file now has one write port of four elements and two pair reads
through a one-hot select, and the read command uses a lane port. Each lane
forms a real product from nine radix-4 Booth rows reduced to carry-save form,
instead of two partial multipliers joined in a further stage, so the lane is
one stage shorter.

The table gives the modules of a run with the hierarchy kept
(``SYNTH_HIERARCHICAL=1``), whose totals exceed those of the flattened run
above.

================ ============ =========== =========== ==========
module           cells before area before cells after area after
                              (um2)                   (um2)
================ ============ =========== =========== ==========
``u_file``       104,846      12,019      44,347      6,793
two lanes        31,027       3,842       24,942      3,257
``qh_mvu`` own   8,163        1,104       7,193       1,005
``u_seq``        4,208        527         4,110       509
``u_tri``        4,092        513         3,722       461
``u_norm``       1,497        204         1,550       204
total            153,833      18,209      85,864      12,228
================ ============ =========== =========== ==========

The worst path before was the lane accumulator, where the tag select of the
four accumulators sat in front of the adder (+61 ps). The accumulator is now
selected a cycle ahead with the sum being written forwarded, the result stage
decodes its operation a cycle ahead, and pending writes and the columns a
command touches are registered, which takes the hazard decode out of the
grant path. After these changes the worst path was the product shift in the
lane (``u_lane.round_wrap2_q`` to ``u_lane.scaled3_q``, +191 ps, 83,850
cells), where the rounding constant and the shift amount fan out to all eight
products.

Two later changes give the figures in the unit table. The lanes no longer
wrap the rounding constant at a shift of 28, so every shift rounds half up,
and the logic of the ``qh_mvu`` own row (operand select, micro-op tags,
result stage, write back and answers) moved unchanged into
``qh_mvu_datapath``, which leaves ``qh_mvu`` as wiring. The product shift is
no longer among the ten worst endpoints. The worst path then ran from the
sequencer's ``u_seq.item_q`` through the read select of the vector files and
the operand select into the Booth recoding of a lane
(``g_lane[1].u_lane.b_im1_q``, +278 ps).

The read address of the vector files is now registered in ``qh_mvu_file``
(section Results), so that path starts at the address flop. The unit table
gives the run on that RTL, whose worst path is the complex sum of a lane
(``g_lane[0].u_lane.scaled3_q`` to ``complex4_q``, +198.3 ps). A run of the
RTL before the address change, beside it in the same flow, gave 82,881 cells
and +202.5 ps on the same lane path.

Hold failures
-------------

Every hold failure of the unit runs goes from an input port straight to a
macro pin (``triangle.rd_row`` to the triangle RAM in ``qh_bfp``,
``wproj.p_wdata`` to the projected bank in ``qh_wstore``, ``snap.rd_en`` in
``qh_ingest``, ``hostrd.addr`` in ``qh_mgs``). The macros need 50 ps of hold
against the 20 ps minimum input delay. Inside the top these pins are driven by
flops of the neighbouring unit, and the full run has no hold failure, so no
RTL change is needed for them.

Storage
-------

``make storage`` elaborates ``qh_top`` with ``QH_ASAP7``, counts the macro
instances and adds every flop array over 4,096 bits, where an array is one
declared variable.

===================================== ========= ==========
instance or array                     count     bits
===================================== ========= ==========
fakeram7_256x256                      30        1,966,080
fakeram_256x128                       4         131,072
fakeram7_128x64                       4         32,768
fakeram7_256x32                       1         8,192
fakeregfile_128x64                    140       1,146,880
fakeregfile_32x46                     36        52,992
``u_mvu.u_file.v_q``                  flops     4,608
``u_mvu.u_file.z_q``                  flops     4,608
``u_wstore.u_stage.stage_rows``       flops     6,144
total                                           3,353,344
===================================== ========= ==========

The total is within the limit of 3,400,000 bits. The staging shift word
(32 bits) is a separate variable below the line and is therefore not
counted. The two eigenvalue arrays of ``qh_regs`` (32 slots x 5 values x 26
bits each, one live and one copy for the statistics record) came after the
memory table of the Quahog-RFI architecture and are not in it. They are
split between the two result banks, so each variable holds 2,080 bits and
falls below the line. Counted whole, as before the split, they add 8,320
bits, for 3,361,664 bits in all, which is also within the limit.

Layout
------

``make pnr`` takes each design in ``PNR_UNITS`` through the stock flow to its
final report with the same config and SDC as synthesis, at 600 MHz with the
minimum and maximum port delays above. ``syn/pnr_signoff.tcl`` then loads the
routed database with its extracted parasitics and writes
``6_signoff.rpt``, and ``syn/pnr_report.py`` prints one row per design from
that report, the router's DRC report and the synthesis statistics. A design
meets the layout criteria when every net is routed, the router leaves no DRC
violation, and the worst setup and hold slack are zero or more at WC and at
BC. The table fails on a missing report, a missing figure, an unparsed line
or a missed criterion. A design whose flow stops gets no signoff report, so
it fails rather than show an older run.

A design is named after its module without the prefix. A unit (``sched``) is
laid out whole. A sub-unit (``bf_cmac``) is read from the file list of its
unit with the sub-module as the top and its interface ports flattened, as
for the units, so no RTL change is needed. A reduced-size design
(``proj_reduced``) is its unit's module with one parameter lowered.

Sizes and splits
~~~~~~~~~~~~~~~~

Units up to 40,000 cells are laid out whole. ``qh_proj``, ``qh_ingest`` and
the sub-unit ``mvu_file`` of ``qh_mvu`` lie above that line, and a split would
cut their worst paths, so each is laid out at a reduced size. The other large
units are laid out as sub-units. Inside a sub-unit every path is timed as in the
full unit. Its ports get the 500 ps input and output delays of the SDC,
which is far more than the clock-to-q of a neighbouring flop and the wire
inside a unit. A port path whose other side is a flop is therefore timed
with margin. A path with logic on both sides of a sub-unit boundary is split
between two runs and is not timed as one path, and the table says where
that happens.

=========== ======= ============================== ==========================================
unit        cells   laid out as                    timing of the full unit's paths
=========== ======= ============================== ==========================================
qh_sched    12,180  whole                          all paths
qh_dma      10,304  whole                          all paths
qh_bfp      23,491  whole                          all paths
qh_mgs      24,509  whole                          all paths
qh_blank    23,250  whole                          all paths
qh_proj     42,342  ``proj_reduced`` (32,374),     all paths, with the beam selects one
                    4 of the 8 beams               level shorter. Most of the logic is in
                                                   ``qh_proj`` itself, above its one
                                                   sub-module ``qh_proj_quant``, so a split
                                                   would leave most of it out.
qh_ingest   49,737  ``ingest_reduced`` (26,356),   all paths, with the reads of the channel
                    a channel table of 32 of the   table three levels shorter. The framing
                    256 entries                    check drives ``boundary``, ``present``
                                                   and ``discard`` combinationally into the
                                                   table, clip counters and capture, so a
                                                   split would cut those paths in two.
qh_regs     56,517  ``regs_control`` (15,455),     ``qh_regs`` itself is only wiring. Each
                    ``regs_results`` (20,607, one  result bank registers the solve on
                    of 2)                          arrival, and ``regs_control`` reads the
                                                   slot results from flops of the banks, so
                                                   the writes into a bank and the register
                                                   reads lie whole in one run. Two paths
                                                   have logic on both sides of the bank
                                                   boundary and are split between runs: the
                                                   capture strobe, which the record forms
                                                   from ``boundary`` and ``stats_busy``,
                                                   into the enables of the bank copies, and
                                                   the record read from its beat registers
                                                   through the read select of a bank into
                                                   ``rd_data``. The second bank differs
                                                   only in the constant that the slot's top
                                                   bit is compared with.
qh_bf       181,292 ``bf_cmac`` (2,428, one of     every input of these modules comes
                    64), ``bf_tree`` (1,947, one   straight from a flop of its driver (the
                    of 8), ``bf_acc`` (8,260),     array registers the operands, and lane
                    ``bf_scale`` (1,355),          products, tree sums, channel pairs and
                    ``bf_out`` (9,209 with 12      scaled beats leave flops), so each
                    macros)                        register-to-register path lies whole in
                                                   one run. The operand registers and delay
                                                   lines of ``qh_bf_array`` (about 9,000
                                                   cells) are not laid out.
qh_acm      128,421 ``acm_ctrl`` (17,792),         the entry registers its operands and its
                    ``acm_rdport`` (12,593),       sum, so its multiply and accumulate paths
                    ``acm_load`` (3,603),          lie whole in its run. Two paths have logic
                    ``acm_entry`` (5,011, one of   on both sides of its boundary and are
                    16)                            split between runs: the triangle table of
                                                   ``qh_acm_lanes`` into the operand select,
                                                   and the magnitude into the row OR. The
                                                   rest of ``qh_acm_lanes`` (about 1,400
                                                   cells) and the accumulator RAM wrapper
                                                   (151 macros) are not laid out.
qh_mvu      83,227  ``mvu_lane`` (13,157, one of   ``qh_mvu`` itself is only wiring. The
                    2), ``mvu_file_reduced``       lanes register their operands, so the MAC
                    (25,022, the Z file of         pipeline lies whole in the lane run. The
                    ``mvu_file`` alone),           operand path from the file's registered
                    ``mvu_datapath`` (6,713),      read address through the read select of
                    ``mvu_seq`` (4,136),           the vector files and the operand select
                    ``mvu_tri`` (3,702),           in ``mvu_datapath`` into those registers
                    ``mvu_norm`` (1,510)           is split between three runs, and the
                                                   sequencer's next address into that
                                                   register between two. So are
                                                   ``inflight`` and
                                                   ``load_blocked``, which the datapath
                                                   forms from the state of the other
                                                   sub-units and the sequencer uses to
                                                   start a command. ``mvu_file`` holds the
                                                   V and Z files (9,944 flops) and has no
                                                   sub-module. The Z file keeps its full
                                                   read select, write decode and
                                                   renormalization in the run, and the V
                                                   file has the same read select and a
                                                   subset of the Z file's writers.
qh_wstore   99,186  ``wstore_read`` (2,832),       every register and macro lies in one run,
                    ``wstore_row`` (12,380, one    and ``qh_wstore`` holds no logic. The
                    of 2), ``wstore_ram``          logic on the RAM data lies in the reading
                    (12,843 and 31 macros),        run, and the 218 ps clock-to-output of
                    ``wstore_bank`` (16,627),      the macros is well inside the 500 ps
                    ``wstore_stage`` (22,309),     input delay. The take, grant and
                    ``wstore_host`` (16,442).      group-start signals between ``wstore_ram``
                    Counts are the flow's own      and ``wstore_read``, ``wstore_stage`` or
                    synthesis of each sub-unit.    ``wstore_host`` have logic on both sides
                                                   and are split between runs.
=========== ======= ============================== ==========================================

Unit cell counts are those of the unit runs in the synthesis table. Sub-unit
counts are those of the flow's synthesis of each sub-unit as its own top,
which has no optimization across the sub-unit's ports, so they do not add up
to the unit.

Reduced sizes
~~~~~~~~~~~~~

A reduced-size design is its unit's module with one parameter changed from
its default, under a name of its own, so that its flow results do not replace
those of the full unit. ``REDUCED_SIZE`` in ``syn/config.mk`` gives the module
and the parameter of each design, and the flow passes the parameter to slang
as a top-level override (``VERILOG_TOP_PARAMS``). Every default is the full
size from ``qh_pkg``, so the chip, the tests and the unit runs do not change.
The ports keep the widths of the full unit, and synthesis ties off those that
the smaller design leaves without a driver or a load.

================ ========================= ===========================================
design           module and parameter      left out
================ ========================= ===========================================
proj_reduced     ``qh_proj``, ``Beams=4``  beams 4 to 7, with their coefficients, row
                                           weights, peaks and shifts
ingest_reduced   ``qh_ingest``,            channel table entries 32 to 255, so
                 ``Channels=32``           channel c uses entry c mod 32
mvu_file_reduced ``qh_mvu_file``,          the V file, so ``v_data`` reads as zero
                 ``HasVFile=0``
================ ========================= ===========================================

Each design was synthesized with ``make synth-unit UNIT=<unit>
PNR_DESIGN=qh_<design>`` and compared with its full unit, synthesized again
on the same RTL (``make synth-unit UNIT=proj``, ``UNIT=ingest``, and
``UNIT=mvu PNR_DESIGN=qh_mvu_file``). In every design the worst setup path is
the worst path of the full unit.

================ ======= ======== ======= =========== ========== ======== =======
design           cells   setup WC hold BC full unit   full cells setup WC hold BC
                         (ps)     (ps)                           (ps)     (ps)
================ ======= ======== ======= =========== ========== ======== =======
proj_reduced     32,374  +247.2   +23.4   qh_proj     42,342     +232.7   +23.4
ingest_reduced   26,356  +290.6   -0.2    qh_ingest   49,737     +290.6   -0.2
mvu_file_reduced 25,022  +67.3    +23.9   mvu_file    44,432     +76.5    +23.9
================ ======= ======== ======= =========== ========== ======== =======

The worst path of ``qh_ingest`` is the statistics select of the clip counters,
from ``csr.stats_clip_pair`` to ``csr.stats_clip_data``, and it is the same
path with the same slack in ``ingest_reduced``, as is the input-to-macro hold
miss on ``snap.rd_en``. In ``qh_proj`` the worst path runs from ``vec.rsp``
through the coefficient adder into ``coef_q``. The reduced design has 14.5 ps
more slack on it, with the sum written into 4 beams instead of 8. In
``mvu_file`` the worst path runs from ``z_col`` through the read select of
the Z file to ``z_data``. The reduced design keeps that select whole and has
9.2 ps less slack on it. The ``mvu_file`` figures of this section were taken
before the read address was registered, and section Results gives those of
the present RTL.

The paths that get shorter are the selects and write decoders over the
entries left out. A select over N entries has log2 N levels of 2:1
multiplexers. ``make -C syn paths`` gives the worst setup path at WC into
each group of endpoints in ``PATH_ENDPOINTS``, and the table lists those
groups for both sizes.

============== =============================================== ========= =========
design         endpoints and the select on the path            full (ps) reduced
                                                                         (ps)
============== =============================================== ========= =========
proj_reduced   ``coef_q``, coefficient sums, no beam select    +232.7    +247.2
proj_reduced   ``u_quant.moved1_q``, quantizer shift, beam     +342.6    +440.1
               select 8:1 to 4:1
proj_reduced   ``coef_shift_q``, coefficient scale, beam       +347.8    +560.3
               select 8:1 to 4:1
proj_reduced   ``vec.cmd``, vector command, beam select 8:1    +443.2    +609.0
               to 4:1
proj_reduced   ``peak_q``, beam peaks, write decode 8 to 4     +480.4    +460.7
ingest_reduced ``u_table.shadow_q``, shadow write, entry       +355.1    +431.9
               decode 256 to 32
ingest_reduced ``u_table.shadow_owner_q``, old entry of a      +374.5    +421.1
               shadow write, entry select 256:1 to 32:1
ingest_reduced ``u_table.rd_*``, host read, entry select       +557.2    +712.2
               256:1 to 32:1
ingest_reduced ``u_table.active_q``, commit copy               +605.4    +679.9
ingest_reduced ``u_table.lookup_*``, beat lookup, entry        +749.2    +822.0
               select 256:1 to 32:1
============== =============================================== ========= =========

On these paths the reduced designs show from 19.7 ps less to 212.5 ps more
slack than the full units, so a layout of a reduced design does not time the
shortened selects as the chip would. The beam selects of ``qh_proj`` lose one
of three levels and the entry selects of ``qh_ingest`` three of eight. In the
full units every path of the table but ``coef_q`` has more slack than the
unit's worst path, by 109 ps or more in ``qh_proj`` and by 64 ps or more in
``qh_ingest``. ``mvu_file_reduced`` shortens no select of the Z file.

Smaller sizes were synthesized first and set aside. ``qh_proj`` with 2 beams
gave 23,128 cells and +372.5 ps on the coefficient sums, 140 ps more than the
full unit, because ABC mapped that path in 17 cells against 20 and the sum
drove 2 loads against 8. ``mvu_file`` with 16 elements a column in both files
gave 23,276 cells and +168.3 ps on the Z read select, 92 ps more than the
full unit, because the select lost one of its six levels. ``proj_reduced`` is the
largest of the three designs at 32,374 cells, which is below the 40,000-cell
line.

Results
~~~~~~~

The table is the output of ``make pnr-report`` for the designs that have
been laid out with the present config and SDC. Cells are those of the flow's
synthesis, before buffering and hold repair. Slack is in ps, and the input
hold column is the worst hold path at BC that starts at an input port.

=================== ====== ====== ======== === ======== ======= ======== ======= ============= ======
design              cells  nets   unrouted DRC setup WC hold WC setup BC hold BC input hold BC result
=================== ====== ====== ======== === ======== ======= ======== ======= ============= ======
qh_wstore_read      2,830  3,589  0        0   +328.7   +0.0    +509.5   +0.0    +0.0          met
qh_wstore_row       12,380 27,532 0        0   +302.2   +62.6   +670.5   +26.5   +26.5         met
qh_wstore_host      16,442 30,920 0        0   +242.4   +45.0   +624.6   +24.5   +24.5         met
qh_wstore_stage     22,309 27,278 0        0   +255.6   +43.3   +575.2   +29.2   +29.2         met
qh_bf_scale         1,355  1,563  0        0   +345.0   +11.1   +792.8   +16.6   +16.6         met
qh_mvu_norm         1,510  1,614  0        0   +627.1   +44.3   +938.6   +33.2   +33.2         met
qh_bf_tree          1,947  2,715  0        0   +509.2   +42.2   +863.4   +31.0   +31.0         met
qh_bf_cmac          2,428  2,514  0        0   +144.8   +79.8   +696.8   +37.7   +48.4         met
qh_acm_load         3,603  4,304  0        0   +506.0   +30.2   +595.2   +24.0   +24.0         met
qh_mvu_tri          3,702  4,672  0        0   +526.9   +44.0   +602.3   +31.8   +31.8         met
qh_mvu_seq          4,263  6,132  0        0   +55.0    +69.9   +390.7   +38.0   +40.0         met
qh_acm_entry        5,011  5,966  0        0   +65.8    +4.2    +663.0   +11.9   +11.9         met
qh_mvu_datapath     6,713  8,165  0        0   +190.6   +0.0    +436.8   +0.0    +0.0          met
qh_bf_acc           8,260  8,715  0        0   +325.0   +29.0   +779.7   +23.8   +23.8         met
qh_bf_out           9,209  11,052 0        0   +104.2   +50.1   +448.6   +5.4    +34.5         met
qh_dma              10,299 12,584 0        0   +64.7    +0.0    +510.2   +0.0    +0.0          met
qh_acm_rdport       12,593 16,175 0        0   +364.0   +62.0   +549.3   +35.0   +35.0         met
qh_mvu_lane         12,130 11,740 0        0   +484.9   +6.4    +1063.8  +12.0   +12.0         met
qh_sched            12,618 13,981 0        0   +91.8    +30.0   +370.4   +22.8   +22.8         met
qh_regs_control     15,997 17,629 0        0   +242.7   +4.1    +519.4   +11.4   +11.4         met
qh_acm_ctrl         22,133 21,011 0        0   +176.3   +44.5   +457.2   +25.3   +25.3         met
qh_wstore_bank      16,795 16,753 0        0   +10.2    +54.6   +307.5   +34.3   +34.3         met
qh_regs_results     20,607 20,227 0        0   +17.5    +6.8    +308.9   +12.7   +12.7         met
qh_blank            23,250 22,243 0        0   +246.6   +39.7   +606.5   +24.0   +24.0         met
qh_bfp              23,491 27,173 0        0   +202.2   +21.9   +596.3   +4.4    +12.7         met
qh_mgs              25,491 27,011 0        0   +140.9   +54.3   +512.0   +6.9    +17.1         met
qh_proj_reduced     32,374 34,125 0        0   +107.3   +38.0   +530.7   +28.0   +28.0         met
qh_ingest_reduced   26,356 27,295 0        0   +43.1    +36.4   +357.1   +3.0    +8.8          met
qh_mvu_file_reduced 25,071 24,640 0        0   +104.4   +3.4    +635.3   +9.8    +9.8          met
=================== ====== ====== ======== === ======== ======= ======== ======= ============= ======

Every design in the table meets every layout criterion. The rows of
``qh_blank``, ``qh_sched``, ``qh_dma`` and ``qh_acm_ctrl`` are from runs on the
RTL with pulse blanking. Those of ``qh_regs_control`` and
``qh_ingest_reduced`` are from the RTL before it, whose blanking changes have
been synthesized per unit but not laid out. A layout of ``qh_regs_control``
on the new RTL was stopped in detailed routing to free the machine.
``qh_wstore_bank`` missed setup at WC by 69.5 ps in its first attempt, on the
projected-bank choice, a combinational path of 16 cells from the ``gen`` input
port through the generation compare and the slot select to the
``read_projected`` output port. The sub-unit's 500 ps input and output delays
left 667 ps for it, where in the full unit the generations come from flops
and ``read_projected`` went on to the stage 1 register in ``wstore_read``.

That register now sits in ``qh_wstore_bank`` (weight store document, section
Weight read), with no change at the ports of ``qh_wstore``. The path keeps its
depth but ends at the register, so it has the period less the input delay.
The sub-unit was synthesized and timed before and after the change by the
flow steps of ``make synth-unit UNIT=wstore PNR_DESIGN=qh_wstore_bank``, and
its second layout, on this RTL, met every criterion with +33.0 ps of setup
slack at WC. The commit decision has since gained the remap bits of the
deciding boundary and the flag of a remap during the solve, and the layout on
that RTL, which the table gives, meets every criterion with +10.2 ps of setup
slack at WC. Its worst path is again a port-to-port path of the shift read,
from the ``read_shift_slot[0]`` input through the slot select to the
``read_shift[2]`` output, which the sub-unit's 500 ps port delays leave
667 ps. In the full unit that path starts at a flop of ``wstore_read``.

================= ==================================== ====================================
figure at WC      before                               after
================= ==================================== ====================================
cells             16,627                               16,702
worst setup path  ``gen[21]`` to ``read_projected``,   ``read_shift_slot[1]`` to
                  16 cells (4 buffers), +21.7 ps       ``read_shift[13]``, 13 cells (7
                                                       buffers), +189.6 ps
choice path       the worst path                       ``gen[18]`` to the ``s1_projected``
                                                       register, 16 cells (5 buffers),
                                                       +470.3 ps
================= ==================================== ====================================

The timing script lists only the ten worst endpoints, so the choice path after
the change was reported with ``report_checks -from [get_ports gen*]`` on the
same netlist.

The wait limit of memory-window reads adds a 10-bit timer and a few flags to
``qh_regs_control``. The sub-unit was synthesized and timed before and after
that change by the flow steps of ``make synth-unit UNIT=regs
PNR_DESIGN=qh_regs_control``, and its layout on that RTL met every
criterion with +179.7 ps of setup slack at WC, against +164.7 ps before.

================== =================================== ===================================
figure             before                              after
================== =================================== ===================================
cells              15,849                              15,796
worst setup at WC  ``ingest_csr.boundary`` to          the same path, +388.8 ps
                   ``sched_csr.stats_capture``,
                   +409.7 ps
window answer path not among the ten worst endpoints,  ``qstore_rd.rvalid`` to
                   which reach +807.2 ps               ``s_axil_rdata``, +773.5 ps
worst hold at BC   +12.1 ps                            +10.0 ps, ``ingest_csr.boundary``
                                                       to ``dma_csr.stats_due``
================== =================================== ===================================

Both worst setup paths run from an input port to an output port through
logic that the change does not touch, and differ only in buffering.

``IRQ_STATUS.WINDOW_TIMEOUT`` adds one event flop, fed by the registered
timeout of the wait limit, and one bit each to ``IRQ_STATUS`` and
``IRQ_ENABLE``. The same ``make synth-unit`` run on that RTL gives 15,824
cells, a worst setup slack at WC of +403.0 ps on the same port-to-port path,
+773.5 ps on the window answer path and +12.1 ps of hold at BC. The
``paths`` target of the synthesis makefile gives the new endpoints at least
+1,015.8 ps of setup slack (the ``IRQ_STATUS`` bit), and ``irq`` +1,448.5 ps.
Its layout on this RTL, with VERSION at 1.0, meets every criterion with
+242.7 ps of setup slack at WC and +11.4 ps of hold at BC, and the table
gives it.

``qh_ingest_reduced`` missed hold at BC by 6.9 ps in its first attempt, which
repaired hold to zero slack, from ``u_frame.beat_data[23]`` through a hold
buffer to ``wd_in[23]`` of a capture macro, whose clock arrives 28 ps after
the flop's and whose hold time is 50 ps. Its setup slack at WC was +44.1 ps
and its input hold at BC +0.6 ps. Its second attempt repaired hold with a
20 ps margin (``HOLD_MARGIN``) and meets every criterion, with +3.0 ps of
hold slack at BC and +8.8 ps of input hold. The table gives the second.

``qh_mvu_file_reduced`` misses setup at WC by 14.0 ps in its first attempt,
on the worst path of its synthesis, from the ``z_col[1]`` input port through
the read select of the Z file to the ``z_data[48]`` output port. The path is
combinational from port to port, so the sub-unit's 500 ps input and output
delays leave it 667 ps, and ``z_col[1]`` fans out to 16 select gates through
two placement buffers and an AND3 cell of 112 ps. The same select is whole in
the full unit, so the full ``mvu_file`` would miss the same way.

The read addresses of both files are now registered in ``qh_mvu_file``
(``z_col_q``, ``z_pair_q``, ``v_col_q`` and ``v_pair_q``), and ``qh_mvu_seq``
sends the address of the next cycle's micro-op. The select therefore starts
at a flop, and the shift and magnitude lookups of the renormalization use the
same registered address, which leaves the file with no path from an input
port to an output port. The select still reads the file as it stands, so the
cycle counts and every result are those of the combinational read. The
sequencer forms candidate addresses for a command accepted from either port,
for a step and for a held micro-op, each from flops or from one command port,
and the port choice, the accept and the step select one of them last. The
synthesis runs on the new RTL give these figures.

=================== ======= ======== ======= =============================================
design              cells   setup WC hold BC worst setup path
                            (ps)     (ps)
=================== ======= ======== ======= =============================================
mvu_file            44,498  +454.4   +12.1   ``z_col_q[1]`` through the Z select to
                                             ``z_data[32]``
mvu_file_reduced    25,071  +479.5   +12.1   ``z_pair_q[3]`` through the Z select to
                                             ``z_data[39]``
mvu_seq             4,263   +140.0   +17.4   ``pend_v[2]`` through the hazard and issue
                                             decode and the address select to
                                             ``next_v_pair[1]``
=================== ======= ======== ======= =============================================

The worst hold path of both file designs runs from a read address input port
(``next_v_col`` in ``mvu_file``, ``next_z_col`` in ``mvu_file_reduced``)
straight into its address flop, against +23.9 ps before. On the RTL before the change ``mvu_seq`` gave +222.7 ps,
from ``pend_z[1]`` to ``gnt[0]``, so the new address select takes 83 ps of
the sequencer's port-to-port margin. A first version that formed the address
from the whole next state gave +39.9 ps, from ``pend_z`` through the hazard,
issue and accept decode and the column lookups to ``next_v_col``. Both layouts on the new RTL meet every criterion, and the table gives them.
The second attempt of ``mvu_file_reduced`` has +104.4 ps of setup slack at
WC and +9.8 ps of hold at BC, and its detailed routing took 45 minutes on
four threads with a peak of 10.1 GB. ``mvu_seq`` has +55.0 ps at WC, against
+177.5 ps in its layout of the RTL before the change, and +38.0 ps of hold
at BC.

``qh_mgs`` missed hold at BC in its first attempt by 1.8 ps from
``u_ctrl.u_cmd.store_wdata[4]`` to the write data of its Q-store macro, and by
0.2 ps from ``hostrd.addr[8]`` to the address of that macro. Its second
attempt repaired hold with a 5 ps margin (``HOLD_MARGIN`` in
``syn/config.mk``), which reached +5.0 ps on the global-route estimate. On the
routed parasitics it misses hold at BC by 1.6 ps from
``u_ctrl.u_cmd.store_wdata[76]`` through a hold buffer to ``wd_in[76]`` of the
first Q-store macro, whose clock arrives 35 ps after the flop's and whose hold
time is 50 ps, and it meets input hold with +3.5 ps. Both attempts were laid
out before the solve learned to drop a warm-start column cut by a remap, and
before the write enable of its Q store was gated by a registered generation
compare and by the slot's ``slotmap.remap`` bit. The third attempt, on the
present RTL with a 15 ps margin, was stopped twice in detailed routing by the
out-of-memory killer while other layouts shared the machine, and its third
run meets every criterion, with +10.0 ps of hold slack at BC, +20.9 ps of
input hold and +102.4 ps of setup slack at WC. Its fourth attempt, on the
present RTL, where a warm-start column is also marked valid only when no
remap came during the solve, misses hold at BC by 2.0 ps on the same kind of
path, from ``u_ctrl.u_cmd.store_wdata[82]`` to the write data of a Q-store
macro, with +139.7 ps of setup slack at WC and +15.6 ps of input hold. Its
fifth attempt went on from the same placement with a 25 ps margin
(``HOLD_MARGIN``) and meets every criterion, with +6.9 ps of hold slack at
BC, +17.1 ps of input hold and +140.9 ps of setup slack at WC. Its detailed
routing took 22 minutes on four threads with a peak of 11.6 GB. The table
gives the fifth attempt. The other designs were laid out on the present RTL. Every
sub-unit but ``qh_bf_out`` took 10 to 45 minutes on the shared machine,
``qh_mvu_lane`` 54 minutes, ``qh_regs_control`` 57 minutes, ``qh_sched`` 32
minutes and ``qh_dma`` 33 minutes. ``qh_bfp`` took 1.7
hours and ``qh_bf_out`` 4.5 hours on a machine loaded by
three layouts and several simulation builds.
A hold slack of +0.0 ps belongs to a port-to-port path with no cell, such as
``seq_ctl`` to ``lane_ctl`` in ``qh_mvu_datapath`` or ``m_axi_rdata`` to
``wload.st_data`` in ``qh_dma``, where the 20 ps minimum input delay and the
-20 ps minimum output delay cancel.

The designs laid out before, ``qh_sched`` and ``qh_regs`` on the RTL before
the statistics export and ``qh_dma`` before its skip output was registered,
all met every criterion with the port delays taken from the ideal clock
edge. Those results are superseded by the change below. ``qh_sched``,
``qh_dma``, ``regs_control`` and ``regs_results`` have been laid out again.

``qh_wstore_read`` stopped in pin placement, because its 3,520 ports need a
die edge of 338 um and a 40% die of its 2,832 cells offers 112 um. The config
now gives the designs whose ports outnumber the die edge at 40% a lower
utilization (``PIN_LIMITED`` in ``syn/config.mk``: ``wstore_read``,
``wstore_row``, ``wstore_host``, ``wstore_stage`` and ``acm_rdport``, from
their port counts of 3,203 to 7,833). Their cells are still placed at the same
density, so only the wires to the ports grow. ``wstore_read`` and
``acm_rdport`` have run with it and meet every criterion.

``wstore_row``, ``wstore_host`` and ``wstore_stage`` reached detailed routing
on such dies (3%, 4% and 8%, before ``wstore_row`` moved to a 3.8% die that
was never routed) and were stopped there by the kernel's
out-of-memory killer at 10.6 GB, 12.4 GB and 14.4 GB while other layouts
shared the machine. The router's memory grows with the die and with the pin
count. These three designs now place their pins one track apart on M4 and M5
instead of two (``PIN_SPACING`` in ``syn/config.mk``, passed to the pin placer
as ``-min_distance 1 -min_distance_in_tracks``). An edge then takes twice the
pins, so the die side halves and the die area falls to a quarter.
``wstore_stage`` has the most cell area of the three, and at 30% its die is
set by its cells rather than by its pins.

================ ===== ========= =========== ========= ========= =========
design           ports cell area utilization die side  die side  pin slots
                       (um2)     before, now before    now
                                             (um)      (um)
================ ===== ========= =========== ========= ========= =========
``wstore_row``   7,686 1,358     3%, 15%     215       97.2      7,976
``wstore_host``  7,833 1,418     4%, 15%     190       99.2      8,148
``wstore_stage`` 6,541 3,727     8%, 30%     218       113       9,300
================ ===== ========= =========== ========= ========= =========

The slots of ``wstore_stage`` are worked out at the 82 slots per um of die
side of the other two, because its floorplan has not run.

The second attempts have been taken through the flow's targets up to global
routing (``PNR_DESIGN=qh_wstore_row`` and so on), one step at a time on the
shared machine, where each step got a fifth to a quarter of a core and was
paused for up to 30 minutes when memory ran low. ``wstore_row`` passed
floorplan, placement and clock tree synthesis. Its global placement took 26
minutes, and the placer's congestion estimate was 1.21 for the worst 0.5% of
the die, where the port nets meet the cells. Clock tree synthesis built a tree
of 59 buffers, and the hold repair that follows it inserted 1,574 buffers on
350 endpoints and left no hold violation. The estimated worst setup slack is
+362.1 ps. Its global routing was stopped before it finished. ``wstore_host``
passed floorplan, global placement (32 minutes) and timing repair, and was
stopped in detailed placement. ``wstore_stage`` has only been synthesized. No
step of the three took more than 0.72 GB up to global routing.

``wstore_row`` then went on to detailed routing, where it was stopped once by
the out-of-memory killer at 5.8 GB with four other layouts beside it. Its
restart of detailed routing, beside one other layout, took 25 minutes on four
threads with a peak of 9.1 GB, and the design meets every
criterion with +302.2 ps of setup slack at WC and +26.5 ps of hold at BC.
``wstore_host`` went on from its placement in the same way. Its detailed
routing took 50 minutes on four threads with a peak of 9.5 GB, and it meets
every criterion with +242.4 ps of setup slack at WC and +24.5 ps of hold at
BC. ``wstore_stage`` reached detailed routing in its second attempt and was
stopped there by the out-of-memory killer, when a third layout beside it
grew by 14 GB within minutes. Its third attempt went on from global routing
with two other layouts beside it, took 40 minutes on three threads with a
peak of 11.0 GB, and meets every criterion with +255.6 ps of setup slack at
WC and +29.2 ps of hold at BC. The table gives the three runs.

``wstore_ram`` stopped in detailed placement on its first attempt, when one
buffer that the timing repair had put on a port net found no site. Nearly
every one of its 17,440 ports goes straight to a data pin of one of its 31
macros, and each macro has all of its pins on its left side. On the square
40% die of 463 um the ports fill the whole edge, so most port nets have to
cross the die to reach their macros. The config now gives it an 850 x 200 um
die with the macros placed by hand in two rows along the long edges
(``syn/wstore_ram_macros.tcl``), a channel of 19.7 um at the pin side of each
macro, and the address and control pins of both rows facing the middle. The
four beats of one column of the quiescent RAM sit next to each other, because
the projector's read selects between them. Pin placement then puts the
ports beside their macros, with a wire length estimate (HPWL) of 70 um per
port net on average.

With this floorplan the flow's ``floorplan`` and ``place`` targets pass
(``PNR_DESIGN=qh_wstore_ram``), and detailed placement leaves no violation.

=============================== ========
instances after placement       count
=============================== ========
end caps and tap cells          22,680
port buffers                    16,643
buffers of the timing repair    4,078
synthesized cells and macros    11,696
total                           55,097
=============================== ========

The end caps are many because the macro rows cut the cell rows, and they
hold no logic. The timing repair inside global placement found 1,447 slew,
40 capacitance and 535 long-wire violations in its first pass, with the
cells still clustered, and 29 slew and 83 long-wire violations in its
second. The repair after global placement added nothing. The synthesized
cells are the 12,843 of synthesis less the 1,147 buffers that the flow
removes before placement. The flow's instance count thus exceeds the
synthesized cells by 43,401 although the timing repair added only 4,078
buffers, so the 48,251 instances of the first attempt do not show how much
its timing repair added.

The estimated setup slack at WC after detailed placement is -77.6 ps, and
hold is -11.0 ps before the clock tree and its hold repair. A
``report_checks`` run on the placed database gives the worst setup path
from the ``wproj.q_req`` input through the arbitration to the write enable
of the macro of beat 0 and column 0, through nine repair buffers in series.
The enable and address nets of one beat reach six macros spread over 530 um
of the row, because the four beats of a column sit together.

The second attempt first grouped the macros by beat, with each beat in three
neighbouring positions of both rows (columns 0 to 2 below, 3 to 5 above) and
the projected bank placed in the same way. The enable and address pins of a
beat then lie within 106 um of each other, but the four macros that the
projector's read select joins for one output bit are spread over 477 um of
one row. Global placement needed a routability inflation of 90% of the cell
area, and it diverged near its end and fell back to a snapshot with a wire
length of 3,200,000 um. Its estimated setup slack at WC after global
placement and after the repair that follows it is -261.0 ps. The worst path runs from the ``wproj.q_req`` input
to the ``wproj.q_gnt`` output, a path with both 500 ps port delays, and
spends 283 ps in buffers between the input and the arbitration cells and 241
ps between those cells and the output. The pin placer had put
``wproj.q_req`` on the right edge (x = 850 um), 380 um from the arbitration
cells (x = 470 um), because the data ports take up most of the long edges.
The address pins of the beat 0 macros miss by up to 182.2 ps. The beat
grouping was dropped, and the macros stay in the column floorplan above.

The arbitration ports (the stage 1, host, group and projector request and
grant ports, ``active_bank``, ``clk`` and ``rst_n``) are now kept on the
bottom edge between x = 290 um and x = 370 um, below the middle of the
quiescent RAM, by ``syn/wstore_ram_pins.tcl``, which runs before pin
placement. With the column floorplan, pin placement gives a wire length
estimate of 1,262,374 um for the port nets, against 1,894,433 um for the beat
grouping. A run of the beat grouping with the same port constraint was
stopped by the kernel's out-of-memory killer in global placement, with the
shared machine out of memory.

With the port constraint, the column floorplan's global placement needed a
routability inflation of 9% and converged. Its estimated setup slack at WC
after global placement is -200.9 ps, with one failing endpoint (total
negative slack -200.9 ps), and hold is -11.0 ps before the clock tree. Every
path into a macro pin now meets setup, and the worst of the others is the
projector's read select at +69.3 ps (``q_rvalid_beat`` to
``wproj.q_rdata[349]``). The failing path runs from the ``loaded[163]``
input through the 256:1 select of ``loaded[lock_channel]`` to the
``wproj.lock_loaded`` output, with both 500 ps port delays and 868 ps
between the ports. The 256 ``loaded`` inputs are left to the pin placer,
which put ``loaded[163]`` at x = 559 um and ``wproj.lock_loaded`` at
x = 359 um on the bottom edge, and the cells of the path lie between
x = 384 um and x = 587 um and up to y = 181 um. In the full unit ``loaded``
comes from flops of ``qh_wstore_stage``. The repair after global placement
left the estimate as it was, and detailed placement placed 54,945 instances
with no violation and an estimated setup slack at WC of -198.3 ps, again with
one failing endpoint, and -11.0 ps of hold. Clock tree synthesis and routing
have not been run for ``qh_wstore_ram``, so it has no row in the table.

That select is now registered. ``qh_wstore_ram`` samples
``loaded[lock_channel]`` in the cycle of the lock's shift read and drives
``wproj.lock_loaded`` from that flop, which ``qh_proj`` reads only with
``lock_gnt`` in the next cycle (weight store document, section Projector).
The ports of the sub-unit are unchanged. The select now has the period less
the input delay, the output leaves a flop, and no path joins a ``loaded``
input to an output port. The sub-unit was synthesized and timed before and
after the change by the flow steps of ``make synth-unit UNIT=wstore
PNR_DESIGN=qh_wstore_ram``.

================= ==================================== ====================================
figure at WC      before                               after
================= ==================================== ====================================
cells             12,843                               12,865
worst setup path  ``wproj.q_req`` to ``host_grant``,   ``s1_valid`` to ``row_take[1]``,
                  +357.5 ps                            +353.9 ps
select path       ``loaded[233]`` to                   ``loaded[209]`` to the
                  ``wproj.lock_loaded``, 7 cells,      ``wproj.lock_loaded`` register,
                  +371.9 ps                            7 cells, +848.4 ps
lock_loaded port  the select path                      from the register, +1,067.9 ps
================= ==================================== ====================================

Both worst setup paths run from an input port to an output port through the
arbitration, which the change does not touch, and differ only in buffering.
The timing script lists only the ten worst endpoints, so the select and the
port were reported with ``report_checks -from [get_ports loaded*]`` and
``-to [get_ports wproj.lock_loaded]`` on the same netlists.
``syn/wstore_ram_pins.tcl`` still keeps ``wproj.lock_loaded`` on the bottom
edge with the arbitration ports. A port driven by a flop does not need that,
and the list was left as it was.

The third attempt, on this RTL, passed placement, clock tree synthesis and
global routing. After global routing the estimated setup slack at WC is
-28.2 ps (total -52.4 ps), and the one hold violation is -0.2 ps, from the
``stage_rows[4616]`` input to the write data of a quiescent macro, which the
router's repair has not yet seen. The failing setup path is the projector's
read select, from the ``q_rvalid_beat[0]`` flop through five buffers of its
fan-out tree, a NAND2, two wire buffers, the select and a
wire buffer to the ``wproj.q_rdata[745]`` output. The flop's clock arrives
557 ps after the source and a macro's as early as 411 ps, because the clock tree
spans the 850 um die. Detailed routing started beside two other layouts, took
14.1 GB within three minutes, before its first iteration, and was stopped so
that the others could finish, so the sub-unit has no row in the table and
its best figure is the -28.2 ps estimate. A copy of the ``q_rvalid_beat``
flop beside each column of the quiescent RAM would take the fan-out tree off
this path, and a register on ``wproj.q_rdata`` would take the output wire
off it at a cycle of read latency for the projector.

The first of these is now made. ``qh_wstore_ram`` registers the read select
once per 64 bits of ``wproj.q_rdata``, one-hot, in 24 groups of four flops
that synthesis keeps apart (``keep`` on their ``always_ff`` blocks, without
which yosys merged them into one). The read latency and the data are
unchanged. The fourth attempt, on this RTL and alone on the machine apart from
short simulations, gave these estimates.

======================= ========= ========== ==========
step                    instances setup WC   hold BC
======================= ========= ========== ==========
global placement        49,257    +112.7 ps  -11.0 ps
detailed placement      49,259    +99.9 ps   -10.9 ps
clock tree              51,401    +2.8 ps    +0.0 ps
global routing, repair  52,026    +8.4 ps    +0.2 ps
======================= ========= ========== ==========

After global routing the worst setup path runs from the ``s1_valid`` input
through the arbitration to the enable of a select register, and no endpoint
fails. Detailed routing was killed by the kernel's out-of-memory killer after
5 minutes 41 s, in its first iteration, with 24.3 GB resident on six threads.
It had reported 44 pin-access failures (DRT-0255) at the ``rd_out`` and
``wd_in`` pins of the quiescent macros. The sub-unit therefore still has no
row in the table, and its best figure is the +8.4 ps estimate after global
routing. A further attempt needs a machine to itself with fewer router
threads, from the global-routing result.

The port delays are taken from the clock at one flop of the design (the
``-reference_pin`` of ``set_input_delay`` and ``set_output_delay``), because
the neighbours of a unit are flops on the same chip clock tree. Before clock
tree synthesis the clock is ideal and the reference adds nothing. After it,
the port paths see the tree's insertion delay at both ends, at each corner,
as they will on the chip. The first layouts took the delays from the ideal
clock edge instead. Their port paths gained the insertion delay on setup and
lost it on hold, so hold repair padded every input for it (5,933 buffers in
``qh_dma``, 18,579 in ``qh_bfp``) and a design took one to four hours. Any
flop serves as the reference, because the tree is balanced, and its skew to
the others is part of the reported slack. ``syn/pnr_hold.tcl`` lifts the
resizer's cap of 20% of the instances on hold buffers, at which ``qh_dma``
stopped under the ideal-clock delays.

Hold at the unit inputs is checked with the SDC's 20 ps minimum input
delay after the flow's hold repair, and it is met in every design in the
table. Of the units with input-to-macro hold misses in the synthesis run,
``qh_bfp`` meets input hold at BC after repair with +12.7 ps, ``qh_mgs``
missed it by 0.2 ps in its first attempt and meets it with +3.5 ps in its
second, and ``qh_wstore`` and ``qh_ingest`` have not finished layout.

Gate-level checks
-----------------

``make gate`` checks the ``qh_top`` netlist that ``make synth`` wrote
(``build/syn/results/asap7/qh_top/base/1_2_yosys.v``, or ``GATE_NETLIST``).
It runs outside CI and fails if the netlist, a cell model, a Liberty file or
a tool is missing.

================ ========= ===================================================
target           simulator check
================ ========= ===================================================
``gate-reset``   Icarus    every control output known after reset, starting
                           from X (``dv/gate/tb_qh_gate_reset.sv``)
``gate-test``    Verilator top-level test ``GATE_TEST`` (``beam_unloaded_zero``
                           by default), seed ``GATE_SEED`` (1), in the C++
                           harness against the model
``gate-flat``    Yosys     the netlist rewritten for ``gate-test``, as below
================ ========= ===================================================

The two simulations model the standard cells in different ways. Both use the
macro models in ``rtl/asap7``, and neither simulates any delay.

``gate-reset`` reads the netlist as written, with the platform's RVT
behavioural models at TT from ``$FLOW_HOME/platforms/asap7/verilog/stdcell``
and ``empty.v``. Icarus reads the sequential models with their UDP tables, so
every flop holds X until it is reset.

``gate-test`` does not use the platform's Verilog models. Verilator did not
finish converting the netlist as 700,000 cell instances, so ``gate-flat``
rewrites it with yosys first (``scripts/gate_flat`` and
``syn/gate_flat.tcl``) into ``build/gate/test/flat``, on every run:

- The netlist is split into ``qh_top`` and its twelve units (``GATE_UNITS`` in
  the Makefile, read from ``TOP_UNITS``). Each unit is renamed after its RTL
  module (``qh_bf$qh_top.u_bf`` becomes ``qh_bf``), and every escaped name of
  two parts loses its dot (the port ``snap.tags`` becomes ``snap__tags``),
  because the library wrapper that Verilator writes cannot carry an escaped
  name.
- The platform's RVT TT Liberty files of the AO, INVBUF, OA and SIMPLE
  groups are read without ``-lib``, so each combinational cell is replaced by
  the AND, OR and NOT gates of its Liberty ``function`` when the module is
  flattened. Nothing is optimized beyond removing unused cells and wires.
- The flops and the macros stay cells. ``DFFHQx4``, the only flop in the
  netlist, is simulated with ``dv/gate/asap7_dffhqx4.v``, a positive-edge D
  flop, because Verilator cannot read the UDP table of the platform model.

Each unit is then verilated on its own into a library (``--lib-create``),
two at a time (``GATE_JOBS``), the libraries are compiled at ``-O0``, and
the flattened ``qh_top`` is built over them with the harness. One Verilator
run over the whole flattened netlist passed 7.7 GB and was stopped, which is
why the units are split. The build starts from a random state, as the RTL
tests do.

``beam_unloaded_zero`` uses the top's ports only. It loads five channels
through the descriptor ring on ``m_axi``, sends six spectra at full rate,
checks every output beat against the model and reads the output counters
over AXI4-Lite.

The reset testbench holds every input idle and ``rst_n`` low for 16 cycles.
Before the first clock edge it requires some control outputs to be unknown,
which shows that the netlist started from X. From the first cycle after reset
to the end of the run it checks at every falling edge that these are known:

- ``s_axis_tready``, ``m_axis_tvalid``, ``m_axis_tlast`` and ``irq``
- the valid and ready outputs of ``s_axil`` and ``m_axi``
- ``s_axil_bresp``, ``s_axil_rresp``, ``m_axi_awid``, ``m_axi_arid`` and
  ``m_axi_wlast`` while their valid is high

After 400 quiet cycles it reads ``ID`` (which must read 0x51485246), writes
``IRQ_ENABLE``, reads ``STATUS`` and runs 400 more cycles.

``gate-reset`` runs first, so a Verilator build that fails does not hide it.
Each Verilator step and the test are cut after ``GATE_TIMEOUT`` seconds
(3,600) and then fail.

The results below are from the ``make synth`` netlist in the table of the full
top above, with two jobs (``GATE_JOBS``) on an 8-core machine with simulation
builds beside them. Peak memory is the largest resident size of the run.

============== ======== =====================================================
target         result   run time and peak memory
============== ======== =====================================================
``gate-test``  passed   8 minutes, 3.7 GiB
``gate-reset`` passed   3.5 minutes, 7.3 GiB in the Icarus compile
============== ======== =====================================================

Not run
-------

The following were not run or did not finish, and none of them counts as
passed:

- ``make pnr`` to the end of ``wstore_ram``, which passed global routing
  on the present RTL, and whose detailed routing was stopped for memory.
- ``make gate-test`` with any test but ``beam_unloaded_zero`` or any seed
  but 1. No gate-level run has simulated delays, and the Verilator run has
  not used the platform's Verilog models of the combinational cells.
