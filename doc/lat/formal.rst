========================================
dovetail-fir: lattice FIR, formal proofs
========================================

.. contents::
   :local:
   :depth: 1

SymbiYosys proves the key control properties of two units of the lattice FIR
without a bound: the wavefront scheduler ``lat_seq``, together with the swap
wave of ``lat_coeff_bank`` that follows its schedule, and the register map
``lat_regs``. The AXI4-Lite channel logic inside ``lat_regs`` is the shared
slave, proved at OUTSTANDING = 2 (the value the unit uses) in
``formal/common/`` ("dovetail common cells: specification", section "Formal
proofs"). ``make formal`` runs every task of ``formal/lat/*.sby`` with those
of ``formal/common/`` and fails unless every task ends PASS: a failed,
undecided, erroring or timed-out proof, or an unreached cover point, fails the
target.

Method
======

Each harness, ``formal/lat/<unit>_formal.sv``, instantiates the unit (the
scheduler's also ``lat_coeff_bank``, on the scheduler's ``seq_advance`` and
``seq_stage_s0``), leaves its inputs free apart from the assumptions below,
and rebuilds what the checkers rebuild: the history of the issues one and two
advancing cycles back, the admissions of the last 2M+1 advancing cycles with
their waited flag and set epoch, the samples between admission and final
result, the reference swap wave, and a model of the shadow bank built from
the accepted writes. Every property is an immediate assertion in an
``always @(*)`` block, guarded by ``if``; ``$past`` is a registered copy
(``f_prev_*``), and a property over two cycles is checked only when reset was
released in both, as the checkers' ``disable iff`` does. Reset is asserted in
the first cycle and free afterwards, so resets in the middle of a wavefront
or a wave are explored too. The sources are read with ``read_slang``; the
harnesses read the internal registers the checkers are bound to by
hierarchical reference.

Every proof is by ``abc pdr`` (property-directed reachability, which finds
its own inductive invariant); no hand-written induction lemma is needed. The
cover tasks run ``smtbmc yices`` and must reach every ``c_*`` point of their
harness, so that no proof passes because its antecedents cannot happen.

========  =====================================================  ==========  =========
harness   parameter set (task)                                   engine      time
========  =====================================================  ==========  =========
lat_regs  defaults, M=8 BK=16 E=1 (defaults_pdr)                 abc pdr     5 s
lat_regs  M=5 E=2 BK=12 (m5_e2_bk12_pdr)                         abc pdr     2 s
lat_regs  M=1 E=1 BK=2 (m1_bk2_pdr)                              abc pdr     < 1 s
lat_regs  M=5 E=2 BK=12 (m5_e2_bk12_cover), depth 10             smtbmc      2 s
lat_seq   defaults, M=8 E=1: S=8 (defaults_pdr)                  abc pdr     14 s
lat_seq   M=5 E=2: S=3 R=2 (m5_e2_pdr)                           abc pdr     4 s
lat_seq   M=7 E=3: S=3 R=1, EU=3 (m7_e3_pdr)                     abc pdr     19 s
lat_seq   M=3 E=3: S=1 (m3_e3_pdr)                               abc pdr     4 s
lat_seq   M=5 E=2 (m5_e2_cover), depth 20                        smtbmc      1 s
========  =====================================================  ==========  =========

The lattice tasks take 51 s on one core (measured with ``make formal``; the
shared cells' tasks add about 7 s). The sets: the defaults; a ragged last
engine of two stages, and of one stage with three engines (the unit test's
set); one stage per engine, where a sample enters the next engine at every
issue. For the map: BK = 12 ends a coefficient inside its second byte and
leaves K[6..32] of the K page unmapped; M = 1, BK = 2 is the smallest set.

The cover points: a stall in the middle of a wavefront, a refused admission,
back-to-back admissions, a final result of a sample that waited and of one
that did not, a sample entering the last engine, a swap while samples are in
flight, a wave stalled, a sample of the old set issuing stage M after the
swap edge, the end of a wave; a commit start, a locked K write answered
SLVERR on the bus, a partial K write, a saturation pulse in the cycle of a
clearing write, SAT cleared, an unmapped read, STATUS read while BUSY, both
write halves held, and a read held behind the one being answered.

Assumptions
===========

* scheduler and bank: the commit start is high only in a cycle that follows
  one with neither the start nor ``bank_busy`` and out of reset. That is the
  register map's guarantee (``f_commit_start``, ``f_commit_not_busy`` and
  ``f_idle_at_release`` below, proved with ``bank_busy`` free), so the two
  proofs do not lean on each other in a circle. The stream side is free: any
  input-buffer head and data, any ``out_push_valid`` and ``outbuf_ready``, any
  shadow bank;
* register map: none. The AXI4-Lite master, ``bank_busy`` and the
  saturation pulses are free.

Properties and their checker assertions
=======================================

Each formal property ``f_x`` is the same condition as the concurrent
assertion ``a_x`` of the checker named in its table, which every Verilator
test runs.

lat_seq (``lat_seq_chk``)
-------------------------

==========================================  ============================  ==========================================
formal                                      checker                       property
==========================================  ============================  ==========================================
f_advance                                   a_advance                     advance == !(result held and buffer full)
f_admit                                     a_admit                       admission exactly when advance, a head
                                                                          and engine 0 free; pop = that without
                                                                          the head
f_enables                                   a_enables                     multiply, add and output enables are the
                                                                          valid bits gated by advance
f_hold                                      a_hold, a_hold_flags          without advance every register holds:
                                                                          valid, stage, waited flags, final flag,
                                                                          head waited, admission register
f_waited_after_refusal                      a_waited_after_refusal        the head's waited flag rises only after a
                                                                          refused admission
f_final_push_after_admit                    a_final_push_after_admit      no final result without an admitted sample
f_engine_bound                              a_engine_bound                samples in the engines <= 2 EU + 2
f_in_flight                                 a_in_flight                   admitted minus final == valid issues +
                                                                          valid multiply stages + final flag
f_final                                     a_final                       final flag == last stage of the last
                                                                          engine two advancing cycles back
f_out_waited                                a_out_waited                  a final result carries its sample's
                                                                          waited flag from admission
g_eng[e].f_s1_is_history                    a_s1_is_history               multiply-stage control == last issue
g_eng[e].f_stage_in_range                   a_stage_in_range              issued stage < stages of the engine
g_eng[e].f_stage_s1_in_range                a_stage_s1_in_range           the same in the multiply stage
g_eng[e].f_no_collision                     a_no_collision                continue and enter never together
g_eng[e].f_issue_follows                    a_issue_follows               stage j > 0 follows j-1 of this engine,
                                                                          stage 0 the previous engine's last stage
                                                                          (or the admission), two advancing cycles
                                                                          back
g_eng[e].f_no_lost_stage                    a_no_lost_stage               every due stage issues
g_eng[e].g_stage[j].f_issue_admitted        a_issue_admitted              stage m issues 2m-1 advancing cycles
                                                                          after its sample's admission (also
                                                                          ``lat_top_chk``)
