===============================================
dovetail-fir: biquad IIR cascade, formal proofs
===============================================

.. contents::
   :local:
   :depth: 1

SymbiYosys proves the key control properties of two units of the biquad
cascade, without a bound: the slot sequencer ``bq_seq`` (slot order b2, b1,
a2, a1, b0, section and engine scheduling, the global advance hold, the
output boundary for the swap, ``seq_final_s1`` on every slot of the last
section) and the commit check ``bq_commit_check`` (the stability verdict of
each section at its own shadow SHIFT against an exact reference, the busy,
rejected and swap handshake). The shared cells have their own proofs in
``formal/common/`` ("dovetail common cells: specification", section "Formal
proofs"). ``make formal`` runs every task of every ``formal/bq/*.sby`` (the
block's sign-off list names ``formal``) into ``build/formal/<file>_<task>/``
and fails unless every task ends PASS: a failed, undecided (UNKNOWN),
erroring or timed-out proof, or an unreached cover point, fails the target.

Method
======

Each unit has one harness, ``formal/bq/<unit>_formal.sv``, that instantiates
it with the seven block parameters, leaves its inputs free apart from the
assumptions below, and rebuilds what the unit's checker rebuilds: for the
sequencer the slot each engine issued last, the output boundary from the
slot counters, SECTIONS and G decoded from the bank's per-engine view; for
the commit check the busy-cycle count and the exact stability verdict. Every
property is an immediate assertion in an ``always @(*)`` block, guarded by
``if``; ``$past`` is a registered copy (``f_prev_*``), and a property over
two cycles is checked only when reset was released in both, as the
checkers' ``disable iff`` does. Reset is assumed asserted in the first cycle
and is free afterwards, so resets in the middle of operation are explored
too. The sources are read with ``read_slang``; the harnesses read the
internal registers that the checkers are bound to by hierarchical reference.

Engines: ``abc pdr`` (property-directed reachability) for the sequencer,
whose state is a few counters and flags per engine; ``smtbmc yices``
k-induction for the commit check, whose walk lemmas make it inductive in one
step at every parameter set.

==================  ============================================================  ===========  ===================  ======
harness             parameter sets (task)                                         engine       depth / PDR frames   time
==================  ============================================================  ===========  ===================  ======
bq_seq              defaults, NSEC=4 L=1 (defaults_pdr)                           abc pdr      19 frames            2 s
bq_seq              NSEC=3 L=2, the ragged last engine (n3_l2_pdr)                abc pdr      13 frames            1 s
bq_seq              NSEC=8 L=3 BIN=12, engines of 3, 3, 2 sections (n8_l3_pdr)    abc pdr      31 frames            8 s
bq_seq              NSEC=3 L=2 (n3_l2_cover)                                      smtbmc       30 (all by step 11)  1 s
bq_commit_check     defaults, NSEC=4 L=1 BCOEFF=18 BACC=48 (defaults_kind)        k-induction  2 (inductive at 1)   2 s
bq_commit_check     NSEC=2 L=2 BIN=8 BCOEFF=4 BDATA=8 BACC=14 BOUT=8              k-induction  2 (inductive at 1)   1 s
                    (narrow_kind)
bq_commit_check     NSEC=8 L=3 BCOEFF=24 BDATA=32 BACC=64 (wide_l3_kind)          k-induction  2 (inductive at 1)   6 s
bq_commit_check     defaults (defaults_cover)                                     smtbmc       20 (all by step 9)   3 s
==================  ============================================================  ===========  ===================  ======

The block's eight tasks take 24 s on one core (measured with ``make formal
BLOCK=bq``; with the shared cells, ``BLOCK="common bq"``, 36 s).

The cover tasks must reach every ``c_*`` point of the harness, so that no
proof passes because its antecedents cannot happen. Sequencer: the
admission hold for a pending swap, an admission on the swap edge, a swap
that changes SECTIONS, back-to-back frames of engine 0 and, per engine, a
frame start and end, a stall in the middle of a frame and the final flag on
a b2 slot. Commit check: both verdicts, a rejection followed by an accepted
commit, a waiting swap, an accepted and a rejected set at a SHIFT other
than F, the pair A1 = A2 = -2^(BCOEFF-1) rejected at SHIFT = BCOEFF (one
below the clamp), a set accepted at a SHIFT above BCOEFF+1, and an
unstable section past SECTIONS that the check ignores.

The narrow set puts the clamp (SHIFT >= BCOEFF+1 = 5) well inside its 4-bit
SHIFT field, and the wide one has eight sections, G from 1 to 3 and the
widest coefficients. The sequencer's sets are one engine, the ragged two
engines (at SECTIONS <= 2 only engine 0 is used) and three engines with
GW = 2.

Assumptions
===========

Only what another unit guarantees, and each of those is checked in every
simulation by an assertion of the unit's own checker:

