=============================
dovetail-fir: formal proofs
=============================

.. contents::
   :local:
   :depth: 1

SymbiYosys proves the key control properties of three units, without a bound:
the commit check (the shared cell ``dsp_commit_check`` at the core's mapping),
the stream control and the AXI4-Lite register map. The
shared cells the core is built on have their own proofs in ``formal/common/``
("dovetail common cells: specification", section "Formal proofs"): the
two-entry skid buffer (both stream buffers) and the AXI4-Lite slave's channel
logic, at OUTSTANDING = 1 as the core uses it among others. ``make formal``
runs every task of every ``formal/common/*.sby`` and ``formal/fir/*.sby``
into ``build/formal/<file>_<task>/``, writes ``build/formal/summary.txt`` and
fails unless every task ends PASS: a failed, undecided (UNKNOWN), erroring or
timed-out proof, or an unreached cover point, fails the target. The whole
target takes about two and a half minutes on two cores.

Method
======

Each unit has one harness, ``formal/fir/<unit>_formal.sv``, that instantiates
it (``fir_commit_check_formal.sv`` instantiates ``dsp_commit_check`` with
NWORDS = N, WORD_W = BCOEFF, BOUND_LOG2 = BACC - BIN, no weight and no fixed
term, as fir_top does, and keeps the core's six parameters for its tasks),
leaves its inputs free apart from the assumptions below, and rebuilds what
the unit's checker rebuilds (the busy-cycle count, the reference lane
pipeline, the reference shadow registers). Every property is an
immediate assertion in an ``always @(*)`` block, guarded by ``if``; ``$past``
is a registered copy (``f_prev_*``), and a property over two cycles is
checked only when reset was released in both, as the checkers' ``disable
iff`` does. Reset is assumed asserted in the first cycle and is free
afterwards, so resets in the middle of operation are explored too. The
sources are read with ``read_slang``; the harnesses read the few internal
registers that the checkers are bound to or that an induction needs by
hierarchical reference.

Engines: ``abc pdr`` (property-directed reachability, which finds its own
inductive invariant) for the stream control and the register map;
``smtbmc yices`` k-induction for the commit check, whose walk lemmas make it
inductive in one step at every tap count, the default N = 32 included.

==================  ==================================================  ============  ====================
harness             parameter sets (task)                               engine        depth / PDR frames
==================  ==================================================  ============  ====================
fir_commit_check    N=4 BIN=8 BCOEFF=12 BACC=20 (n4_kind)               k-induction   10 (inductive at 1)
fir_commit_check    N=5 BIN=3 BCOEFF=3 BACC=6 BOUT=3 L=2 (n5_kind)      k-induction   11 (inductive at 1)
fir_commit_check    N=8 BIN=8 BCOEFF=12 BACC=20 (n8_kind)               k-induction   4 (inductive at 1)
fir_commit_check    defaults, N=32 BCOEFF=12 BACC=24 (n32_kind)         k-induction   3 (inductive at 1)
fir_commit_check    N=32 BIN=8 BCOEFF=12 BACC=20 (n32_b20_kind)         k-induction   3 (inductive at 1)
fir_stream_ctl      defaults, N=32 L=4, P=8 R=4 (defaults_pdr)          abc pdr       39 frames
fir_stream_ctl      N=33 L=4, P=9 R=1 (n33_l4_pdr)                      abc pdr       35 frames
fir_axil_regs       N=4 (n4_pdr), N=3 (n3_pdr), default widths          abc pdr       5 / 3 frames
fir_axil_regs       defaults, N=32 BCOEFF=12 BACC=24 (n32_pdr)          abc pdr       6 frames
fir_axil_regs       defaults, N=32 BCOEFF=12 BACC=24 (n32_kind)         k-induction   1
==================  ==================================================  ============  ====================

One cover task per harness (``n4_cover``, ``n33_l4_cover``, ``n4_cover``; the
commit check's also at N = 32 as ``n32_b20_cover``, the register map's at the
defaults as ``n32_cover``; smtbmc, bounded) must
reach every ``c_*`` cover point of the harness, so that no proof passes
because its antecedents cannot happen: an accepted swap, a rejection and a
rejection followed by an accepted commit; a stall at the last pass, the ragged
last-pass mask and back-to-back outputs at N = 33, L = 4; a commit start, a
locked write answered SLVERR on the bus, a tap written, a QOUT range error,
STATUS read while busy, and AW held for W and W held for AW (the write holding
registers of the induction lemmas).

The commit-check sets other than the defaults lower BACC so that both
verdicts are reachable (at the default widths every set of eight or fewer taps
is accepted, and of 32 taps only the set of all -2048 is rejected); N = 5 has
an index that wraps below 2^AW, N = 3 leaves most of the COEFF page unmapped.
At N = 32 a rejection followed by an accepted commit takes two walks and one
cycle with the shadow free, 72 cycles after reset, so ``n32_b20_cover`` looks
for its cover points at that step only (``skip 72``): a search through every
earlier step, which has to show each point unreachable there, did not end
within 400 s.

Assumptions
===========

Only what another unit guarantees, and each of those is itself proved or
checked:

* commit check: a commit start only while not busy (the register file's
  ``f_commit_not_busy``, and ``a_commit_not_busy`` of ``fir_axil_regs_chk`` in
  simulation; the cell ignores a start while busy, which
  ``dsp_commit_check_chk`` checks against its busy-cycle count); the shadow
  taps stable on the edge after a cycle with busy or a commit start (the
  register file's ``f_shadow_locked``, and ``a_shadow_locked`` of
  ``dsp_commit_check_chk`` in simulation);
* register map: busy rises only on the cycle after a commit start (the
  commit check's ``f_busy_from_start``). The AXI4-Lite master is free: no
  protocol rule of the master side is assumed; the harness reads the
  register port between the common slave and the map by hierarchical
  reference;
* stream control: none (any traffic, any ``fa_res_valid``, ``outbuf_ready``
  and active Qout).

Neither guarantee used by the other side depends on that side's assumption, so
the two proofs do not lean on each other in a circle.

Properties and their checker assertions
=======================================

Each formal property ``f_x`` is the same condition as the concurrent
assertion in the checker that every Verilator test runs.

Commit check: dsp_commit_check at the core's mapping (``dsp_commit_check_chk``)
-------------------------------------------------------------------------------

=======================  ===================  ===========================================
formal                   checker              property
=======================  ===================  ===========================================
f_start_sets_busy        a_start_sets_busy    a commit start sets busy
f_busy_from_start        a_busy_from_start    busy rises only after a commit start
f_reject_time            a_reject_time        a rejection ends exactly N+2 CHECK cycles
f_swap_not_early         a_swap_not_early     no swap before the N+2 CHECK cycles end
f_swap_pending           a_swap_pending       after them: accepted set, swap == swap_ok
f_swap_when_ok           a_swap_when_ok       swap only while busy and with swap_ok
f_swap_ends_busy         a_swap_ends_busy     idle after the swap
f_verdict                a_verdict            verdict == sum abs(b_i) < 2^(BACC-BIN)
f_rejected_at_end        a_rejected_at_end    REJECTED changes only when busy falls
f_rejected_set           a_rejected_set       a check ending without swap sets REJECTED
f_rejected_clear         a_rejected_clear     a swap clears REJECTED
f_idle_at_release        a_idle_at_release    idle when reset releases
=======================  ===================  ===========================================

=======================  ===================  ===========================================
formal                   checker              property (state level, on ``cc_state``)
=======================  ===================  ===========================================
f_state_legal            a_state_legal        the state is IDLE, CHECK or SWAP_PENDING
f_busy_state             a_busy_state         busy == state != IDLE
f_check_span             a_check_span         CHECK exactly in busy cycles 0..N+1
f_swap_state             a_swap_state         swap == SWAP_PENDING and swap_ok
=======================  ===================  ===========================================

The checker sees the state through its bind, decoded with the cell's own
named states (``cc_in_idle``, ``cc_in_check``, ``cc_in_pending``), and the
walk registers (``cc_idx``, ``cc_select_done``, ``cc_tap_valid``, ``cc_tap``,
``cc_sum``).

The proof is kept inductive by lemmas over the walk and over a reference of
the set under check: prefix sums of abs(b_i) (``f_ref_pre``, element j the sum
over taps 0..j-1) that the harness recomputes from the shadow taps while the
shadow is free and carries over from the last cycle while it is locked.
Carried over, an induction step reuses the sums of the step before instead of
having to show two adder chains over the taps of two cycles equal; the walk
sum is compared with the entry of its busy cycle in one lemma over the index
(one lemma per busy cycle instead leaves yices minutes of search at N = 32).
With these lemmas every commit-check set is inductive in one step, N = 32 in
about 17 s.

==========================  ==========================  ========================================
formal                      checker                     lemma
==========================  ==========================  ========================================
f_ref_base                  a_ref_base                  reference prefix sum 0 is zero (the
                                                        checker: the cell's fixed term, none
                                                        at the core's mapping)
g_ref_step[j].f_ref_step    g_ref_step[j].a_ref_step    reference sum j+1 == sum j + abs(b_j)
                                                        of the current taps, j = 0..N-1
f_ref_exact                 a_ref_exact                 reference sum N == sum abs(b_i) of the
                                                        current taps
f_busy_locked               a_busy_locked               busy: the shadow was locked on the
                                                        last edge (the reference carried over)
f_walk_idx_range            a_walk_idx_range            tap index < N
f_walk_idx                  a_walk_idx                  in busy cycle c of CHECK: index c,
                                                        0 once c >= N
f_walk_done                 a_walk_done                 in CHECK: all selected == c >= N
f_walk_valid                a_walk_valid                in CHECK: tap valid == 1 <= c <= N
f_walk_tap                  a_walk_tap                  in CHECK, tap valid: operand == b_(c-1)
f_walk_sum                  a_walk_sum                  in CHECK: partial sum == reference sum
                                                        of the taps added, min(max(c-1,0),N)
f_walk_rest                 a_walk_rest                 outside CHECK: index, done, tap valid
                                                        and sum at zero
==========================  ==========================  ========================================

fir_stream_ctl (``fir_stream_ctl_chk``)
---------------------------------------

==========================  ==========================  ========================================
formal                      checker                     property
==========================  ==========================  ========================================
f_advance                   a_advance                   advance == !(result held and full)
f_swap_ok                   a_swap_ok                   swap_ok == advance and next pass 0
f_next_pass_range           a_next_pass_range           next pass < P
f_pass_idx_range            a_pass_idx_range            issued pass index < P
f_issue_next                a_issue_next                a started output issues its next pass
f_issue_first               a_issue_first               admission issues pass 0
f_issue_idle                a_issue_idle                no pass without an admitted sample
f_idle_holds                a_idle_holds                pass index, addresses hold when idle
f_stall_holds               a_stall_holds               every stage holds while advance is low
f_in_count_range            a_in_count_range            input buffer 0..2
f_tready                    a_tready                    tready == free entry (after release)
f_tready_not_full           a_tready_not_full           no tready when full
f_admit_needs_sample        a_admit_needs_sample        write only with a waiting sample
f_admit_at_boundary         a_admit_at_boundary         write only with advance at pass 0
f_admit_no_idle             a_admit_no_idle             a waiting sample is admitted at once
f_admit_data                a_admit_data                the oldest sample is written
f_wr_addr                   a_wr_addr                   write address = pointer, +1 mod N
f_wr_addr_range             a_wr_addr_range             write address < N
g_lane[j].f_rd_addr         g_lane[j].a_rd_addr         lane j reads (w - p*L - j) mod N
g_lane[j].f_rd_addr_range   g_lane[j].a_rd_addr_range   read address < N
f_fetch_en                  a_fetch_en                  mask: lanes 0..R-1 in the last pass,
                                                        all lanes otherwise, gated by advance
f_mult_en                   a_mult_en                   the fetched mask, one stage on
f_acc_en                    a_acc_en                    the multiplied mask, one stage on
f_enables_need_advance      a_enables_need_advance      no lane enable without advance
f_acc_first                 a_acc_first                 acc_first marks pass 0
f_sum_valid                 a_sum_valid                 sum_valid after the last pass
f_sum_qout                  a_sum_qout                  token Qout = active Qout at last fetch
f_idle_at_release           a_idle_at_release           pipeline empty when reset releases
==========================  ==========================  ========================================

fir_axil_regs (``fir_axil_regs_chk``)
-------------------------------------

The channel properties (handshakes, one response per request, the response
timing, the readies) are the common slave's, proved in ``formal/common/``.
These are the map's, on the register port of the slave inside the unit:

==========================  ==========================  ========================================
formal                      checker                     property
==========================  ==========================  ========================================
f_wr_err_static             a_wr_err_static             SLVERR for STATUS, unmapped offsets and
                                                        a merged QOUT field above BACC-1
f_wr_err_locked             a_wr_err_locked             SLVERR while BUSY (cc_busy or the
                                                        commit start)
f_wr_ok                     a_wr_ok                     OKAY for every other write
f_shadow_model              a_shadow_model              shadow taps and Qout equal the model
                                                        of the accepted writes (byte merge,
                                                        WSTRB = 0 writes nothing)
f_shadow_by_write           a_shadow_by_write           shadow unchanged after a cycle without
                                                        a write strobe
f_shadow_locked             a_shadow_locked             shadow unchanged after a cycle with
                                                        busy or a commit start
f_commit_start              a_commit_start              commit start exactly on the edge after
                                                        an accepted COMMIT.START write
f_commit_pulse              a_commit_pulse              commit start is one cycle long
f_commit_not_busy           a_commit_not_busy           no commit start while busy
f_commit_with_bvalid        a_commit_with_bvalid        commit start on the edge BVALID rises
f_rd_err                    a_rd_err                    read error exactly for unmapped offsets
f_rd_data                   a_rd_data                   read data: STATUS bits, QOUT, the
                                                        sign-extended tap, 0 otherwise
f_idle_at_release           a_idle_at_release           idle when reset releases
==========================  ==========================  ========================================

At the delivered defaults (N = 32, a 384-bit shadow and its reference copy)
the proof is kept inductive by state invariants over the lock, the commit
start's response and the slave's channel registers, which the harness reads
by hierarchical reference (``regs_locked``, ``regs_wr_ok`` and the slave's
``slv_aw_full``, ``slv_w_full``, ``slv_ar_full``). The shadow needs no lemma
of its own: ``f_shadow_model`` already ties every tap and Qout to the harness
copy that only accepted writes update. With these invariants the whole set is
inductive in one step, so ``n32_kind`` closes at depth 1 (without
``f_wr_strobe_free`` it needs depth 2, for ``f_commit_with_bvalid``), and
``n32_pdr`` proves the same set by PDR. The slave-state rows are those of
OUTSTANDING = 1, the value the unit instantiates.

==========================  ==========================  ========================================
formal                      checker                     property (state level)
==========================  ==========================  ========================================
f_lock_state                a_lock_state                the lock == cc_busy or the commit start
f_lock_no_write             a_lock_no_write             no write accepted while locked
f_start_response            a_start_response            commit start with its BVALID and OKAY,
                                                        no write strobe
f_wr_strobe_free            a_wr_strobe_free            write strobe: no BVALID, no half held
f_b_free                    a_b_free                    no write half held while BVALID
f_hold_one                  a_hold_one                  AW and W never both held
f_awready_free              a_awready_free              AWREADY: no AW held, no write strobe,
                                                        no BVALID
f_wready_free               a_wready_free               WREADY: no W held, no write strobe,
                                                        no BVALID
f_rd_strobe_free            a_rd_strobe_free            read strobe: no RVALID
f_ar_not_held               a_ar_not_held               AR never held: strobed when accepted
f_arready_free              a_arready_free              ARREADY: no read strobe, no RVALID
==========================  ==========================  ========================================

Induction lemmas
================

Facts about internal registers that make a proof inductive. They are proved
with the rest and are not specification properties, so they have no checker
counterpart, except the commit check's and the register map's, which their
checkers assert as well:

* ``dsp_skid_buf_formal.f_second_data`` (with the common cells): with two
  entries the second data register holds the reference's second entry
  (needed by k-induction only);
* ``fir_commit_check_formal``: the walk and reference lemmas listed with the
  commit check's properties (in busy cycle c of CHECK the walk has selected
  taps 0..c-1 and added taps 0..c-2, against prefix sums of abs(b_i) carried
  over while the shadow is locked; outside CHECK it rests at zero), each also
  an ``a_x`` of ``dsp_commit_check_chk``;
* ``fir_axil_regs_formal``: the state invariants listed with the register
  map's properties (the lock, the commit start's response, the slave's
  holding, strobe and response registers), each also an ``a_x`` of
  ``fir_axil_regs_chk``, so that every simulation checks what the proof
  leans on.
