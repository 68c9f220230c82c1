# dovetail-fir

A parameterized, time-shared fixed-point FIR filter core in Verilog-2005: the channel filter behind
sigma-delta and SAR converters. Samples arrive on AXI4-Stream, filtered samples leave on AXI4-Stream,
and the taps, the output shift and the commit control sit behind AXI4-Lite. L multiply-accumulate
lanes serve N taps in ceil(N/L) cycles per output from a circular sample buffer. A commit checks the
new tap set against the accumulator's dynamic range before it swaps in at an output boundary, so the
accumulator never wraps.

The specification is [doc/fir/spec.rst](doc/fir/spec.rst); the integration guide, which turns an
integrator's figures into legal parameters, is [doc/fir/integration.rst](doc/fir/integration.rst);
the test plan is [doc/fir/testplan.rst](doc/fir/testplan.rst).

## Parameters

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
Verilator, slang, Yosys and Icarus.

## Layout

| path | holds |
|---|---|
| rtl/fir/ | the RTL, one module per file, `fir_params.vh` and `fir_regs.vh`, `fir_rtl.f` (synthesis file list), `fir_lint.vlt` (lint waivers with reasons) |
| rtl/fir/checkers/ | bound SystemVerilog checkers and `fir_checkers.f`; never synthesised |
| tests/fir/model/ | the bit-true Python model, the SQNR model and their pytest tests |
| tests/fir/unit/ | a cocotb unit test per unit |
| tests/fir/top/ | the top-level cocotb testbench |
| tests/fir/elab/ | tests that each illegal parameter set fails to elaborate |
| tests/fir/gate/ | the gate-level checks of the synthesised netlist (run by `make pnr`) |
| tests/fir/coverage/ | the coverage check and its exclusion list |
| tests/fir/mutants/ | the mutant table, the draw and the mutant runner |
| formal/fir/ | the SymbiYosys harnesses of the control units |
| flow/fir/ | the OpenROAD flow configuration, the constraints and the pnr target |
| tests/fir/common/ | the shared cocotb-on-Verilator runner |
| doc/fir/ | specification, integration guide, test plan |

## Build and test

Tools on PATH: Verilator 5.052, slang, Yosys 0.69, Icarus Verilog 13, Verible, Python 3.11, make, g++.
The Python packages are pinned in `tests/requirements.txt`; CI installs them into `build/venv`.

```
bash .ci/run                                   # installs the Python packages, then runs:
make lint test elab coverage formal mutants    # the test command
```

- `make lint`: Verilator `--lint-only -Wall` and slang (warnings are errors) over the RTL and the
  checkers at four parameter sets, and Verible's format check. Waivers are in `rtl/fir/fir_lint.vlt`.
- `make test`: pytest over `tests/fir`: the model's tests, the elaboration-check tests, every unit test
  and the top-level tests. Every simulation runs on Verilator with `--assert`, the bound checkers and
  random initial register values.
- `make elab`: Yosys reads the design at the defaults and at N = 33, L = 4 and fails on any latch,
  combinational loop, undriven or multiply driven net.
- `make coverage`: the whole suite again with Verilator's line and branch coverage
  (`--coverage-line`), merged by `verilator_coverage`; fails below 90 % of the lines or branches of
  `rtl/fir/*.v`, on an exclusion without a reason (`tests/fir/coverage/exclusions.txt`, empty), or
  when the top-level cover-point checks did not run and pass. Verilator counts statement blocks and
  branches of procedural code; continuous assignments and generate alternatives are not measured.
- `make formal`: SymbiYosys proves the key control properties of the skid buffer, the commit check,
  the stream control and the register file (`formal/fir/`, described in
  [doc/fir/formal.rst](doc/fir/formal.rst)); every proved property is also a concurrent assertion of
  a bound checker. Any task that does not end PASS fails.
- `make mutants`: 30 one-line RTL faults drawn once with `shuf` (`tests/fir/mutants/mutants.tsv`,
  deliberate test bugs), each applied to a copy of the tree and run against the test named for it;
  fails unless each is killed in simulation or is one of at most two waived with a reason.