* commit check: SECTIONS in 1..NSEC at a commit start and while busy (the
  register file refuses other values; ``a_sections_range``); a commit start
  only while not busy (``bq_regs_chk``, and ``a_start_not_busy``); the
  shadow coefficients, SHIFT values and SECTIONS unchanged in every busy
  cycle (the register file's shadow lock; ``a_shadow_stable_busy``).
  ``seq_swap_ok`` is free. Every SHIFT field value is allowed, the values
  above BACC-1 that the register file refuses included;
* sequencer: the active configuration (``bank_eng_used``,
  ``bank_eng_last_sec``, ``bank_eng_final``) is that of one SECTIONS value
  S in 1..NSEC, with G = ceil(S/L) and engine e owning sections e*G ..
  min(S, (e+1)*G)-1, as the coefficient bank gives it, and changes only on a
  swap edge (``cc_pending`` and ``seq_swap_ok``) or in reset
  (``a_config_legal``, ``a_config_at_swap``). The stream inputs,
  ``out_res_valid_s7``, ``outbuf_ready`` and ``cc_pending`` are free:
  the proof does not lean on the commit check holding SWAP_PENDING until
  the swap.

The commit check's guarantee to the sequencer (the swap only while
SWAP_PENDING with ``seq_swap_ok``) is proved here without any assumption on
the sequencer, and the sequencer's proof assumes nothing of the commit
check, so the two proofs do not lean on each other in a circle.

Properties and their checker assertions
=======================================

Each formal property ``f_x`` is the same condition as the concurrent
assertion ``a_x`` of the unit's bound checker that every Verilator test
runs (names differ only where listed).

bq_seq (``bq_seq_chk``)
-----------------------

==========================  ==========================  ========================================
formal                      checker                     property
==========================  ==========================  ========================================
f_advance                   a_advance                   advance == !(result held and output
                                                        buffer not ready)
f_boundary_def              a_boundary_def              output boundary == every engine between
                                                        frames and none about to start
f_swap_ok                   a_swap_ok_def (a_swap_ok,   swap_ok == advance at an output boundary
                            a_swap_ok_complete)
f_swap_ok_no_frame          a_swap_ok_no_frame          no frame in progress at swap_ok
f_admit_at_boundary         a_admit_at_boundary         admission only with advance, a waiting
                                                        sample and engine 0 between frames
f_admit_held_for_swap       a_admit_held_for_swap       no admission while a swap is pending
                                                        and the cascade has not drained
f_admit_when_free           a_admit_when_free           otherwise a waiting sample is admitted
f_single_engine_boundary    a_single_engine_boundary    one engine used: every frame boundary of
                                                        engine 0 is an output boundary
f_frozen                    a_frozen                    nothing issues while advance is low
f_frozen_hold               a_frozen_hold               counters and issue registers hold on an
                                                        edge with advance low
f_x_load, f_x_hold          a_x_load, a_x_hold          the admitted sample, aligned, loads on
                                                        admission only
f_idle_at_release           a_idle_at_release           between frames when reset releases
f_slot_range                a_slot_range                slot counter <= b0
f_sec_range                 a_sec_range                 section counter <= the engine's last
                                                        section
f_mid_def                   a_mid_def                   in a frame == a counter off b2 of
                                                        section 0
f_slot_order                a_slot_order                b2 b1 a2 a1 b0 in one section
f_section_order             a_section_order             sections in order, each after the b0 of
                                                        the one before
f_frame_start               a_frame_start               a frame starts only after the last one
                                                        ended
f_no_gap                    a_no_gap                    a started frame issues on every
                                                        advancing cycle
f_chain, f_chain_only       a_chain, a_chain_only       engine e > 0 starts exactly on the
                                                        cycle after e-1 issued its frame end
f_unused_engine_still       a_unused_engine_still       an engine without sections never holds
                                                        or issues a slot
f_issue_regs                a_issue_regs                the issue register holds the slot
                                                        issued last
f_issue_valid               a_issue_valid               an issued slot is flagged valid
f_no_issue_invalid          a_no_issue_invalid          an advancing edge without an issued slot
                                                        clears valid
f_valid_range               a_valid_range               a valid slot lies in the engine's group
f_last_flag                 a_last_flag                 frame end == the b0 slot of the last
                                                        section
f_final_section             a_final_section             final == last used engine and its last
                                                        section, on every slot (b2 to b0)
f_final_cascade             a_final_cascade             final == cascade section e*G + j is
                                                        SECTIONS-1
f_final_b0_ends_frame       a_final_b0_ends_frame       the final b0 slot ends the frame
f_one_final_engine          a_one_final_engine          exactly one final engine (environment)
f_config_decode             a_config_legal              the bank view is that of one SECTIONS
                                                        value (environment)
f_config_at_swap            a_config_at_swap            the view changes only on a swap edge
                                                        (environment)
