# Quahog-RFI

Quahog-RFI is a 32-input, 8-beam spatial RFI-nulling beamformer in
SystemVerilog for one 600 MHz clock on ASAP7. It forms beams in 256 coarse
channels and, in up to 32 of them, estimates up to four interferers from the
channel's own array covariance and projects them out of the beam weights.
This is release 1.0 (the VERSION register reads 0x00010000) with the pulse
blanking of release 1.1 built and tested at the top level, ahead of its
sign-off runs. What it does not yet meet is in the known-issues list.

```
 s_axis ──► qh_ingest ──beats──► qh_bf ──► output FIFO ──► m_axis
              │  ▲  snapshots       ▲ 64 weights a cycle
              │  └── blank tags ◄── qh_blank (burst detectors, one per slot)
              ▼                     │
           qh_acm ◄── qh_sched ───► qh_wstore ◄── qh_dma ◄──► m_axi
              │  close readout      ▲ idle-bank rows     ▲ export
              ▼                     │                    │
           qh_bfp ──► qh_mvu ◄──► qh_mgs ──► qh_proj     │
 s_axil ──► qh_regs (registers, counters, interrupts, memory read window) ──► irq
```

## Features

- 64 complex three-multiply MACs a beat, four-beat accumulation, per-beam shift
  with round half up and saturation to 16+16 bits, one beat a cycle sustained.
- Whole-spectrum admission to a 1536-entry output FIFO. Dropped spectra are
  counted and flagged on the next spectrum, and nothing upstream stalls.
- Framing checks with resynchronisation, per-input clip counters, and a
  256-entry channel-to-slot table whose shadow takes effect at a boundary.
- Covariance of up to 32 slots: 16 complex MAC lanes over the 528-entry upper
  triangle, exact 32+32-bit sums, staggered windows of 1,024 to 16,384 spectra.
- One shared solver: block floating point, orthogonal iteration with modified
  Gram-Schmidt on two pipelined 18x18 complex MACs, rank decision against the
  noise eigenvalue, warm start per slot, projection w' = w - Q(Q^H w) with
  per-beam requantization, and a bank switch at a spectrum boundary.
- Pulse blanking ahead of the covariance: one burst detector per slot on the
  snapshot power, with a running mean, threshold, floor, hold, run limit and
  re-seed. A blanked snapshot is left out of its window and counted, a window
  with too many is not solved, and the beam output is never blanked. Off at
  reset, so release 1.0 behaviour holds until software enables it.
- Host weight loads from a descriptor ring, per-slot covariance export and
  periodic statistics records (counters, clip counters, and each slot's state,
  rank and eigenvalue estimates, all captured at one spectrum boundary) over
  AXI4, control and status over AXI4-Lite, with each slot's active weight bank
  readable in its status word.

## Repository

| folder | contents |
|---|---|
| `rtl/` | the design, one module per file, with `qh_top.f`, `qh_checkers.f` and per-unit file lists; `rtl/asap7/` holds simulation models of the ASAP7 macros |
| `dv/` | C++ Verilator harness (`dv/tb`), transaction-level model (`dv/model`), NumPy scenarios and reference projector (`dv/scenarios`, `dv/ref`), unit benches (`dv/unit`), coverage dump and waivers (`dv/coverage`), SymbiYosys harnesses (`dv/formal`), gate-level benches (`dv/gate`), mutation table (`dv/mutants`) |
| `doc/` | specification, interface, unit documents, verification plan, coverage and formal verification, design review, known issues |
| `syn/` | lint waivers, elaboration script, synthesis and layout configuration |
| `sw/qh_regs.h` | register header for software |

## Running

`make lint` runs Verilator `-Wall` and slang on the simulation build and on
the ASAP7 build. `make elab` has Yosys read the whole design and reject any
latch, combinational loop, undriven or multiply driven net. `make test` runs
the unit benches and the top-level tests in `dv/tb/tests.list`, and
`make test-long` the long runs in `dv/tb/tests_long.list` (the nine
4,096-spectrum solver runs, `cov_full_scale_16384` and the eight
pulse-blanking runs). `make coverage` runs
the same benches and list with coverage on, `make formal` the SymbiYosys
proofs, and `make mutants` the mutation table. `make synth`, `make storage` and
`make pnr` run the ASAP7 flow (see the synthesis document). `make gate`
takes the `make synth` netlist through reset from X in Icarus and through
the short top-level test `beam_unloaded_zero` in Verilator.