- `make pnr` (outside the per-landing CI; needs `FLOW_HOME`): the stock OpenROAD flow takes the
  defaults through detailed route on ASAP7 in `build/pnr` with `flow/fir/config.mk` and
  `flow/fir/constraint.sdc` (300 MHz, 40 % of the cycle as input and output delay on every port),
  then fails unless every net is routed, the router reports no DRC violation and setup and hold
  slack are non-negative at the WC and BC corners. Last, the synthesised netlist runs on Icarus
  with the platform's RVT cell models (`make gate-sim`): a reset from X with every control output
  known and the readies rising on the third edge, and one program-and-stream test bit-exact
  against the model.

## Measured figures

| figure | target | measured | by |
|---|---|---|---|
| cycles per output, full load | P (8 at the defaults, 1 at N = L) | 8 at the defaults, 9 at N = 33 L = 4, 1 at N = L = 4, 8 at N = 8 L = 1 | `make test` (tests/fir/top, `test_throughput_latency`) |
| latency, idle engine | P + K, K at most 8 | 15 at the defaults (K = 7), 16 at N = 33 L = 4, 8 at N = L = 4, 14 at L = 1 | `make test` (same test) |
| SQNR against lfilter, three tap sets | within 1 dB of the reference document's expression | within 0.35 dB at every top-level parameter set | `make test` (tests/fir/top `test_sqnr_design_sets`, tests/fir/model) |
| RTL line and branch coverage | 90 % | 77/77 lines, 128/128 branches (100 %), no exclusion | `make coverage` |
| formal proofs of the control units | every task PASS | 14 of 14 tasks PASS (4 units, 10 proofs and 4 cover runs) | `make formal` |
| mutants | every mutant killed, at most two waived | 29 killed, 1 waived (M05: the AR address register loads on ARVALID, functionally equivalent) | `make mutants` |
| datapath toggles with s_axis idle | 0 | 0 over 200 idle cycles, every signal of the design | `make test` (tests/fir/top `test_zero_toggles_idle`) |
| synthesised netlist from X in Icarus | every control output known through reset; one top-level test bit-exact | both pass: readies rise on the third edge, 500 outputs match the model | `make gate-sim` (part of `make pnr`) |
| layout at 300 MHz on ASAP7, defaults | no negative slack at WC and BC, routed, no DRC | worst setup slack +1441 ps (WC), worst hold slack +11.2 ps (BC), every net routed, 0 DRC violations, 14,262 cells, 1,806 um2 | `make pnr` |


## Known issues

Every feature not yet built, failing test, missed target and known weakness, one line each.

- Stalls land only at pass indices 0..min(P-1, 3+T): `advance` falls only when a result reaches the
  round stage with the output buffer full (specification, "Stall in the middle of a pass"). At the
  defaults passes 5..7, and at N = 33 L = 4 passes 5..8 (the ragged pass among them) can never be
  frozen in the issue stage; the top-level tests require the reachable passes and cover the ragged
  pass stalled at N = 6, L = 4.
- The formal proofs of the commit check run at N = 4, 5 and 8 with BACC lowered so that both
  verdicts occur; at N = 32 neither PDR nor k-induction finished in 300 s. The register file is
  proved at N = 3 and 4, the skid buffer at widths 8 and 16, the stream control at the defaults
  and at N = 33, L = 4.
- Mutant M05 (the AR address register loading on ARVALID instead of on the handshake) is waived
  as functionally equivalent: the register is read only after a handshake, which loads the same
  address; eqy did not finish the proof (12 of 925 partitions unproved), so the waiver rests on
  that reasoning.
- Coverage counts what Verilator measures: procedural statements and branches of the elaborated
  parameter sets; continuous assignments and untaken generate alternatives are not measured.
- The BC corner's hold figure rests on the platform's BC library set, which the flow reports
  (STA-1111) as a different release from the WC set, with different arcs for XOR2, XNOR2 and HAxp5.
