=============================
dovetail-fir: test plan
=============================

.. contents::
   :local:
   :depth: 1

Every test is self-checking and runs under ``make test``
(``pytest -q tests/fir``). Simulations use Verilator with the bound
checkers of ``rtl/fir/checkers/`` and of the shared cells in
``rtl/common/checkers/`` and ``--assert`` on, start from random
register values (``+verilator+rand+reset+2``), use fixed named seeds, and
carry a cycle watchdog. Expected values come from the bit-true model in
``tests/fir/model/fir_model.py``, written from the specification.

Model tests
===========

``tests/fir/model/test_fir_model.py``
   The bit-true model against values computed by hand from the specification.

``tests/fir/model/test_fir_sqnr.py``
   SQNR of the model against the reference document's expression, three tap sets.

Elaboration tests
=================

``tests/fir/elab/test_illegal_params.py``
   Every illegal parameter set stops Verilator, slang, Yosys and Icarus with
   the missing module named in the specification; the defaults and the legal
   corners build.

Unit tests
==========

One file per unit in ``tests/fir/unit/`` (two for the commit check):

==========================================  ==================================================
file                                        unit
==========================================  ==================================================
``test_fir_axil_regs.py``                   AXI4-Lite register file, error responses, lock
``test_fir_commit_check.py``                commit check (``dsp_commit_check`` at the core's
                                            mapping): sum of abs(b) walk, accept/reject, swap
``test_fir_commit_check_after_reset.py``    commit check: the first check after every kind of
                                            reset decides on its own taps
``test_fir_coeff_bank.py``                  active bank (``dsp_coeff_bank`` at the core's
                                            mapping): swap copy, per-pass tap read
``test_fir_stream_ctl.py``                  input buffer, pass sequencer, addresses, advance
``test_fir_sample_buf.py``                  circular sample buffer
``test_fir_lane.py``                        one MAC lane
``test_fir_final_add.py``                   final adder (``dsp_final_add`` at NIN = L): adder
                                            tree, round and saturate
==========================================  ==================================================

The reset synchroniser, the two-entry stream buffer and the AXI4-Lite channel logic are the
shared cells ``dsp_reset_sync``, ``dsp_skid_buf`` and ``dsp_axil_slave``; their unit tests are in
``tests/common/``. The commit check, the active bank and the final adder are the shared cells
``dsp_commit_check``, ``dsp_coeff_bank`` and ``dsp_final_add``: the FIR unit tests above build each
cell at the parameters fir_top gives it, against the core's model, and ``tests/common/`` holds the
cells' own tests.

Top-level tests
===============

``tests/fir/top/test_top.py`` (library ``tests/fir/top/fir_tb.py``) drives
``fir_top`` with cocotbext-axi: an AXI4-Lite master, an AXI4-Stream source
whose pad bits above BIN carry random junk, and a sink. A monitor records
every handshake on all five channels and on both streams with its edge
number; the scoreboard compares every m_axis beat bit for bit with the model
(the sign extension to the byte-wide bus included) and checks that input and
output counts agree, so a dropped or duplicated sample fails. Each test
resets asynchronously at its start and once mid-operation; the reset routine
checks that the outputs go idle at once and that the ready outputs rise on
the third edge after ``aresetn`` rises.

Parameter sets (``test_top_sim[<name>]``):

==========  =================================================  ===================
name        parameters                                         why
==========  =================================================  ===================
defaults    N=32 BIN=8 BCOEFF=12 BACC=24 BOUT=12 L=4           P=8, R=L
n33_l4      N=33, L=4, other defaults                          P=9, ragged R=1
n_eq_l      N=4, L=4, other defaults                           P=1
l1          N=8 BIN=10 BCOEFF=12 BACC=22 BOUT=12 L=1           one lane, pad bits,
                                                               BACC = BIN+BCOEFF
n6_l4       N=6, L=4, other defaults                           P=2, ragged pass
                                                               that can stall
==========  =================================================  ===================

=================================  ============================================================  ==========
test                               checks                                                        sets
=================================  ============================================================  ==========
test_program_and_stream            program taps and Qout, commit, poll STATUS, read back         all
                                   (sign-extended), random gaps and backpressure
test_throughput_latency            P cycles between outputs at full rate; latency P+K with       all
                                   one sample every P or more cycles