==========================================  ============================  ==========================================

Swap wave: lat_coeff_bank (``lat_coeff_bank_chk``, ``lat_top_chk``)
-------------------------------------------------------------------

==========================================  ============================  ==========================================
formal                                      checker                       property
==========================================  ============================  ==========================================
f_load_onehot                               a_load_onehot                 at most one K[m] loads per cycle
f_load_with_advance                         a_load_with_advance           loads only with advance and BUSY
g_wave[m].f_load_order                      a_load_order                  K[1..M] load in order
f_load_pace                                 a_load_pace                   two advancing cycles between loads
f_busy_rise                                 a_busy_rise                   BUSY rises only after a commit start
f_busy_fall                                 a_busy_fall                   BUSY falls only after K[M] loaded
g_wave[m].f_word_hold                       a_word_hold                   active K[m] changes only with its load
g_wave[m].f_word_load                       a_word_load                   a load takes the shadow word
g_eng[e].g_stage[j].f_read_port             a_read_port                   each engine reads k of its issued stage
g_eng[e].g_stage[j].f_one_set_per_sample    a_one_set_per_sample          every stage of a sample reads K[m] of
                                            (``lat_top_chk``)             the set active at its admission: the
                                                                          loads of K[m] seen so far equal the loads
                                                                          of K[1] up to the admission
