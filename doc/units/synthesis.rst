Synthesis and timing
====================

The block is synthesized for ASAP7 with the stock OpenROAD flow scripts
(ORFS), found through ``$FLOW_HOME``. Yosys reads the RTL through its slang
front end with ``QH_ASAP7`` defined, so every array over 4,096 bits is tiled
from the platform's memory macros and the macros are kept as black boxes
from their Liberty views. Each unit is synthesized on its own, with its
interface ports brought out as flat ports named ``interface.signal`` (slang's
``--allow-toplevel-iface-ports``), so no wrapper modules are needed. The full
top is synthesized from the same config as ``qh_top``.

Targets
-------

All targets are run from ``syn/`` and write only under ``build/syn/``.

======================== =====================================================
command                  result
======================== =====================================================
``make synth``           ``qh_top`` synthesized and timed at WC and BC
``make synth-unit UNIT`` one unit (``UNIT=bf``, ``acm``, ...) synthesized and
                         timed at WC and BC
``make storage``         on-chip storage counted from the ``QH_ASAP7``
                         netlist against 3,400,000 bits
``make pnr``             the stock flow through routing and the final report
                         for the units in ``PNR_UNITS``
======================== =====================================================

``make pnr`` is a release step and is not part of CI. The flow reports land in
``build/syn/{logs,reports,results}/asap7/qh_<unit>/base``, and the timing
report of a unit is ``logs/.../timing.log`` there.

Flow settings
-------------

``syn/config.mk`` is the one config for every unit and for the top, selected
by ``UNIT``. It takes the unit's file list from ``rtl/qh_<unit>.f`` without
the bound checkers. Synthesis runs with ``SYNTH_ARGS = -noabc`` on the coarse
passes, and ORFS maps the result with its ABC speed script. The platform
adder map is left out. Timing uses two corners, WC (slow, 100 C, 0.63 V) and
BC (fast, 25 C, 0.77 V), each with the standard cells and the six memory
macros.

``SYNTH_MEMORY_MAX_BITS`` is raised to 10,240 bits because two arrays above
4,096 bits are meant to be logic: the triangle order table in ``qh_tri_lut``
is a 160x64 constant ROM, and the Q and Z vector files of ``qh_mvu`` are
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
=================== ======= ===================================================

Before placement the timing script treats two nets differently from the
layout flow. The reset input is a false path, because ``rst_n`` is one
unbuffered net until the floorplan buffers it. High-fanout nets are buffered
with ``repair_design -pre_placement`` first, because yosys leaves the address
and enable nets of the macros unbuffered (one gate driving 151 macro pins
in ``qh_acm`` reads as a 4 ns path). Wires are of zero length and clocks are
ideal. Buffering without placement builds chains rather than trees, so nets
with a fanout in the hundreds are pessimistic and every other path is
optimistic.

Results
-------

The figures below come from the working tree of the synthesis run. Cells
and area are those of the yosys netlist, macros included, before buffering.
Setup slack is the worst at WC and hold slack the worst at BC.

======== ======= ========== ============= ============
unit     cells   area (um2) setup WC (ps) hold BC (ps)
======== ======= ========== ============= ============
bf       189,761 29,120     +131          +9
acm      128,050 52,060     +378          +8
wstore   99,190  94,239     +387          -30
bfp      23,491  4,358      +563          -30
sched    6,302   749        +442          +23
regs     11,457  1,560      +813          +12
dma      8,503   1,278      +349          +7
ingest   44,395  7,067      +362          -0.2
mvu      83,850  11,981     +191          +24
mgs      24,509  8,616      +213          -7
proj     42,716  5,264      +277          +23
======== ======= ========== ============= ============

The ``qh_ingest`` figures come from RTL that was still being completed and
has changed a little since, so they are preliminary. The other units were
synthesized from their present RTL, ``qh_dma``, ``qh_mgs`` and ``qh_proj``
after their fixes and ``qh_mvu`` after the rework below.

Setup fixes
-----------

Every unit meets setup at WC. Four units failed in the first run and were
fixed in the RTL. In ``qh_acm`` a read-port request granted in its own cycle
became the pass stall, which gated the update of ``snap_count_q[begin_slot]``
through a 32-way select in the same cycle (-167 ps), so the RAM read of a
granted request now happens one cycle after the grant, from registered
address and flags, with the port's latency unchanged. The projector's vector
command was an unregistered beam multiplexer driving ``vec.cmd`` (-140 ps),
the scalar unit of ``qh_mgs`` selected its operands in the cycle of the first
multiply stage (-5 ps), and the export's skip event came straight from the
close information (-0.6 ps). The table above is from the re-synthesized
units.

The multiplier stage of ``qh_bf`` is its worst path (``u_array.sample_re``
to ``u_cmac.k1``, +131 ps), followed by the four-beat accumulator
(``u_acc.acc``, +138 ps). The scaling stage is not among its ten worst
endpoints.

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
grant path. The worst path is now the product shift in the lane
(``u_lane.round_wrap2_q`` to ``u_lane.scaled3_q``, +191 ps), where the
rounding constant and the shift amount fan out to all eight products.

Hold failures
-------------

Every hold failure runs from an input port straight to a macro pin
(``triangle.rd_row`` to the triangle RAM in ``qh_bfp``, ``wproj.p_wdata`` to
the projected bank in ``qh_wstore``, ``snap.rd_en`` in ``qh_ingest``,
``hostrd.addr`` in ``qh_mgs``). The macros need 50 ps of hold against the
20 ps minimum input delay. Inside the top these pins are driven by flops of
the neighbouring unit, and the flow's hold repair after clock tree synthesis
inserts the delay, so no RTL change is needed for them.

Storage
-------

``make storage`` elaborates ``qh_top`` with ``QH_ASAP7``, counts the macro
instances and adds every flop array over 4,096 bits, where an array is one
declared variable.

=============================== ========= ==========
instance or array               count     bits
=============================== ========= ==========
fakeram7_256x256                30        1,966,080
fakeram_256x128                 4         131,072
fakeram7_128x64                 4         32,768
fakeram7_256x32                 1         8,192
fakeregfile_128x64              140       1,146,880
fakeregfile_32x46               36        52,992
``u_mvu.u_file.v_q``            flops     4,608
``u_mvu.u_file.z_q``            flops     4,608
``u_wstore.u_stage.stage_rows`` flops     6,144
total                                     3,353,344
=============================== ========= ==========

The total is within the limit of 3,400,000 bits. The staging shift word
(32 bits) is a separate variable below the line and is therefore not
counted, which is why the total is 32 bits below the memory table of the
Quahog-RFI architecture.

Not run
-------

The following were not run, and none of them counts as passed:

- ``make synth`` of the full ``qh_top``. ABC mapping had not finished after
  about an hour and the run was stopped, so there is no full-size cell count
  or timing.
- ``make pnr``. No unit has been placed or routed, so there are no
  post-layout slack, DRC or wire figures.
- The gate-level run of the synthesized netlist in Icarus from X.