test_stall_every_pass              directed delay sweep and random stalls until every            all
                                   reachable pass index stalls
test_reset_while_streaming         reset mid-stream: outputs idle, nothing stale comes out,      all
                                   registers at reset values, fresh history after
test_commit_while_streaming        set B committed while set A streams: one switch index s,      all
                                   c_w - 2 <= s <= c_r; P rounds, the COMMIT delayed 0..P-1
                                   cycles so the check ends at every pass phase
test_commit_while_m_axis_stalled   commit with a full, frozen pipeline: BUSY held, no swap       all
                                   until m_axis is released, then a clean switch
test_commit_bound                  sum abs(b) = bound - 1 accepted, = bound rejected with the    all
                                   old set in use, REJECTED kept during the next check and
                                   cleared by a good commit
test_full_scale_negative           -2^(BIN-1) input against alternating-sign taps at the         all
                                   largest magnitude within the bound; saturation
test_error_responses               SLVERR with data 0 on unmapped offsets, STATUS write,         all
                                   writes while BUSY, QOUT above BACC-1; partial WSTRB on
                                   COEFF and QOUT; COMMIT without byte 0 or START
test_axil_channel_order            hand-driven AXI4-Lite: AW before W, W before AW, together;    all
                                   B and R held until READY; WSTRB = 0; address bits 1:0
test_zero_toggles_idle             every signal of the design (hierarchy walk, checkers and      all
                                   clocks excluded) sampled 200 idle cycles: zero toggles
test_sqnr_design_sets              three designed sets, bit-exact outputs, measured SQNR         all
                                   within 1 dB of the prediction
test_cover_summary                 every required cover point of the set was hit                 all
=================================  ============================================================  ==========

Cover points
============

Counted by the monitor from the ports and the specification's observation
points; ``test_cover_summary`` fails if a required one is zero.

* ``stall at pass p``: a cycle with ``ctl_advance`` low, ``ctl_valid_s1``
  high and ``ctl_pass_idx_s1`` = p. Required for every p the engine can
  freeze in: ``advance`` falls only in the cycle a result enters the round
  stage with the output buffer full, when the next output is at pass 3+T
  at most, so p runs over 0..min(P-1, 3+T). ``test_stall_every_pass`` also
  checks that no stall lands beyond that range.
* ``ragged pass stalled``: a stall at p = P-1 when R < L, required where
  that pass is reachable (n6_l4).
* ``swap while m_axis stalled``: a swap whose commit waited through a cycle
  with the engine frozen and m_axis stalled.
* ``accept at bound``, ``reject at bound+1``: the two bound commits, required
  where N taps can reach the bound (not n_eq_l, whose largest set is below
  it; that set is checked as accepted).
* ``reset while streaming``: a reset with samples in flight or queued.

Measurements
============

===========================  ===========================  ==============================
measurement                  target                       test
===========================  ===========================  ==============================
cycles per output            P exactly, full rate         test_throughput_latency
latency                      P + K edges, idle engine     test_throughput_latency
idle toggles                 zero over 200 cycles         test_zero_toggles_idle
SQNR                         within 1 dB of prediction    test_sqnr_design_sets
===========================  ===========================  ==============================

Each top-level simulation writes its cover counts and measurements to
``top_results.json`` in its build folder.

Other checks
============

===================  ==================================================================
target               what it runs
===================  ==================================================================
``make coverage``    the suite above again with Verilator's line and branch coverage,
                     merged with ``verilator_coverage``; at least 90 % of the lines and
                     branches of ``rtl/fir/*.v``, every exclusion with its reason in
                     ``tests/fir/coverage/exclusions.txt``, and the cover-point check of
                     every top-level set run and passed
``make formal``      the SymbiYosys proofs of ``formal.rst``; each proved property is
                     also a concurrent assertion of a bound checker
``make mutants``     the 30 deliberate one-line RTL faults of
                     ``tests/fir/mutants/mutants.tsv``, each on a copy of the tree,
                     against the test named for it
``make gate-sim``    run by ``make pnr``: the synthesised netlist on Icarus with the
                     platform's cell models, a reset from X and one program-and-stream
                     test against the model (``tests/fir/gate/test_gate.py``)
===================  ==================================================================
