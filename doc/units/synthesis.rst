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
                         timed at WC and BC
``make storage``         on-chip storage counted from the ``QH_ASAP7``
                         netlist against 3,400,000 bits
``make pnr``             the stock flow through routing and the final report
                         for the units in ``PNR_UNITS``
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
synthesized with ``SYNTH_HIERARCHICAL = 1``. The eleven units are kept by
their elaborated names (``qh_bf$qh_top.u_bf`` and so on, in
``SYNTH_KEEP_MODULES``), and ``SYNTH_MINIMUM_KEEP_SIZE`` is set above the size
of any sub-unit, so every unit is flattened and mapped as in its own run.
Keeping the sub-units as well is hardly faster and loses the optimization
across their boundaries. With the platform's keep size of 1,000 gate
equivalents (128 modules kept), yosys took 66 minutes against 70, the netlist
had 6% more cells, and the shift select of the projector, which crosses into
``qh_proj_quant``, failed setup by 128 ps.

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
cells                               704,970
area                                221,108 um2
area after pre-placement buffering  229,038 um2
setup WC                            -5.6 ps, two endpoints, TNS -7.3 ps
hold BC                             +11.6 ps
yosys run time and peak memory      70 minutes (ABC 50), 2.4 GB
timing run time and peak memory     15 minutes on two threads, 3.9 GB
=================================== =========================================

The run times were taken on an 8-core machine shared with other jobs, with a
load average between 6 and 19. The whole of ``make synth`` took 88 minutes.

Both failing endpoints are in the first multiply stage of lane 0 of
``qh_mvu``, from ``u_mvu/g_lane[0].u_lane.a1_q[2]`` to
``u_mvu/g_lane[0].u_lane.split2_q[110]`` (-5.6 ps) and ``split2_q[109]``
(-1.7 ps). The operand ``a1_q`` feeds all four partial products, and its
pre-placement buffer chain takes 290 ps of the path. The unit's own run has
+61 ps on the same stage. ``qh_mvu`` is being reworked for area, so the path
is left to that rework and is not fixed here.

At the top every macro pin is driven by a flop, so the port-to-macro hold
failures of the unit runs do not appear. The worst hold path runs from the
staging rows of ``qh_wstore`` to the write data of a quiescent macro.

``make synth`` reports each unit of the full run.

======== ======= ========== ======
unit     cells   area (um2) share
======== ======= ========== ======
wstore   97,892  94,205     42.6%
acm      126,485 51,925     23.5%
bf       189,833 29,093     13.2%
mvu      129,322 16,817     7.6%
mgs      24,817  8,725      3.9%
ingest   43,306  6,995      3.2%
proj     43,497  5,415      2.4%
bfp      23,330  4,342      2.0%
regs     11,264  1,547      0.7%
dma      8,782   1,289      0.6%
sched    6,442   755        0.3%
total    704,970 221,108
======== ======= ========== ======

Units
~~~~~

Each unit was also synthesized and timed alone. Their cell counts are within
3% of the same units in the full run.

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
ingest   44,501  7,096      +372          -0.2
mvu      130,443 16,892     +61           +24
mgs      24,509  8,616      +213          -7
proj     42,716  5,264      +277          +23
======== ======= ========== ============= ============

The ``qh_mvu`` figures come from RTL that has changed since and is being
reworked, so they are preliminary and will be replaced by that rework. The
other units were synthesized from their present RTL, ``qh_dma``, ``qh_mgs``
and ``qh_proj`` after their fixes.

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
units.

The multiplier stage of ``qh_bf`` is its worst path (``u_array.sample_re``
to ``u_cmac.k1``, +131 ps), followed by the four-beat accumulator
(``u_acc.acc``, +138 ps). The scaling stage is not among its ten worst
endpoints.

Hold failures
-------------

Every hold failure of the unit runs goes from an input port straight to a
macro pin (``triangle.rd_row`` to the triangle RAM in ``qh_bfp``,
``wproj.p_wdata`` to the projected bank in ``qh_wstore``, ``snap.rd_en`` in
``qh_ingest``, ``hostrd.addr`` in ``qh_mgs``). The macros need 50 ps of hold against the
20 ps minimum input delay. Inside the top these pins are driven by flops of
the neighbouring unit, and the full run has no hold failure, so no RTL change
is needed for them.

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

Gate-level checks
-----------------

``make gate`` checks the ``qh_top`` netlist that ``make synth`` wrote
(``build/syn/results/asap7/qh_top/base/1_2_yosys.v``, or ``GATE_NETLIST``).
It runs outside CI and fails if the netlist, a cell model or a simulator is
missing.

================ ========= ===================================================
target           simulator check
================ ========= ===================================================
``gate-reset``   Icarus    every control output known after reset, starting
                           from X (``dv/gate/tb_qh_gate_reset.sv``)
``gate-test``    Verilator top-level test ``beam_unloaded_zero``, seed 1, in the
                           C++ harness against the model
================ ========= ===================================================

Both simulations use the platform's RVT behavioural models at TT from
``$FLOW_HOME/platforms/asap7/verilog/stdcell`` with ``empty.v``, and the
macro models in ``rtl/asap7``. Icarus reads the sequential models with their
UDP tables, so every flop holds X until it is reset. Verilator cannot read UDP
tables, so their guard macros are predefined and the flops come from the
platform's ``dff.v`` and from ``dv/gate/asap7_dffhqx4.v``, because
``DFFHQx4`` is the only flop the netlist uses. The Verilator build starts from
a random state, as the RTL tests do.

``beam_unloaded_zero`` uses the top's ports only: it loads five channels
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
Each Verilator step is cut after ``GATE_TIMEOUT`` seconds (3,600) and then
fails.

============== ========== =================================================
target         result     run time and peak memory
============== ========== =================================================
``gate-reset`` passed     5 minutes, 7.4 GB in the Icarus compile
``gate-test``  not built  Verilator stopped after 65 minutes, 6.6 GB
============== ========== =================================================

Verilator does not finish converting the full netlist. Its memory levels off
at 6.6 GB within two minutes, and it then spends the rest of the time in one
loop that walks a linked list of some tens of thousands of nodes, over and
over. A second build with ``-fno-dfg -fno-gate`` sat at the same instruction
and was stopped after 19 minutes. Four copies of the ``qh_ingest`` netlist
(178,000 cells) in one top convert in two minutes with 2 GB, so the size alone
does not explain it. Flattening the netlist with yosys before Verilator reads
it has not been tried.

Not run
-------

The following were not run or did not finish, and none of them counts as
passed:

- ``make pnr``. No unit has been placed or routed, so there are no
  post-layout slack, DRC or wire figures.
- ``make gate-test``. The Verilator build of the full netlist did not finish,
  so no top-level test has run on a synthesized netlist.