The test command of this repository is `make ci` (lint, elab, coverage with
its cover point report, formal, the long runs of `make test-long`, the
mutants of the units in `dv/mutants/ci_units` and the self-tests of the
model, `make model-tests`), which `.ci/run` calls after
installing what is missing. Its stages share one pool of `JOBS`
make job slots, one for each core by default, and the top-level runs start
longest first. It prints the wall and processor time of each stage and of
each top-level run.

The tools used are Verilator 5.052, slang, Yosys with `read_slang`,
SymbiYosys, a C++17 compiler with link-time optimization, ccache, Python 3
with NumPy, Icarus Verilog for `make gate-reset` and, for synthesis, the
OpenROAD flow scripts with the ASAP7 platform. The Verilator builds compile
through ccache where it is installed, with the cache in `build/ccache`.

## Measured results

| figure | target | measured | make target (run) |
|---|---|---|---|
| dropped spectra, 1,000 spectra at full input rate, output ready 80% random | 0 | 0 | `make test` (rate_random_ready) |
| dropped spectra, output ready low in bursts of 1 to 700 cycles at 80%, each low burst followed by a high run four times as long | 0 | 0 | `make test` (rate_ready_bursts) |
| window close to first spectrum on new weights, rank 4, 8 iterations | 40,000 cycles | 26,112 | `make test` (solver_latency) |
| interferer power from quiescent, worst beam, 1 interferer at 10 / 25 / 40 dB INR | -40 dB | -34.2 / -43.3 / -52.3 dB (double-precision projector -34.9 / -42.7 / -63.3) | `make test-long` (solver_inr10, solver_inr25, solver_inr40) |
| the same, worst beam and interferer, two interferers from nearly one direction | -40 dB | -35.5 dB (-34.6) | `make test-long` (solver_near_pair) |
| the same, four interferers at 20 to 35 dB INR | -40 dB | +24.1 dB (+21.7) | `make test-long` (solver_four) |
| the same, four interferers at 10 to 40 dB INR | -40 dB | -36.6 dB (-37.7) | `make test-long` (solver_four_wide) |
| the same, interferer switching on mid-window / dead elements / small quiescent weights | -40 dB | -48.1 / -28.5 / -45.6 dB (-48.5 / -34.8 / -41.6) | `make test-long` (solver_onset_4096, solver_dead_elements_4096, solver_small_weights_4096) |
| rank against the double-precision projector under the same threshold rule | equal | equal in all nine runs | `make test-long` |
| look-direction gain against the double-precision projector | within 0.5 dB | 0.00 dB in all nine runs | `make test-long` |
| worst norm of Q^H w' over norm of w | 2^-10 | 2^-11.5 | `make test-long` (solver_four) |
| setup slack at the ASAP7 slow corner, each unit before placement | 0 ps or more | +100 ps worst (qh_bf), every unit met | `make -C syn synth-unit` |
| full qh_top before placement, on the RTL with pulse blanking: cells, area, setup at WC, hold at BC | setup and hold 0 ps or more | 732,848 cells, 227,266 um2, +98.1 ps (qh_bf accumulator), +10.8 ps | `make synth` |
| the `make synth` netlist above, top-level test beam_unloaded_zero, seed 1, combinational cells from their Liberty functions | passes | passed (8 minutes) | `make gate-test` |
| the `make synth` netlist above started from X in Icarus with the ASAP7 Verilog models, control outputs after reset | every one known | every one known (3.5 minutes) | `make gate-reset` |
| pulse blanking, one steady interferer at 25 dB INR with DME pairs at 40 dB INR, 2,700 pairs a second: rank and suppression of the steady interferer | rank 1, -40 dB and within 1 dB of the run without pulses | blanking on: rank 2, -47.1 dB against -50.7 dB without pulses; blanking off: rank 2, -49.3 dB | `make test-long` (blank_dme_one_steady) |
| pulse blanking, four steady interferers at 40, 30, 20 and 10 dB INR with the same pulses | rank 4, each within 1 dB of the run without pulses | rank 4; -61.4, -53.1, -40.5 and -35.4 dB against -54.1, -55.2, -39.6 and -35.4 dB | `make test-long` (blank_dme_four_steady) |
| false blanks, noise only at T = 1.5, and one noise-like steady source at 30 dB INR at T = 8 | the specification's rates, 6.3e-3 and 3.4e-4 | 6.5e-3 and 3.6e-4 | `make test-long` (blank_false_noise, blank_false_steady) |
| bursts blanked against a 25 dB noise-like steady source at T = 8, DME at 27 to 45 dB INR | where blanking starts (specification: about 33.5 dB) | none at 27 and 30 dB, 23% at 33 dB, all from 35 dB (96% at 45 dB) | `make test-long` (blank_level_sweep) |
| steady sources at 40, 20, 15 and 10 dB INR with a 30 dB DME | rank and suppression given | no snapshot blanked, rank 4, the 10 dB source at +0.6 dB against -38.7 dB without the DME | `make test-long` (blank_weak_dme_beside_steady) |
| interferer switching on mid-window with blanking on | at most L = 8 blanked, one re-seed, next window within 1 dB of blanking off | 8 blanked, 1 re-seed, -47.1 dB in both | `make test-long` (blank_onset) |
| release 1.0 targets with blanking on: drops at 80% random ready over 1,000 spectra, and window close to committed weights at rank 4 with eight iterations | 0 and 40,000 cycles | 0 and 26,112 cycles | `make test-long` (blank_release_targets) |
| on-chip storage from the instantiated memories | 3,400,000 bits | 3,353,344 (3,361,664 with the eigenvalue arrays of qh_regs counted whole, as before they were split into two banks) | `make storage` |
| line and branch coverage of the RTL | 90% | 98.7% and 97.2% (`qh_blank` 100% and 100%) | `make ci` (its coverage stage, the same runs as `make coverage`) |
| cover points of the verification plan | every point hit or waived with a reason | 118 of 132 hit, 3 unreachable by design, 11 pairs of a blanked close with its neighbour reachable and not yet reached (known-issues list) | `make ci` (its coverage stage) |
| mutants killed or proved equivalent | every row (30 drawn for release 1.0, 6 for pulse blanking) | 35 of 36 killed, 1 waived as equivalent | `make ci` (its `mutants-ci` stage, which runs all 36 rows) |
| `make ci` from a clean clone with an empty HOME, eight cores, on the RTL with pulse blanking | under 30 minutes | 29 minutes (28 min 58 s), 143 minutes of CPU, 238 top-level and 18 long runs, with two layouts on the same cores. Every stage passed but the cover point report, which missed the 11 blanked-close pairs that are now waived; the report run again on the same coverage data with the waivers passes. The `model-tests` stage was added after this run | `.ci/run` |
| `make ci` from a clean clone with an empty HOME, two cores (`taskset -c`, `nproc` 2) | under 100 minutes (CI stops at 120) | 42 minutes (41 min 46 s), 81 minutes of CPU, 213 top-level runs, with layouts on the other cores. Every stage ran, and the run failed on 12 cover points that the scheduler's new remap flag had taken from the top checker, which was then corrected | `.ci/run` |
| `make ci` from a clean clone with an empty HOME, five cores (`nproc` 5) | passes | passed in 16 minutes (15 min 56 s), 79 minutes of CPU, 213 top-level runs, with layouts on the other cores | `.ci/run` |