==========================  ==========================  ========================================

``a_unused_engine_idle`` of the checker follows from
``f_unused_engine_still``.

bq_commit_check (``bq_commit_check_chk``)
-----------------------------------------

==========================  ==========================  ========================================
formal                      checker                     property
==========================  ==========================  ========================================
f_state_legal               a_state_legal               the state is IDLE, CHECK or SWAP_PENDING
f_busy, f_pending           a_busy, a_pending           busy == state != IDLE, pending ==
                                                        SWAP_PENDING
f_swap                      a_swap                      swap == SWAP_PENDING and seq_swap_ok
f_start                     a_start                     a commit start in IDLE begins CHECK
f_busy_from_start           a_busy_from_start           busy rises only after a commit start
f_check_span                a_check_span                CHECK exactly in busy cycles 0..S+1
f_walk_end_time             a_walk_end_time             the walk ends in busy cycle S+1 (the
                                                        checker's a_check_length follows)
f_reject_time               a_reject_time               a rejection ends busy after exactly S+2
                                                        CHECK cycles
f_swap_not_early            a_swap_not_early            no swap before the walk ended
f_swap_when_ok              a_swap_when_ok              swap only while busy and with swap_ok
f_swap_pending              a_swap_pending              after the walk: a stable set, swap ==
                                                        swap_ok
f_accept_stable             a_accept_stable             a set stable at every checked section's
                                                        SHIFT goes to SWAP_PENDING
f_reject_unstable           a_reject_unstable           any other set returns to IDLE with
                                                        REJECTED
f_verdict                   a_verdict                   busy falls with a swap iff the set is
                                                        stable
f_rejected_at_end           a_rejected_at_end           REJECTED changes only when busy falls
f_rejected_changes          a_rejected_changes          ... on the walk end or the swap edge
f_rejected_set              a_rejected_set              a check ending without a swap sets
                                                        REJECTED
f_swap_clears_rejected      a_swap_clears_rejected      the swap clears REJECTED and ends the
                                                        commit
f_group_value               a_group                     while busy G == ceil(SECTIONS/L)
f_idle_at_release           a_idle_at_release           idle when reset releases
==========================  ==========================  ========================================

The reference verdict is the specification's rule without the clamp:
every section s below SECTIONS has abs(A2) < 2^SHIFT_s and abs(A1) <
2^SHIFT_s + A2, in signed integers wide enough for 2^SHIFT at every value of
the SHIFT field (2^SHW + 3 bits in the harness, 72 in the checker), so the
proofs show that the unit's clamped scale P = 2^min(SHIFT, BCOEFF+1) and its
BCOEFF+3-bit compare give the exact verdict.

The proof is kept inductive by lemmas over the walk, each also an assertion
of the checker:

==========================  ==========================  ========================================
formal                      checker                     lemma
==========================  ==========================  ========================================
f_busy_locked               a_busy_locked               busy: busy or a commit start on the
                                                        last edge
f_walk_idx_range            a_walk_idx_range            section index < NSEC
f_walk_idx                  a_walk_idx                  in busy cycle c of CHECK: index c, 0
                                                        once c >= S
f_walk_done                 a_walk_done                 in CHECK: all selected == c >= S
f_walk_valid                a_walk_valid                in CHECK: pair valid == 1 <= c <= S
f_walk_pair                 a_walk_pair                 pair valid: a1, a2 and the one-hot
                                                        2^min(SHIFT, BCOEFF+1) of section c-1
f_walk_unstable             a_walk_unstable             in CHECK: any-unstable == some section
                                                        among the min(max(c-1, 0), S) compared
                                                        is unstable (exact reference)
f_walk_rest                 a_walk_rest                 outside CHECK: index, done, pair valid
                                                        and any-unstable at zero
==========================  ==========================  ========================================

What is not proved
==================

* The other units (register file, coefficient bank, engines, output round,
  top level) have no proof: their assertions run in simulation only. In
  particular the assumptions above (the register file's lock and SECTIONS
  range, the bank's per-engine view and its change on the swap edge only)
  are checked in every simulation but not proved.
* Liveness is not proved: that a pending swap is eventually taken (within
  one frame plus stalls with one engine in use), or that a started frame
  completes. The proofs give the safety half: no bubble inside a frame, no
  move while frozen, and swap_ok at every advancing output boundary.
* Each proof holds at its parameter set only; the sets are chosen for the
  structure they exercise (one engine, a ragged last engine, three engines
  with a two-bit section index; the narrowest and the widest coefficient
  formats). The other lint sets (L = NSEC = 4, NSEC = L = 8) are covered by
  simulation.
* The datapath width of ``seq_x_s1`` is proved only at the listed widths
  (BIN 12 or 16, BDATA 24); the coefficient registers of the walk at
  BCOEFF 4, 18 and 24.
