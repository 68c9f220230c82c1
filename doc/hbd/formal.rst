==========================================================
dovetail-fir: polyphase half-band decimator, formal proofs
==========================================================

.. contents::
   :local:
   :depth: 1

SymbiYosys proves the key control properties of two units of the half-band
decimator without a bound: the stream control (``hbd_stream_ctl``) and the
commit check (the shared cell ``dsp_commit_check`` at the block's mapping).
The shared cells under the stream control and the register file have their
own proofs in ``formal/common/`` ("dovetail common cells: specification",
section "Formal proofs"): the two-entry skid buffer and the AXI4-Lite slave's
channel logic at OUTSTANDING = 2, the value the block uses. ``make formal``
runs every task of every ``formal/common/*.sby`` and ``formal/hbd/*.sby``
into ``build/formal/<file>_<task>/``, writes ``build/formal/summary.txt`` and
fails unless every task ends PASS: a failed, undecided, erroring or timed-out
proof, or an unreached cover point, fails the target. The block's eleven
tasks take about 40 s (about 47 s of processor time) on an idle machine.

Method
======

Each unit has one harness in ``formal/hbd/`` that instantiates it, leaves its
inputs free apart from the assumptions below, and rebuilds what the unit's
checker rebuilds: for the stream control the input buffer, the phase, both
write pointers, the even slot and the index modulo K of the output in the
issue stage, and the lane, centre and token pipeline that moves on advance;
for the commit check the busy-cycle count and the exact sum S over the shadow
taps. ``hbd_commit_check_formal.sv`` instantiates ``dsp_commit_check`` as
``hbd_top`` does (NWORDS = K, WORD_W = BCOEFF, WEIGHT_LOG2 = 1, FIXED_EN = 1,
FIXED_LOG2 = BCOEFF-2, BOUND_LOG2 = BACC-BIN) and takes the block's six
parameters. Every property is an immediate assertion in an ``always @(*)``
block, guarded by ``if``; ``$past`` is a registered copy (``f_prev_*``), and a
property over two cycles is checked only when reset was released in both, as
the checkers' ``disable iff`` does. Reset is asserted in the first cycle and
free afterwards, so resets in the middle of operation are explored too. The
sources are read with ``read_slang``; the harnesses read the registers that
the checkers are bound to (``ctl_phase``, ``ctl_next_pass_s0``,
``ctl_valid_s1``; ``cc_state`` and the walk registers) by hierarchical
reference.

Engines: ``abc pdr`` (property-directed reachability, which finds its own
inductive invariant) for the stream control; ``smtbmc yices`` k-induction for
the commit check, whose walk lemmas make it inductive in one step at every
tap count.

=================  ====================================================  ===========  =============  ======
harness            parameter set (task)                                  engine       depth, frames  time
=================  ====================================================  ===========  =============  ======
hbd_commit_check   defaults, NT=23 BIN=16 BCOEFF=18 BACC=40, K=6         k-induction  3 (inductive   3 s
                   (defaults_kind)                                                    at 1)
hbd_commit_check   NT=27 BIN=20 BCOEFF=24 BACC=45, K=7, bound 2^25       k-induction  3 (inductive   7 s
                   (tight_kind)                                                       at 1)
hbd_commit_check   NT=11 BIN=2 BCOEFF=4 BACC=7, K=3, bound 2^5           k-induction  10             2 s
                   (small_kind)
hbd_commit_check   NT=127 BIN=8 BCOEFF=8 BACC=17, K=32, bound 2^9        k-induction  3 (inductive   6 s
                   (k32_kind)                                                         at 1)
hbd_commit_check   small set, cover (small_cover)                        smtbmc       20             1 s
hbd_commit_check   tight set, cover at step 22 (tight_cover)             smtbmc       23, skip 22    3 s
hbd_stream_ctl     defaults, NT=23 L=3: K=6 P=2 R=3 (defaults_pdr)       abc pdr      13 frames      3 s
hbd_stream_ctl     NT=19 L=2: K=5 P=3 R=1, ragged (nt19_l2_pdr)          abc pdr      16 frames      3 s
hbd_stream_ctl     NT=23 L=6: P=1 (p1_pdr)                               abc pdr      12 frames      5 s
hbd_stream_ctl     NT=23 L=1: P=6 R=1 (l1_pdr)                           abc pdr      26 frames      4 s
hbd_stream_ctl     NT=19 L=2, cover (nt19_l2_cover)                      smtbmc       36             2 s
=================  ====================================================  ===========  =============  ======

The stream control's widths other than NT and L are the defaults. The
commit-check sets other than the defaults lower BACC-BIN so that both
verdicts are reachable: at the defaults S is at most 2^16 + 12 * 2^17 =
1,638,400, below the bound 2^24, so every set is accepted and the cell's
bound compare is constant. ``tight`` is the top-level test set with the
commit bound in reach, ``small`` has an index that wraps below 2^2 and a
base case over a whole walk, ``k32`` the largest K.

The cover tasks must reach every ``c_*`` point of their harness, so that no
proof passes because its antecedents cannot happen. Commit check: an
accepted swap, a rejection, an accepted set waiting for ``swap_ok``, a commit
start while busy, and a rejection followed by an accepted commit (step 14 at
K = 3). At K = 7 that last point takes two walks of K+2 cycles, 22 cycles
after reset, so ``tight_cover`` looks at that step only (``skip 22``): a
search through every earlier step, which has to show each point unreachable
there, did not end within 300 s. Stream control, at the ragged set: an odd
admission in the middle of an output, an even sample waiting for the output
boundary, a stall at the last pass with an odd sample due, the ragged
last-pass mask, back-to-back outputs, a swap point with the last pass still
waiting for its fetch, both pointers wrapping, a complete output token.

Assumptions
===========

Only what another unit guarantees, each of it checked in simulation:

* commit check: the shadow taps stable on the edge after a cycle with busy
  or a commit start (the register file's lock, "dovetail-fir: polyphase
  half-band decimator", section "Shadow lock"; ``a_shadow_locked`` of
  ``dsp_commit_check_chk`` and the shadow rules of ``hbd_regs_chk`` in every
  simulation). The commit start is free, also while busy: the cell ignores
  such a start, and the harness's busy-cycle count runs on through it as the
  checker's does, so the register file's rule that no start comes while busy
  is not needed. ``swap_ok`` is free;
* stream control: none (any s_axis traffic, also against the AXI4-Stream
  rules, any ``fa_res_valid``, ``outbuf_ready`` and active Qout).

Properties and their checker assertions
=======================================

Each formal property ``f_x`` is the same condition as the concurrent
assertion ``a_x`` in the checker that every Verilator test runs.

Commit check: dsp_commit_check at the block's mapping (``dsp_commit_check_chk``)
--------------------------------------------------------------------------------

S is 2^(BCOEFF-2) + 2 * sum abs(C_k), the exact dynamic-range sum of the full
tap set ("dovetail-fir: polyphase half-band decimator", section "Commit check
and swap"), computed by the harness in BCOEFF + ceil(log2 K) + 2 bits, which
cannot wrap.

=======================  ===================  ===========================================
formal                   checker              property
=======================  ===================  ===========================================
f_start_sets_busy        a_start_sets_busy    a commit start taken when idle sets busy
f_busy_from_start        a_busy_from_start    busy rises only after a commit start
f_reject_time            a_reject_time        a rejection ends exactly K+2 CHECK cycles
f_swap_not_early         a_swap_not_early     no swap before the K+2 CHECK cycles end
f_swap_pending           a_swap_pending       after them: accepted set, swap == swap_ok
f_swap_when_ok           a_swap_when_ok       swap only while busy and with swap_ok
f_swap_ends_busy         a_swap_ends_busy     idle after the swap
f_verdict                a_verdict            verdict == S < 2^(BACC-BIN)
f_rejected_at_end        a_rejected_at_end    REJECTED changes only when busy falls
f_rejected_set           a_rejected_set       a check ending without swap sets REJECTED
f_rejected_clear         a_rejected_clear     a swap clears REJECTED
f_idle_at_release        a_idle_at_release    idle when reset releases
f_state_legal            a_state_legal        the state is IDLE, CHECK or SWAP_PENDING
f_busy_state             a_busy_state         busy == state != IDLE
f_check_span             a_check_span         CHECK exactly in busy cycles 0..K+1
f_swap_state             a_swap_state         swap == SWAP_PENDING and swap_ok
=======================  ===================  ===========================================

The walk and reference lemmas are those of the FIR core's mapping
("dovetail-fir: formal proofs", section "Properties and their checker
assertions"), here with the centre term as the walk's starting value and each
tap counted twice: prefix values of S (``f_ref_pre``, element j the centre
term plus 2 abs(C_k) over taps 0..j-1), recomputed while the shadow is free
and carried over from the last cycle while it is locked.

==========================  ==========================  ========================================
formal                      checker                     lemma
==========================  ==========================  ========================================
f_ref_base                  a_ref_base                  reference prefix value 0 is the centre
                                                        term 2^(BCOEFF-2)
g_ref_step[j].f_ref_step    g_ref_step[j].a_ref_step    value j+1 == value j + 2 abs(C_j) of
                                                        the current taps, j = 0..K-1
f_ref_exact                 a_ref_exact                 value K == S of the current taps
f_busy_locked               a_busy_locked               busy: the shadow was locked on the
                                                        last edge
f_walk_idx_range            a_walk_idx_range            tap index < K
f_walk_idx                  a_walk_idx                  in busy cycle c of CHECK: index c,
                                                        0 once c >= K
f_walk_done                 a_walk_done                 in CHECK: all selected == c >= K
f_walk_valid                a_walk_valid                in CHECK: tap valid == 1 <= c <= K
f_walk_tap                  a_walk_tap                  in CHECK, tap valid: operand == C_(c-1)
f_walk_sum                  a_walk_sum                  in CHECK: partial sum == reference
                                                        value of the taps added
f_walk_rest                 a_walk_rest                 outside CHECK: index, done, tap valid
                                                        at zero, sum at the centre term
==========================  ==========================  ========================================

hbd_stream_ctl (``hbd_stream_ctl_chk``)
---------------------------------------

==========================  ==========================  ========================================
formal                      checker                     property
==========================  ==========================  ========================================
f_advance                   a_advance                   advance == !(result held and full)
f_swap_ok                   a_swap_ok                   swap_ok == advance and next pass 0
f_swap_between_outputs      a_swap_between_outputs      at swap_ok a pass waiting for its fetch
                                                        is the last pass of its output
f_next_pass_range           a_next_pass_range           next pass < P
f_pass_idx_range            a_pass_idx_range            issued pass index < P
f_issue_next                a_issue_next                a started output issues its next pass
f_issue_first               a_issue_first               an even admission issues pass 0
f_issue_idle                a_issue_idle                no pass without an admitted even sample
f_idle_holds                a_idle_holds                pass index, read addresses hold when
                                                        no pass issues
f_stall_holds               a_stall_holds               while advance is low: next pass, valid,
                                                        pass index, read addresses, phase, both
                                                        pointers and the token hold
f_in_count_range            a_in_count_range            input buffer 0..2
f_tready                    a_tready                    tready == free entry (after release)
f_phase                     a_phase                     phase 0 after reset, toggled by every
                                                        admission and nothing else
f_even_admit_rule           a_even_admit_rule           even admission only with advance,
                                                        phase 0, next pass 0 and a sample
f_odd_admit_rule            a_odd_admit_rule            odd admission only with advance,
                                                        phase 1 and a sample
f_admit_no_idle             a_admit_no_idle             a sample is admitted as soon as its
                                                        phase allows
f_admit_data                a_admit_data                the oldest sample is written
f_even_wr_addr              a_even_wr_addr              even write address = pointer, 0 after
                                                        reset, +1 mod 2K
f_even_addr_range           a_even_addr_range           even write address < 2K
f_odd_ptr                   a_odd_ptr                   odd pointer 0 after reset, +1 mod K
                                                        per odd admission
f_odd_ptr_range             a_odd_ptr_range             odd pointer < K
f_centre_slot               a_centre_slot               at the pass-0 fetch of output m the odd
                                                        pointer is m mod K
g_lane[j].f_rd_addr_a       g_lane[j].a_rd_addr_a       lane j, pass p: port a reads
                                                        (we - k) mod 2K, k = p*L + j < K
g_lane[j].f_rd_addr_b       g_lane[j].a_rd_addr_b       port b reads (we + 1 + k) mod 2K
g_lane[j].f_rd_addr_range   g_lane[j].a_rd_addr_range   both read addresses < 2K on every lane
f_fetch_en                  a_fetch_en                  mask: lanes 0..R-1 in the last pass,
                                                        all lanes otherwise, gated by advance
f_mult_en                   a_mult_en                   the fetched mask, one stage on
f_acc_en                    a_acc_en                    the multiplied mask, one stage on
f_acc_first                 a_acc_first                 acc_first marks pass 0
f_centre_en_s1              a_centre_en_s1              centre fetch: advance and the fetch of
                                                        pass 0
f_centre_en_s2              a_centre_en_s2              centre, multiply stage: pass 0 only
f_centre_en_s3              a_centre_en_s3              centre, accumulate stage: pass 0 only
f_enables_need_advance      a_enables_need_advance      no lane or centre enable without
                                                        advance
f_sum_valid                 a_sum_valid                 sum_valid after the last pass
f_sum_qout                  a_sum_qout                  token Qout = active Qout at last fetch
f_idle_at_release           a_idle_at_release           pipeline empty, phase even when reset
                                                        releases
==========================  ==========================  ========================================

``a_swap_between_outputs`` and ``a_odd_ptr_range`` were added to the checker
with the proof, and ``a_stall_holds`` takes the even pointer as well.

Not proved
==========

* The AXI4-Stream rules on s_axis (``dsp_axis_chk`` inside the stream
  control's checker): they are rules of the sender, which the proof leaves
  free, not of the unit. ``a_known`` of ``dsp_commit_check_chk``: X and Z
  exist only in simulation.
* The commit check at the widest set (NT = 127 with 24-bit taps, K = 32): it
  passes at depth 3, but its induction step takes about 160 s, above the
  block's time budget; K = 32 is proved with 8-bit taps (``k32_kind``) and
  24-bit taps at K = 7 (``tight_kind``). The stream control's widest set
  (NT = 127, L = 16) also passes, in about 56 s, and is left out for the same
  reason; the four sets proved cover P = 1, 2, 3 and 6 and both a full and a
  ragged last pass.
* The register file (``hbd_regs``), whose shadow lock the commit-check proof
  assumes, the sample buffer, the lanes and the final adder: they are checked
  by their bound checkers in every simulation. Properties across units (the
  swap never between two fetches of one output at the top, one Qout per
  output, the latency) are those of ``hbd_top_chk``, in simulation only.