Suppression is measured for every beam and every interferer on its own, from
the committed bank read back over the memory window, and each figure in
brackets is the double-precision projector built on numpy.linalg.eigh on the
same window. The runs that miss -40 dB are listed in the known-issues list
with their reasons. `make ci` runs all nine 4,096-spectrum runs.

## Layout results

`make pnr` takes each unit through the stock OpenROAD flow from one config and
SDC, whole up to about 40,000 cells and as sub-units or at a reduced size
above that (the plan and its reasons are in the synthesis document, section
Layout). The port delays
are taken from the clock at a flop of the design, so that port paths see the
clock tree's insertion delay at both ends as on the chip. Of the 30 designs
of the plan, 29 have been routed with this SDC, and every one of them meets
every criterion (synthesis document, section Results). Pulse blanking added
`qh_blank` and changed the RTL of five designs. `qh_blank`, `qh_sched`,
`qh_dma` and `qh_acm_ctrl` were laid out again on it, and the rows of
`qh_regs_control` and `qh_ingest_reduced` are from the RTL before it
(known-issues list). `wstore_ram`, the
sub-unit of `qh_wstore` that holds its RAMs, has not been routed. With its
read select now registered per 64 output bits, its fourth attempt passed
global routing with an estimated setup slack at WC of +8.4 ps and hold at BC
of +0.2 ps, and detailed routing was killed for memory at 24.3 GB
(known-issues list, section Checks not run or not in CI). So
`make -C syn pnr-report` fails on its missing report.

