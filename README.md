# dovetail-fir

A family of fixed-point signal-processing blocks in Verilog-2005 for the digital front end behind
sigma-delta and SAR converters. Every block is usable alone: samples arrive on AXI4-Stream,
results leave on AXI4-Stream, and the coefficients and controls sit behind AXI4-Lite. The blocks
share six cells (a reset synchroniser, a two-entry stream buffer, an AXI4-Lite slave front end,
and the folded filters' commit check, coefficient bank and final adder) and nothing else. The documents of every block are listed in [doc/index.rst](doc/index.rst).

## Blocks

| block | top | what it is | state |
|---|---|---|---|
| `fir` | `fir_top` | time-shared FIR filter: L MAC lanes serve N taps from a circular sample buffer, commit check of the tap set against the accumulator's range | release 1.0: every feature built; lint, test, elab, coverage, formal, mutants and the layout passed (see "FIR core release 1.0") |
| `ogc` | `ogc_top` | per-channel offset and gain correction with an offset-calibration accumulator, one sample per cycle | every unit built and tested at the top; line and branch coverage and formal proofs of the control units checked; floorplan timing met; mutants and the layout not yet run |
| `cic` | `cic_top` | Hogenauer CIC decimator, NCH channels, run-time decimation ratio, one-bit or multi-bit input | every unit built and tested at the top; line and branch coverage and formal proofs of the control units checked; floorplan timing met; mutants and the layout not yet run |
| `bq` | `bq_top` | cascade of second-order IIR sections in direct form I on L time-shared MAC engines, stability check on commit | every unit built and tested at the top; line and branch coverage and formal proofs of the control units checked; floorplan timing met; mutants and the layout not yet run |
| `lat` | `lat_top` | M-stage FIR lattice with programmable reflection coefficients on E stage engines, the coefficient swap following the wavefront | every unit built and tested at the top; line and branch coverage and formal proofs of the control units checked; floorplan timing met; mutants and the layout not yet run |
| `hbd` | `hbd_top` | polyphase half-band decimator: K unique taps pre-added on L time-shared lanes over an even-phase buffer, the centre tap as a shift of the delayed odd phase, commit check on the full tap set | every unit built and tested at the top; line and branch coverage and formal proofs of the control units checked; floorplan timing met; mutants and the layout not yet run |

The shared cells are `dsp_reset_sync`, `dsp_skid_buf`, `dsp_axil_slave`, `dsp_commit_check`,
`dsp_coeff_bank` and `dsp_final_add` in `rtl/common/`, specified in
[doc/common/spec.rst](doc/common/spec.rst). The last three are the FIR core's commit check,
active bank and final adder, generalised; the FIR core and the half-band decimator both use them.

## Layout

| path | holds |
|---|---|
| rtl/common/ | the shared cells; `checkers/` the bound checkers of the cells and the generic AXI4-Stream and AXI4-Lite protocol checkers |
| rtl/BLK/ | one block: its RTL (one module per file), `BLK_params.vh` and `BLK_regs.vh`, `BLK_rtl.f` (synthesis file list, the common cells included), `BLK_lint.vlt` (lint waivers with reasons), `BLK.mk` (its lint, elab and flow sets and sign-off checks); `checkers/` its bound SystemVerilog checkers and `BLK_checkers.f`, never synthesised |
| tests/lib/ | the simulation runner, the bench helpers, the top-level testbench routines (stream flow, AXI4-Lite access, port monitor; `dsptb.py`), the elaboration-check machinery and the coverage check shared by every block |
| tests/common/ | unit tests of the shared cells |
| tests/BLK/ | `model/` the bit-true Python model and its tests, `unit/` a cocotb unit test per unit, `top/` the top-level testbench, `elab/` the elaboration checks of illegal parameter sets; for the FIR also `coverage/`, `mutants/`, `gate/` |
| formal/common/, formal/BLK/ | SymbiYosys harnesses |
| flow/BLK/ | the OpenROAD flow configuration and the 300 MHz constraints; `flow/common/` the floorplan timing check |
| doc/ | [index.rst](doc/index.rst), and per block `spec.rst`, `integration.rst`, `testplan.rst` |

## Build and test

Tools on PATH: Verilator 5.052, slang, Yosys 0.69, Icarus Verilog 13, Verible, SymbiYosys with
yices, Python 3.11, make, g++. The Python packages are pinned in `tests/requirements.txt`
(cocotb 2.1.0, cocotbext-axi 0.1.28, SciPy, pytest and pytest-xdist); CI installs them into
`build/venv`.

```
bash .ci/run                                   # installs the Python packages, then runs:
make lint test elab coverage formal mutants    # the test command
```

Every target takes the blocks in turn (`fir ogc cic bq lat hbd` and the shared cells);
`make <target> BLOCK=<name>` restricts it to one block, `BLOCK=common` to the shared cells.

- `make lint`: Verilator `--lint-only -Wall` and slang (warnings are errors) over each block's RTL
  and checkers at its lint sets (`BLK_LINT_SETS` in `rtl/BLK/BLK.mk`), each shared cell alone, and
  Verible's format check of every source.
- `make test`: the whole pytest suite once, in parallel (pytest-xdist, one worker a core): models,
  elaboration checks, unit tests and top-level tests. Every simulation runs on Verilator with
  `--assert`, the bound checkers, random initial register values and line and branch coverage.
- `make elab`: Yosys reads each block at its elab sets and fails on any latch, combinational
  loop, undriven or multiply driven net.
- `make coverage`: reads the coverage data and the pytest report that `make test` left (it fails
  when they are missing or older than a source, and never runs a simulation); fails below 90 % of
  the lines or branches of any block's RTL or of the shared cells' RTL (a block's points come from
  its own simulations, the cells' from every block's), on an exclusion without a reason or one
  that matches no point (`tests/BLK/coverage/exclusions.txt`: one exclusion, in `bq`), or when a
  block's top-level cover-point test did not run and pass in every top-level set. Verilator counts
  statement blocks and branches of procedural code and both outcomes of every `?:`, also in a
  continuous assignment; other continuous assignments and untaken generate alternatives are not
  measured.
- `make formal`: SymbiYosys proves, without a bound, the key control properties of the shared
  skid buffer and AXI4-Lite slave, of the FIR core's commit check, stream control and register
  file ([doc/fir/formal.rst](doc/fir/formal.rst); the commit check and the register file at the
  delivered N = 32 as well as at small N), and of each companion block's control units
  (`doc/BLK/formal.rst`: the frame, register and calibration control of `ogc`, the frame control
  and registers of `cic`, the slot sequencer and commit check of `bq`, the sequencer and
  registers of `lat`, the stream control and the commit check at the half-band mapping of
  `hbd`); every proved property is also a concurrent assertion of a bound checker. Any task that
  does not end PASS fails.
- `make mutants`: the FIR core's 30 one-line RTL faults drawn once with `shuf`
  (`tests/fir/mutants/mutants.tsv`, deliberate test bugs), each applied to a copy of the tree and run
  against the test named for it; fails unless each is killed in simulation or is one of at most
  two waived with a reason.
- `make floorplan` (outside the per-landing CI; needs `FLOW_HOME`): the stock OpenROAD flow
  synthesises each block at its flow sets (`BLK_FLOW_SETS`) and floorplans it on ASAP7 in
  `build/flow/BLK/<set>`; `flow/common/floorplan_check.tcl` then fails on negative setup slack at
  the slow (WC) corner over every path to a register's data pin or an output port, at 300 MHz
  with 40 % of the cycle as the largest input and output delay (`flow/BLK/constraint.sdc`; the
  smallest is zero, which only hold checks read). The unbuffered reset tree's recovery checks
  are left to the layout.
- `make pnr` (outside the per-landing CI; needs `FLOW_HOME`): for the FIR core, the stock flow
  through detailed route in `build/pnr/fir`, then fails unless every net is routed, the router
  reports no DRC violation and setup and hold slack are non-negative at the WC and BC corners,
  over all paths and over the port paths alone (every port's minimum delay is zero);
  last, the synthesised netlist runs on Icarus with the platform's RVT cell models
  (`make gate-sim`): a reset from X with every control output known and the readies rising on the
  third edge, and one program-and-stream test bit-exact against the model.

CI time, measured with `bash .ci/run` on a clean clone with an empty HOME, all six blocks and the
shared cells, two runs side by side on one 8-core machine: 1580 s (26 min) on six cores under
`taskset -c 0-5`, of which `make test` 937 s (1067 passed), `make formal` 310 s (79 tasks, all
PASS) and `make mutants` 271 s (29 killed, M05 waived); 3737 s (62 min) on two cores under
`taskset -c 6,7`, of which `make test` 2592 s, `make formal` 298 s and `make mutants` 786 s.
Both ran commit e02e18f; the later commits change documents, the layout constraints and the
layout check, none of which CI runs. On commit 9b703c8 `bash .ci/run` passed again on all eight
cores in 1405 s (23 min), with other simulations running on the same machine (1067 passed, 79
formal tasks PASS, 29 mutants killed and M05 waived); the commits after it change documents.
CI's hard limit is 120 minutes; the target is 30 minutes on 8 cores and 100 minutes on two.

## FIR core release 1.0

The FIR core ([specification](doc/fir/spec.rst), [integration guide](doc/fir/integration.rst),
[test plan](doc/fir/testplan.rst)) is complete: every feature of its specification is built. Its
commit check, active bank and final adder are now the shared cells `dsp_commit_check`,
`dsp_coeff_bank` and `dsp_final_add` at the FIR's settings; the release checks below were run
again on that RTL (the figures are from those runs) and every FIR test passes with its
expectations unchanged.

| parameter | default | range | meaning |
|---|---|---|---|
| N | 32 | 2 .. 256 | taps |
| BIN | 8 | 2 .. 16 | input sample width, signed, [-1, 1) |
| BCOEFF | 12 | 2 .. 16 | tap width, signed, [-1, 1) |
| BACC | 24 | BIN+BCOEFF .. 40 | accumulator width |
| BOUT | 12 | 2 .. min(32, BACC) | output sample width, signed |
| L | 4 | 1 .. min(16, N) | MAC lanes |

One output every P = ceil(N/L) cycles (8 at the defaults: 37.5 MS/s at 300 MHz); latency P + K
cycles with K = 6 for L = 1, 7 for L up to 4 and 8 up to 16. Illegal sets stop elaboration in
Verilator, slang, Yosys and Icarus. The register file sits on the shared `dsp_axil_slave` with
one write and one read outstanding (OUTSTANDING = 1).

| figure | target | measured | by |
|---|---|---|---|
| cycles per output, full load | P (8 at the defaults, 1 at N = L) | 8 at the defaults, 9 at N = 33 L = 4, 1 at N = L = 4, 8 at N = 8 L = 1 | `make test` (tests/fir/top, `test_throughput_latency`) |
| latency, idle engine | P + K, K at most 8 | 15 at the defaults (K = 7), 16 at N = 33 L = 4, 8 at N = L = 4, 14 at L = 1 | `make test` (same test) |
| SQNR against lfilter, three tap sets | within 1 dB of the reference document's expression | within 0.35 dB at every top-level parameter set | `make test` (tests/fir/top `test_sqnr_design_sets`, tests/fir/model) |
| datapath toggles with s_axis idle | 0 | 0 over 200 idle cycles, every signal of the design | `make test` (tests/fir/top `test_zero_toggles_idle`) |
| RTL line and branch coverage | 90 % | rtl/fir: 43/43 lines, 59/60 branches (98.3 %); rtl/common (from every block's simulations, six cells): 30/31 lines (96.8 %), 80/80 branches; no exclusion; a point reached only from the random power-up state counted as missed (known issues) | `make coverage` |
| formal proofs | every task PASS | 24 of 24 tasks PASS (the shared skid buffer and AXI4-Lite slave; the FIR commit check, on `dsp_commit_check` at the FIR's settings, and the register file at N = 32 and at small N; the stream control), each property also a concurrent assertion run in simulation | `make formal` |
| mutants | every mutant killed, at most two waived | 29 killed, 1 waived (M05: the AR address register loads on ARVALID, functionally equivalent); eighteen of the drawn lines now sit in the shared cells they moved to, each fault unchanged | `make mutants` |
| layout at 300 MHz on ASAP7, defaults | no negative setup or hold slack at WC and BC with delays on all ports, routed, no DRC | worst setup slack +1118 ps (WC) and +1568 ps (BC); worst hold slack +40.6 ps (WC) and +6.0 ps (BC), of the port paths +100.0 ps (WC) and +22.1 ps (BC) from the inputs and +267.2 ps (WC) and +132.1 ps (BC) to the outputs, with a zero minimum delay on every port; every net routed, 0 DRC violations; 13,905 cells after synthesis, 1,884 um2 placed | `make pnr BLOCK=fir` |
| synthesised netlist from X in Icarus | every control output known through reset; one top-level test bit-exact | both pass (2 of 2): readies rise on the third edge, the stream matches the model | `make gate-sim` (part of `make pnr`) |

## Companion blocks: measured figures

| block | figure | target | measured | by |
|---|---|---|---|---|
| ogc | throughput, full load | one sample per cycle | one per cycle at every top-level set | `make test` (tests/ogc/top) |
| ogc | latency | constant | 4 edges at every set | `make test` (tests/ogc/top) |
| ogc | floorplan, WC setup slack at 300 MHz | not negative | +1586 ps at the defaults (8,658 cells, 1,043 um2), +1580 ps at NCH = 8 BIN = 24 BGAIN = 24 BOUT = 32 (18,367 cells, 2,243 um2) | `make floorplan BLOCK=ogc` |
| cic | throughput, full load | one input sample per cycle | one per cycle at R = 2, a middle R and RMAX at every top-level set | `make test` (tests/cic/top) |
| cic | latency | constant | 2*ORDER + 6 edges from the last sample of a decimating frame | `make test` (tests/cic/top) |
| cic | floorplan, WC setup slack at 300 MHz | not negative | +1575 ps at the defaults (7,746 cells, 1,016 um2), +1575 ps at ORDER = 6 RMAX = 4096 D = 2 BIN = 16 NCH = 8 BOUT = 32, BREG = 94 (102,715 cells, 13,344 um2) | `make floorplan BLOCK=cic` |
| bq | cycles per output, full load | 5 * ceil(SECTIONS/L) | 5 * ceil(SECTIONS/L) at every SECTIONS measured at the five top-level sets, SECTIONS = 1 included | `make test` (tests/bq/top) |
| bq | error power against sosfilt, butter, cheby1 and ellip | within the test plan's tolerance | within 0.15 dB of the prediction at every top-level set | `make test` (tests/bq/top) |
| lat | cycles per output, full load | ceil(M/E) | one output per ceil(M/E) cycles on average (outputs leave in pairs unless samples arrive exactly ceil(M/E) apart) at the five top-level sets | `make test` (tests/lat/top) |
| lat | latency | constant | 2M + 5 edges for samples at least ceil(M/E) cycles apart | `make test` (tests/lat/top) |
| lat | error power against lfilter with the step-up taps | within 1 dB of the prediction | within 0.4 dB | `make test` (tests/lat/top) |
| lat | floorplan, WC setup slack at 300 MHz | not negative | +1603 ps at the defaults (8,719 cells, 1,072 um2), +1257 ps at M = E = 32 BIN = 24 BK = 24 GUARD = 8 BOUT = 32 (386,709 cells, 45,145 um2), +1301 ps at the same widths with E = 1 (29,947 cells, 3,707 um2) | `make floorplan BLOCK=lat` |
| bq | latency | constant | 5 * SECTIONS + 8 | `make test` (tests/bq/top) |
| bq | floorplan, WC setup slack at 300 MHz | not negative | +1586 ps at the defaults (15,359 cells, 1,822 um2), +1495 ps at NSEC = L = 8 BIN = 24 BCOEFF = 24 BDATA = 32 BACC = 64 BOUT = 32 (91,223 cells, 10,842 um2) | `make floorplan BLOCK=bq` |
| hbd | cycles per output, full load | max(2, P) | 2 at the defaults (one input sample per cycle), 3 at NT = 19 L = 2, 6 at L = 1, 2 at P = 1 (NT = 23 L = 6) and at NT = 27 L = 4 | `make test` (tests/hbd/top) |
| hbd | latency | constant, P + 6 + T | 9 at the defaults, 10 at NT = 19 L = 2, 13 at L = 1, 9 at P = 1, 10 at NT = 27 L = 4 | `make test` (tests/hbd/top) |
| hbd | SQNR against lfilter then decimation by two, three remez half-band designs | within 1 dB of the reference document's expression | within 0.41 dB at every top-level set | `make test` (tests/hbd/top, tests/hbd/model) |
| hbd | datapath toggles with s_axis idle | 0 | 0 at every top-level set, every signal of the design | `make test` (tests/hbd/top) |
| hbd | floorplan, WC setup slack at 300 MHz | not negative | +1586 ps at the defaults (17,233 cells, 1,999 um2), +996 ps at NT = 127 L = 16 BIN = 24 BCOEFF = 24 BACC = 56 BOUT = 32 (138,028 cells, 15,847 um2) | `make floorplan BLOCK=hbd` |
| every companion block | RTL line and branch coverage | 90 % | ogc 46/46 lines and 80/80 branches, cic 53/53 and 96/96, bq 93/95 and 121/121 (one exclusion), lat 45/45 and 60/60, hbd 51/51 and 85/88; a point reached only from the random power-up state counted as missed (known issues) | `make coverage` |

## Known issues

Every feature not yet built, failing test, missed target and known weakness, one line each.

- `ogc`, `cic`, `bq`, `lat`, `hbd`: mutants, the layout and the gate-level checks are not yet set
  up; `make mutants` and `pnr` skip these blocks for that reason (their `BLK_SIGNOFF` in
  `rtl/BLK/BLK.mk` names coverage and formal only), so the hold of their port paths, constrained
  with a zero minimum delay, is not yet timed. Their proofs cover the control units named
  in each `doc/BLK/formal.rst`, not the datapath units, and at small parameter sets: the widest
  sets of `cic` (RMAX = 4096) and `lat` (M = 32) did not close within the time budget and are
  not proved.
- Coverage: every simulation starts from random register values, so `make coverage` counts as
  hit a point reached only before the first reset edge. Seven such points are known, and the
  figures above count them as missed: the out-of-range zero of the guarded read of
  `fir_sample_buf` (built when N is not a power of two; rtl/fir branches 59/60), the `default`
  item of the state `case` of `dsp_commit_check` (rtl/common lines 30/31), the out-of-range zero
  of the three guarded reads of `hbd_sample_buf` (`hbd` branches 85/88) and the `default` items of
  the `case` statements of `bq_commit_check` and `bq_coeff_bank` (`bq` lines 93/95); every figure
  stays above the 90 % threshold.
- `bq`: the clamp to the negative limit in `bq_out` can never act (BOUT <= BDATA, so the rounded
  value never falls below -2^(BOUT-1)); its branch is excluded from coverage with that reason
  rather than removed from the RTL.
- FIR: stalls land only at pass indices 0..min(P-1, 3+T): `advance` falls only when a result
  reaches the round stage with the output buffer full (specification, "Stall in the middle of a
  pass"). At the defaults passes 5..7, and at N = 33 L = 4 passes 5..8 (the ragged pass among
  them) can never be frozen in the issue stage; the top-level tests require the reachable passes
  and cover the ragged pass stalled at N = 6, L = 4.
- FIR: mutant M05 (the AR address register loading on ARVALID instead of on the handshake) is
  waived as functionally equivalent: the register is read only after a handshake, which loads the
  same address; eqy did not finish the proof (12 of 925 partitions unproved), so the waiver rests
  on that reasoning.
- Coverage counts what Verilator measures: procedural statements and branches, and both outcomes
  of every `?:`, in the elaborated parameter sets; other continuous assignments and untaken
  generate alternatives are not measured.
- The BC corner's hold figure rests on the platform's BC library set, which the flow reports
  (STA-1111) as a different release from the WC set, with different arcs for XOR2, XNOR2 and HAxp5.
- `bq`: a commit accepted while more than one engine is in use drains the cascade before the swap,
  one gap of at most (E-1) * 5 * ceil(SECTIONS/L) cycles per commit at full load.
- `lat`: at full load with s_axis always valid, outputs leave in pairs (at the defaults 2 cycles
  apart, then 14) at the average rate of one per ceil(M/E) cycles; they are evenly spaced only when
  samples arrive exactly ceil(M/E) cycles apart, and the constant latency 2M + 5 holds for samples
  at least that far apart.
- `hbd` repeats two pieces of the FIR core's RTL that a shared cell could serve: the pass
  pipeline of `hbd_stream_ctl` (issued pass, lane load enables with the ragged last pass, the
  Qout token) is `fir_stream_ctl`'s, and the multiply and accumulate stages of `hbd_lane` are
  `fir_lane`'s; their checkers and formal harnesses repeat in the same way. The shared
  `dsp_commit_check` has two formal harnesses that differ only in the mapping and in the
  commit-start assumption (`formal/fir/fir_commit_check_formal.sv`,
  `formal/hbd/hbd_commit_check_formal.sv`); one harness in `formal/common/` taking the cell's
  parameters would serve both. Each block's
  scoreboards and pass-stall cover logic stay in its own testbench.
- `hbd`: the global `advance` enable fans out to every pipeline register of the block (some
  thousands of flops at NT = 127, L = 16); the floorplan timing run uses ideal wires, so this
  tree is timed only once a layout of the block is run.
- `hbd`: the checker of `hbd_final_add` tracks only that some centre sample is in stage 4 when a
  sum is valid, not that it is that output's own; the match rests on the load-order properties
  and on `hbd_sample_buf_chk`'s oldest-sample property, and on the bit-exact top-level tests.
- `hbd`: the read multiplexers of `hbd_sample_buf` return zero for an address at or past the
  last slot, which the checkers show never occurs; the guard costs a compare per read port.
- `bq`, `hbd`, `lat` top-level benches: the commit window's c_r counts the samples accepted
  before the STATUS read's AR handshake, while the specifications count to its read strobe; with
  a read waiting behind another (OUTSTANDING = 2) the strobe is later, so the bench's window is
  narrower than the specification's and could refuse a legal switch point, never accept a wrong
  one. The benches read STATUS one read at a time, so in their runs no read waits and the two
  windows agree.
- `cic`: the per-channel integrator and comb state is addressed by the registered channel index
  instead of rotating through the stage (a decision, specification "Channels and frames"): an
  early TLAST restarts the channel count with no dead cycle, and only one state word per stage
  changes per sample.