==========================================  ============================  ==========================================

The set epochs are counted modulo 2 in the proof (modulo 256 in
``lat_top_chk``), which keeps the defaults at 14 s (28 to 44 s modulo 4; with
8-bit counters M = 3 alone took 46 s). It loses nothing: with the load order,
the pace and the issue time proved, each completed wave adds one load to both
counts of a sample or to neither, and a wave that has loaded K[1] by a
sample's admission has loaded K[m] by that sample's read of it, so the two
counts are equal, not only congruent.

lat_regs (``lat_regs_chk``)
---------------------------

==========================================  ============================  ==========================================
formal                                      checker                       property
==========================================  ============================  ==========================================
f_wr_err                                    a_wr_err                      SLVERR exactly for unmapped offsets and
                                                                          for K[m] or COMMIT while BUSY
f_rd_err                                    a_rd_err                      read SLVERR exactly for unmapped offsets
f_rd_err_data_zero                          a_rd_err_data_zero            a refused read answers 0
f_rd_status                                 a_rd_status                   STATUS reads BUSY and SAT, 0 elsewhere
f_rd_commit_zero                            a_rd_commit_zero              COMMIT reads 0
f_rd_k_sign_ext                             a_rd_k_sign_ext               K[m] reads the shadow, sign-extended
f_shadow_model                              a_shadow_model                shadow == model of the accepted writes
                                                                          (strobed bytes of the sign-extended
                                                                          image, cut to BK bits)
f_shadow_only_by_write                      a_shadow_only_by_write        shadow changes only by an accepted write
f_shadow_locked_while_busy                  a_shadow_locked_while_busy    shadow unchanged after a BUSY cycle
f_err_changes_nothing                       a_err_changes_nothing         a write answered SLVERR changes no shadow
                                                                          word, starts nothing, clears no SAT
f_commit_start                              a_commit_start                start exactly on the edge after an
                                                                          accepted COMMIT write, byte 0, bit 0
f_commit_not_busy                           a_commit_not_busy             no start after a BUSY cycle
f_commit_with_bvalid                        a_commit_with_bvalid          the start comes with its OKAY response
f_sat_set                                   a_sat_set                     a saturation pulse sets SAT
f_sat_hold                                  a_sat_hold                    SAT stays without a clearing write
f_sat_rise                                  a_sat_rise                    SAT rises only with a pulse
f_sat_clear                                 a_sat_clear                   a STATUS write with byte 0 and bit 2,
                                                                          without a pulse, clears SAT
f_idle_at_release                           a_idle_at_release             no start and SAT clear at reset release
==========================================  ============================  ==========================================

Not proved
==========

* Larger sets: the register map at M = 32, BK = 24 (a 768-bit shadow and its
  model) was still at PDR frame 4 after 50 s, and the scheduler at M = E = 8
  had not closed after 85 s; both are left out to keep the block's proofs
  within about a minute and a half. The schedule and the map are the same
  generate loops at every M and E; the simulations run the larger sets.
* Data: the admission register is proved to hold, not to take the head's
  sample, and the engines' arithmetic and ``lat_out`` have no proof; the
  unit tests compare them with the bit-true model.
* The block-level properties of ``lat_top_chk`` other than the two above
  (samples in flight across the buffers, the idle latency 2M + 5, reset of
  the ports): they span every unit and are checked in simulation only.
* Liveness: that a waiting sample is eventually admitted or a wave
  eventually ends is not stated; the proofs are safety properties
  (``f_admit`` and ``f_no_lost_stage`` say that nothing due is skipped).