| design | laid out as | cells | nets routed | router DRC | setup WC | hold BC | make target |
|---|---|---|---|---|---|---|---|
| qh_wstore_read | sub-unit of qh_wstore | 2,830 | 3,589 of 3,589 | 0 | +328.7 ps | +0.0 ps | `make pnr` |
| qh_wstore_row | sub-unit of qh_wstore (one of 2) | 12,380 | 27,532 of 27,532 | 0 | +302.2 ps | +26.5 ps | `make pnr` |
| qh_wstore_host | sub-unit of qh_wstore | 16,442 | 30,920 of 30,920 | 0 | +242.4 ps | +24.5 ps | `make pnr` |
| qh_wstore_stage | sub-unit of qh_wstore | 22,309 | 27,278 of 27,278 | 0 | +255.6 ps | +29.2 ps | `make pnr` |
| qh_bf_scale | sub-unit of qh_bf | 1,355 | 1,563 of 1,563 | 0 | +345.0 ps | +16.6 ps | `make pnr` |
| qh_mvu_norm | sub-unit of qh_mvu | 1,510 | 1,614 of 1,614 | 0 | +627.1 ps | +33.2 ps | `make pnr` |
| qh_bf_tree | sub-unit of qh_bf | 1,947 | 2,715 of 2,715 | 0 | +509.2 ps | +31.0 ps | `make pnr` |
| qh_bf_cmac | sub-unit of qh_bf | 2,428 | 2,514 of 2,514 | 0 | +144.8 ps | +37.7 ps | `make pnr` |
| qh_acm_load | sub-unit of qh_acm | 3,603 | 4,304 of 4,304 | 0 | +506.0 ps | +24.0 ps | `make pnr` |
| qh_mvu_tri | sub-unit of qh_mvu | 3,702 | 4,672 of 4,672 | 0 | +526.9 ps | +31.8 ps | `make pnr` |
| qh_mvu_seq | sub-unit of qh_mvu | 4,263 | 6,132 of 6,132 | 0 | +55.0 ps | +38.0 ps | `make pnr` |
| qh_acm_entry | sub-unit of qh_acm | 5,011 | 5,966 of 5,966 | 0 | +65.8 ps | +11.9 ps | `make pnr` |
| qh_mvu_datapath | sub-unit of qh_mvu | 6,713 | 8,165 of 8,165 | 0 | +190.6 ps | +0.0 ps | `make pnr` |
| qh_bf_acc | sub-unit of qh_bf | 8,260 | 8,715 of 8,715 | 0 | +325.0 ps | +23.8 ps | `make pnr` |
| qh_bf_out | sub-unit of qh_bf | 9,209 | 11,052 of 11,052 | 0 | +104.2 ps | +5.4 ps | `make pnr` |
| qh_dma | whole | 10,299 | 12,584 of 12,584 | 0 | +64.7 ps | +0.0 ps | `make pnr` |
| qh_acm_rdport | sub-unit of qh_acm | 12,593 | 16,175 of 16,175 | 0 | +364.0 ps | +35.0 ps | `make pnr` |
| qh_mvu_lane | sub-unit of qh_mvu (one of 2) | 12,130 | 11,740 of 11,740 | 0 | +484.9 ps | +12.0 ps | `make pnr` |
| qh_sched | whole | 12,618 | 13,981 of 13,981 | 0 | +91.8 ps | +22.8 ps | `make pnr` |
| qh_regs_control | sub-unit of qh_regs | 15,997 | 17,629 of 17,629 | 0 | +242.7 ps | +11.4 ps | `make pnr` |
| qh_acm_ctrl | sub-unit of qh_acm | 22,133 | 21,011 of 21,011 | 0 | +176.3 ps | +25.3 ps | `make pnr` |
| qh_wstore_bank | sub-unit of qh_wstore | 16,795 | 16,753 of 16,753 | 0 | +10.2 ps | +34.3 ps | `make pnr` |
| qh_regs_results | sub-unit of qh_regs (one of 2) | 20,607 | 20,227 of 20,227 | 0 | +17.5 ps | +12.7 ps | `make pnr` |
| qh_blank | whole | 23,250 | 22,243 of 22,243 | 0 | +246.6 ps | +24.0 ps | `make pnr` |
| qh_bfp | whole | 23,491 | 27,173 of 27,173 | 0 | +202.2 ps | +4.4 ps | `make pnr` |
| qh_mgs | whole | 25,491 | 27,011 of 27,011 | 0 | +140.9 ps | +6.9 ps | `make pnr` |
| qh_proj_reduced | qh_proj at 4 beams | 32,374 | 34,125 of 34,125 | 0 | +107.3 ps | +28.0 ps | `make pnr` |
| qh_ingest_reduced | qh_ingest at 32 channels | 26,356 | 27,295 of 27,295 | 0 | +43.1 ps | +3.0 ps | `make pnr` |
| qh_mvu_file_reduced | qh_mvu_file without the V file | 25,071 | 24,640 of 24,640 | 0 | +104.4 ps | +9.8 ps | `make pnr` |

Input hold at BC is met in every design above, with the SDC's 20 ps minimum
input delay.

