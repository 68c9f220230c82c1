=============================================
dovetail-fir: lattice FIR filter
=============================================

.. contents::
   :local:
   :depth: 1

Overview
========

``lat_top`` is an M-stage FIR lattice with programmable reflection
coefficients k_1 .. k_M. Samples arrive on an AXI4-Stream slave, filtered
samples leave on an AXI4-Stream master, and the coefficients, the commit
control and the status sit behind an AXI4-Lite slave. Stage m computes

.. math::

   f_m(n) = f_{m-1}(n) + k_m \, g_{m-1}(n-1), \qquad
   g_m(n) = k_m \, f_{m-1}(n) + g_{m-1}(n-1)

with f_0(n) = g_0(n) = x(n) and y(n) = f_M(n). E stage engines share the M
stages: engine e owns a contiguous group of S = ceil(M/E) stages and
computes one stage per cycle, so one output leaves every S cycles at full
load (8 at the defaults, 37.5 MS/s at 300 MHz; one a cycle at E = M). One
clock, ``aclk``; one active-low reset, ``aresetn``.

::

   s_axil ==> lat_regs (dsp_axil_slave) --commit start, shadow K[1..M]--> lat_coeff_bank
               STATUS COMMIT K[m]  <-------------- busy --------------------   | wave: K[m] shadow->active
               SAT sticky <-- saturation pulses of every engine and lat_out     | k of each engine's issued stage
                                                                                v
   s_axis ==> dsp_skid_buf --> lat_seq: admit, wavefront schedule, advance --stage, enables--+
              (input buffer)   |                                                             |
                               | x (admitted sample)                                         v
                               +--> lat_engine 0 --f,g--> lat_engine 1 --> ... --> lat_engine EU-1
                                    mul | add, g(n-1)     mul | add, g(n-1)         mul | add, g(n-1)
                                                                                    |  f_M
   m_axis <== dsp_skid_buf (output buffer) <== lat_out (round and saturate to BOUT, equalize) <--+

Parameters
==========

=========  =======  ===============  ===============================================
parameter  default  supported range  meaning
=========  =======  ===============  ===============================================
M          8        1 .. 32          lattice stages
BIN        16       2 .. 24          input sample width, signed, [-1, 1) format
BK         16       2 .. 24          reflection coefficient width, signed, [-1, 1)
GUARD      3        0 .. 8           integer headroom bits of the internal word
BOUT       16       2 .. 32          output sample width, signed, [-1, 1) format
E          1        1 .. M           stage engines
=========  =======  ===============  ===============================================

Derived values (``rtl/lat/lat_params.vh``):

=========  ====================================  ========  =======  =======
name       value                                 defaults  M=5,E=2  M=E=8
=========  ====================================  ========  =======  =======
W          BIN + GUARD, internal word            19        19       19
S          ceil(M/E), stages per engine and      8         3        1
           cycles per output at full load
EU         ceil(M/S), engines built              1         2        8
R          M - (EU-1)*S, stages of the last      8         2        1
           engine (1..S)
JW         stage index width, max(1,             3         2        1
           ceil(log2 S))
SW         s_axis_tdata width, 8*ceil(BIN/8)     16        16       16
MW         m_axis_tdata width, 8*ceil(BOUT/8)    16        16       16
latency    2M + 5 edges, s_axis to m_axis        21        15       21
=========  ====================================  ========  =======  =======

When (E-1)*S >= M, for example M = 5, E = 4 (S = 2), the last E - EU
engines would own no stage; they are not built, which is the same as
holding them. Throughput and latency depend on S and M only.

Every array is in flops: the shadow and the active coefficient banks hold
M x BK bits each and the g(n-1) state M x W bits, at most 32 x 24 = 768 and
32 x 32 = 1,024 bits. The 4,096-bit rule is checked all the same.

Illegal combinations stop elaboration: ``lat_top`` instantiates, inside a
generate branch, a module that does not exist and whose name states the
broken rule. Verilator, slang, Yosys and Icarus all stop with that name.

======================================  ================================================
condition                               missing module that stops elaboration
======================================  ================================================
M < 1 or M > 32                         ``lat_illegal_m_out_of_range``
E < 1                                   ``lat_illegal_e_out_of_range``
E > M                                   ``lat_illegal_e_greater_than_m``
BIN < 2 or BIN > 24                     ``lat_illegal_bin_out_of_range``
BK < 2 or BK > 24                       ``lat_illegal_bk_out_of_range``
GUARD < 0 or GUARD > 8                  ``lat_illegal_guard_out_of_range``
BOUT < 2 or BOUT > 32                   ``lat_illegal_bout_out_of_range``
M*W > 4096 or M*BK > 4096               ``lat_illegal_state_array_over_4096_bits``
======================================  ================================================

Ports
=====

All ports are synchronous to ``aclk``. No output depends combinationally on
an input: every output below comes from a flop.

==================  ====  ======  ==============================================
port                dir   width   notes
==================  ====  ======  ==============================================
aclk                in    1       the only clock
aresetn             in    1       active low, asserted asynchronously
s_axis_tvalid       in    1
s_axis_tready       out   1       from a flop
s_axis_tdata        in    SW      sample in bits BIN-1:0; pad bits ignored
m_axis_tvalid       out   1       from a flop
m_axis_tready       in    1
m_axis_tdata        out   MW      sign-extended from BOUT bits; from flops
s_axil_awvalid      in    1
s_axil_awready      out   1
s_axil_awaddr       in    12      byte address; bits 1:0 ignored
s_axil_awprot       in    3       accepted and ignored
s_axil_wvalid       in    1
s_axil_wready       out   1
s_axil_wdata        in    32
s_axil_wstrb        in    4
s_axil_bvalid       out   1
s_axil_bready       in    1
s_axil_bresp        out   2       OKAY (00) or SLVERR (10)
s_axil_arvalid      in    1
s_axil_arready      out   1
s_axil_araddr       in    12      byte address; bits 1:0 ignored
s_axil_arprot       in    3       accepted and ignored
s_axil_rvalid       out   1
s_axil_rready       in    1
s_axil_rdata        out   32
s_axil_rresp        out   2       OKAY (00) or SLVERR (10)
==================  ====  ======  ==============================================

The streams carry no TLAST, TKEEP or TUSER: every beat is one sample.

Arithmetic
==========

Samples, coefficients and the internal word are two's complement. The
internal word has W = BIN + GUARD bits in the input's alignment: BIN-1
fraction bits and GUARD extra integer bits, so x enters sign-extended by
GUARD bits. A coefficient has BK-1 fraction bits and lies in [-1, 1).

Each stage forms two exact products of W + BK bits, rounds each half up to
the internal alignment, adds, and saturates the sum to W bits:

.. math::

   \mathrm{rnd}(p) = (p + 2^{BK-2}) \gg (BK-1)

   f_m(n) = \mathrm{sat}_W\left(f_{m-1}(n) + \mathrm{rnd}(k_m \, g_{m-1}(n-1))\right)

   g_m(n) = \mathrm{sat}_W\left(\mathrm{rnd}(k_m \, f_{m-1}(n)) + g_{m-1}(n-1)\right)

``>>`` is an arithmetic shift, so a tie goes toward plus infinity. The
rounded product is kept exact: it needs W+1 bits, since k = -1 times
-2^(W-1) is +2^(W-1). The sum of a W-bit word and a rounded product lies in
[-2^W, 2^W - 1] and is exact in W+1 bits; ``sat_W`` clamps it to
[-2^(W-1), 2^(W-1) - 1]. g_(m-1)(-1) = 0: the state is zero after reset.

The engine computes the rounding as a carry-in, never as a separate add:
with p = q * 2^(BK-1) + r, 0 <= r < 2^(BK-1), rnd(p) = q + p[BK-2], where
q = p >>> (BK-1) is the top W+1 bits of the product and p[BK-2] its first
dropped bit. The add stage therefore adds three terms in one carry chain,
f + q + p[BK-2].

g_M is computed like every other g although no stage uses it; its
saturation sets SAT like every other. SAT is the OR of all 2M saturations
of every sample and of the output saturation below.

Output. f_M has GUARD extra integer bits and BIN-1 fraction bits; y has
BOUT-1 fraction bits:

* BOUT >= BIN: y = sat_BOUT(f_M << (BOUT-BIN)); with GUARD = 0 nothing can
  saturate;
* BOUT < BIN: y = sat_BOUT((f_M + 2^(BIN-BOUT-1)) >>> (BIN-BOUT)), the
  rounding add one bit wider than f_M so that it cannot wrap.

Every output saturation sets SAT. With all k = 0 (the reset state) every
stage passes f unchanged and y = x at the output alignment.

Worked numbers at the defaults (BIN = BK = BOUT = 16, GUARD = 3, W = 19):

* x = -32768 (-1.0) enters as the 19-bit word -32768; k = -32768 (-1.0);
  k * x = 2^30, rnd gives 2^15 = 32768 (+1.0); f_1 = x + rnd(k * g_0(n-1))
  with g_0(n-1) = x(n-1);
* with k = -1 on every stage and a full-scale negative step (x = -32768
  from the first sample on, n = 0, 1, ...), f_8(n) without saturation
  would be -C(7, n) (binomial coefficient) times 1.0: -1, -7, -21, -35,
  -35, -21, -7, -1, then 0. From the third to the sixth sample f_8 reaches
  -2^18 (-8.0) and saturates, so f_8 is -32768, -229376, -262144 (four
  samples), -229376, -32768, then 0; y is -32768 for the first eight
  outputs (saturated for the second to the seventh), then 0;
* k = 16384 (0.5) times f = 3 gives 49152, plus 2^14 is 65536, shifted by
  15: 2 (1.5 rounds up); times f = -3 gives -1 (-1.5 rounds up).

Wavefront schedule
==================

Stage m needs f_(m-1)(n), which the same sample has just produced, and
g_(m-1)(n-1) from the previous sample, held in the stage's state register.
A stage issues in one cycle (operand select and the two multiplies) and
adds in the next, so its result is in a register two cycles after issue.
The schedule is built around that recurrence:

* stage m+1 of a sample issues exactly two cycles after its stage m, in
  the same engine or, after the last stage of a group, in the next engine;
  stage m of a sample admitted in cycle t issues in cycle t + 2m - 1;
* an engine alternates between two samples on even and odd cycles, so it
  issues one stage a cycle with no bubble: each engine holds at most two
  samples, one per cycle parity;
* a sample is admitted only if engine 0 is free for its first stage, that
  is unless the sample that engine 0 issued in the previous cycle still has
  a stage to issue there. Admission is otherwise greedy.

Issue rule. In every advancing cycle engine e issues for the sample that it
(or, for its first stage, engine e-1; for engine 0, the admission) issued
two cycles before: the registers ``seq_valid_s1``/``seq_stage_s1`` hold
exactly that issue, so the next issue is

============================================  =================================
condition on the issue two cycles back         next issue of engine e
============================================  =================================
engine e, stage j < S_e - 1                    engine e, stage j + 1 (continue)
engine e-1 (e > 0), its last stage S - 1       engine e, stage 0 (enter)
engine 0: a sample admitted in this cycle      engine 0, stage 0 (enter)
otherwise                                      none: the engine holds
============================================  =================================

S_e is S for every engine but the last, which has R stages. Continue and
enter never coincide: the stage of the continuing sample j and the stage
of the entering one, S-1 in the previous engine, are two issue times of
two samples that were admitted 2(j+1) cycles apart, with 2 <= 2(j+1) <=
2S - 2, and the admission rule makes two samples whose admissions differ by
an even number of cycles lie at least 2S cycles apart (a sample admitted 2i
cycles after another, 1 <= i <= S-1, would find that one at stage i < S in
engine 0 in the cycle before; the rule refuses it). Samples admitted an
odd number of cycles apart use opposite cycle parities and never meet in an
engine. Hence each engine issues at most one stage a cycle and every stage
of every sample issues exactly once, in order, two cycles apart.

Operand readiness
-----------------

In engine e the issue of (sample n, stage m+1) in cycle c reads:

======================  ============================  ====================================
operand                 producer                      ready
======================  ============================  ====================================
f_m(n), g_m(n)          issue of (n, m) in cycle      multiply registers after edge c-1,
                        c - 2, same engine or e-1     result registers after edge c;
                                                      read in cycle c: the result register
                                                      is overwritten only at the end of c
g_m(n-1) (state of      issue of (n-1, m+1), which    state written at the end of that
stage m+1)              wrote it at its issue edge,   issue cycle; n-1 issues stage m+1 at
                        at least one cycle before     or before c - 1
k_(m+1)                 active bank                   stable, see `Commit and swap`_
x(n) (stage 1 only)     admission register            loaded at the admission edge, the end
                                                      of cycle c - 1
======================  ============================  ====================================

The issue-to-result latency is two cycles and the producer of f_m and g_m
sits exactly two issue slots before the consumer, so each result is read in
the one cycle it is valid; no forwarding multiplexer other than the
operand select is needed. The state of stage m+1 is a read-then-write
register: the issue of (n, m+1) reads g_m(n-1) and writes g_m(n), which it
takes from its own operand g_m(n); the next sample reads it at least one
cycle later.

Worked schedule, M = 8, E = 1 (S = 8)
-------------------------------------

Samples x0 .. x3 accepted one every eight cycles, on edges 0, 8, 16, 24.
``xN:kM`` is the issue of stage M for sample N; ``adm`` names the sample
admitted in that cycle (popped from the input buffer at its end); the
last column the output pushed into the output buffer at the end of the
cycle (m_axis_tvalid rises on that edge). x1 finds engine 0 busy with x0's
stage 5 and waits one cycle; x2 is admitted at once::

   cycle  adm          engine 0    push
      0   x0           .
      1                x0:k1
      3                x0:k2
      5                x0:k3
      7                x0:k4
      8   (x1 waits)   .
      9   x1           x0:k5
     10                x1:k1
     11                x0:k6
     12                x1:k2
     13                x0:k7
     14                x1:k3
     15                x0:k8
     16   x2           x1:k4
     17                x2:k1
     18                x1:k5
     19                x2:k2       y0
     20                x1:k6
     21                x2:k3
     22                x1:k7
     23                x2:k4
     24   (x3 waits)   x1:k8
     25   x3           x2:k5
     26                x3:k1
     27                x2:k6       y1
     ...
     35                .           y2
     43                .           y3

Cycle c is the clock period that starts at edge c. Cycles 2, 4 and 6 are
empty because only one sample is in flight.

Worked schedule, M = 5, E = 2 (S = 3, R = 2)
--------------------------------------------

Engine 0 owns stages 1..3, engine 1 (ragged) stages 4..5. Samples accepted
on edges 0, 3, 6, 9, 12. Engine 1 holds in every third cycle, the slot that
a third stage would take::

   cycle  adm  engine 0   engine 1   push
      0   x0   .          .
      1        x0:k1      .
      3   x1   x0:k2      .
      4        x1:k1      .
      5        x0:k3      .
      6   x2   x1:k2      .
      7        x2:k1      x0:k4
      8        x1:k3      .
      9   x3   x2:k2      x0:k5
     10        x3:k1      x1:k4
     11        x2:k3      .
     12   x4   x3:k2      x1:k5
     13        x4:k1      x2:k4      y0
     14        x3:k3      .
     15        x4:k2      x2:k5
     16        .          x3:k4      y1
     17        x4:k3      .
     18        .          x3:k5
     19        .          x4:k4      y2
     21        .          x4:k5
     22        .          .          y3
     25        .          .          y4

M = 1 (and any S = 1): every engine has one stage, the continue case never
arises, a sample is admitted in every cycle that one waits, and engine e
issues stage e+1 of the sample admitted 2e+1 cycles earlier.

Equalization and full load
--------------------------

A sample is admitted in the first advancing cycle that finds it at the
head of the input buffer with engine 0 free, that is with no sample of
engine 0 continuing to its next stage; x1 and x3 above find engine 0 busy
and are admitted one advancing cycle later. A sample waited if an advancing
cycle found it at the head and did not admit it; cycles without advance do
not count. If samples are accepted at least S cycles apart, one cycle of
waiting is the most there is (samples of one cycle parity are admitted at least 2S cycles
apart, and of the two parities one is always free within one cycle).
``lat_out`` evens this out: a sample that was admitted without waiting
passes through one extra register before the output buffer, a sample that
waited skips it. Every output therefore leaves 2M + 5 edges after its
sample was accepted, whatever the arrival pattern, as long as samples
arrive at least S cycles apart and m_axis is ready; and at exactly one
every S cycles, one output leaves every S cycles. The two paths never
collide: a sample that skips the extra register waited, so it was admitted
at least two cycles after the one ahead of it.

At full load with s_axis_tvalid held high, engine 0 admits two samples on
consecutive cycles (opposite parities) and the next pair 2S cycles after
the first: the long-run rate is one output every S cycles, delivered in
pairs. Samples then also wait in the input buffer, and the latency from
s_axis includes that wait, as in any block fed faster than its rate.

Pipeline
========

============  =====================================  =====================================  ==========
stage         work                                   registers and their load condition     suffix
============  =====================================  =====================================  ==========
input         2-entry s_axis buffer (dsp_skid_buf)   entry data: on a push, or when a pop   --
                                                     moves the second entry forward
admit         pop the head into the admission        seq_x_s0: on admission; control        _s0
              register; schedule of every engine     (valid, stage, waited) of the next
                                                     issue: on advance
issue and     operand select (x / own result /       products (top W+1 bits and the round   _s1
multiply      previous engine's result), state and   bit), f and g(n-1) operands: on an
              k read by the registered stage index,  issue; state register of the stage:
              two W x BK products                    on its issue
add           f + q + round bit and g(n-1) + q +     f, g results: on advance with a        _s2
              round bit, saturate both to W          multiply stage behind them; pulse
                                                     eng_sat_s2: on every edge, high one
                                                     cycle per stage whose f or g add
                                                     saturates
output round  f_M to BOUT: shift or round, saturate  out_y_s3: on a final result (the last  _s3
                                                     stage of the last engine); pulse
                                                     out_sat_s3: on every edge, high one
                                                     cycle per output saturation
equalize      one register for a sample that was     out_y_s4: on a sample from _s3 that    _s4
              admitted without waiting               did not wait
output        2-entry m_axis buffer (dsp_skid_buf)   entry data: on a push                  --
============  =====================================  =====================================  ==========

The load conditions are also the low-power contract: with s_axis idle and
the pipeline drained no register of the block changes. Datapath registers
(admission register, products, operands, results, output registers, buffer
entries) have no reset, since a valid bit always qualifies them; every
control register, the state registers (reset to zero, g(-1) = 0) and both
coefficient banks are reset. Clock gating cells are not used.

Latency
-------

Counting rising edges of ``aclk``: when x(n) is accepted on s_axis at edge
a, engine 0 is free and m_axis_tready is high, y(n) is accepted on m_axis
at edge a + 2M + 5:

==========  ==================================================
edge        event
==========  ==================================================
a           x(n) into the input buffer
a+1         admitted: popped into seq_x_s0
a+2m        stage m issued: its products registered (m = 1..M)
a+2m+1      stage m added: f_m, g_m in the result registers
a+2M+2      f_M rounded to BOUT into out_y_s3
a+2M+3      equalizing register out_y_s4
a+2M+4      into the output buffer, m_axis_tvalid rises
a+2M+5      m_axis handshake
==========  ==================================================

The latency does not depend on E. A sample that waits one cycle for
engine 0 skips the equalizing register and is accepted on m_axis on the
same edge a + 2M + 5.

Flow control
============

``advance`` is a function of registered state only::

   advance = !(lat_out has a result to push && output buffer full)

When ``advance`` is high every stage moves on; when it is low every
register of the schedule and of the datapath holds (the control registers
of every engine, the admission register, the products, the results, the
state registers, the output registers and the swap wave of the coefficient
bank); only the saturation pulses ``eng_sat_s2`` and ``out_sat_s3`` load,
and they load low. The schedule counts advancing cycles only, so a freeze
in the middle of a wavefront resumes exactly: the issue that was due issues
when ``advance`` returns, and every operand it needs is still in its
register. The input buffer keeps accepting samples while the engines are
frozen until both its entries are full, then drops ``s_axis_tready``: m_axis
backpressure stalls s_axis and no sample is dropped or duplicated. Outputs
leave strictly in input order.

Register map
============

The register window is 4 KiB (12 address bits). Registers are 32 bits;
address bits 1:0 are ignored, so a register is selected by bits 11:2.

===================  =======  =======  ======  =====================================
offset               name     access   reset   fields
===================  =======  =======  ======  =====================================
0x000                STATUS   R, W1C   0x0     bit 0 BUSY (read-only: commit
                                               pending), bit 1 reads 0 (no check can
                                               reject), bit 2 SAT (sticky,
                                               write 1 to clear)
0x004                COMMIT   W        --      bit 0 START; reads as 0
0x100 + 4(m-1),      K[m]     RW       0x0     bits BK-1:0 shadow k_m, signed,
m = 1..M                                       reads sign-extended to 32 bits
===================  =======  =======  ======  =====================================

* BUSY is set from the edge on which a COMMIT write takes effect (the edge
  on which its BVALID rises) until the edge that replaces the last active
  coefficient; a read whose strobe starts on or after the first of those
  edges and before the second sees it (with the slave idle a read's strobe
  starts on its AR handshake edge). Without stalls BUSY reads 1 for 2M
  cycles.
* SAT: the add (or output rounding) that saturates loads a pulse register
  (``eng_sat_s2``, ``out_sat_s3``) on the edge that ends it, and the
  sticky bit loads on the next edge. A pulse is high for one cycle, once
  per stage add (f, g or both) or output rounding that saturates, stall or
  not. SAT stays set until a STATUS write with byte 0 strobed and bit 2
  set clears it. A pulse in the same cycle as the clearing write wins: SAT
  stays 1.
* Unused bits read as 0 and are ignored on write.
* Timing (``dsp_axil_slave`` with OUTSTANDING = 2): a write takes effect on
  the edge that ends its register-port strobe, where BVALID rises; a read is
  answered from the state in its strobe cycle, and RDATA and RVALID load on
  the edge that ends it. With the slave idle, an AW+W handshake (the later
  of the two) or an AR handshake at edge t strobes in cycle t. One further
  write and one further read may be accepted and wait while the previous
  one awaits its response. A read strobed in the same cycle as a write sees
  the old value.
* K[m] is the shadow bank; it takes effect only through a commit. The
  active bank is not readable.

Error responses
---------------

=========================================================  ========================================
event                                                      response
=========================================================  ========================================
read or write of an unmapped offset (0x008..0x0FF,         SLVERR; nothing changes; read data 0
0x100+4M and above)
write to K[m] or COMMIT while BUSY                         SLVERR; nothing changes
write to STATUS                                            OKAY, at any time; bit 2 clears SAT,
                                                           bits 0, 1 and 31:3 are ignored
partial WSTRB                                              each strobed byte is written, the others
                                                           keep their value; COMMIT starts only
                                                           when byte 0 is strobed with bit 0 set;
                                                           SAT clears only with byte 0 strobed
WSTRB = 0 on an otherwise legal write                      OKAY; nothing changes (the lock still
                                                           answers SLVERR)
COMMIT with bit 0 clear                                    OKAY; nothing changes
read of COMMIT                                             OKAY; data 0
reads while BUSY                                           OKAY; reads never fail for BUSY
=========================================================  ========================================

For a partial K[m] write the new register image is the old sign-extended
32-bit image with the strobed bytes replaced, cut to BK bits: bytes wholly
above bit BK-1 are ignored.

Commit and swap
===============

There is no check to fail: a COMMIT with START set while not BUSY always
swaps the shadow set in. The swap needs no drain at any load. The new set
follows the wavefront stage by stage: each active coefficient k_m is
replaced from the shadow in the one advancing cycle that lies between the
last old sample's issue of stage m and the first new sample's.

::

   reset --> IDLE --COMMIT.START (OKAY)--> start pulse --> WAVE(m = 1)
                ^                                            | advancing cycle 2(m-1):
                |                                            | K[m] active <= K[m] shadow
                +-------- after K[M] ------------------------+ m = m + 1 every two

Swap edge. Let t+1 be the edge at which the COMMIT write takes effect
(BVALID rises). The start pulse is high in cycle t+1 and the wave state in
cycle t+2. The swap edge t_sw is the end of the first advancing cycle from
cycle t+2 on; K[1] is replaced on it, and K[m] on the edge that ends the
advancing cycle 2(m-1) later. BUSY clears on the edge that replaces K[M].

Proof that no sample mixes sets. A sample admitted in advancing cycle a
(popped at its end) issues stage m in the advancing cycle a + 2m - 1 and
reads k_m during it. K[m] changes at the end of cycle t_sw' + 2(m-1),
where t_sw' is the cycle ending at the swap edge. If a >= t_sw' the read
falls after the change (a + 2m - 1 > t_sw' + 2m - 2): every stage uses the
new set. If a <= t_sw' - 1 the read falls in or before the changing cycle
(a + 2m - 1 <= t_sw' + 2m - 2), before its edge: every stage uses the old
set. A stall freezes the wave with the schedule, so the argument holds in
advancing cycles.

Switch point from port events. A sample uses the new set if and only if it
is admitted on or after the swap edge. A scoreboard can bound the index s
of the first sample with the new set:

* let c_w be the number of samples accepted on s_axis up to and including
  the edge at which BVALID of the COMMIT write rises; the swap edge is at
  least two edges later and at most two of those samples (the input
  buffer) can still wait for admission, so s >= c_w - 2;
* let c_r be the number of samples accepted before the edge that starts the
  read strobe of the first STATUS read, with its AR handshake on or after
  that BVALID edge, that returns BUSY = 0: the edge one cycle before its
  RVALID rises, which is the edge of its AR handshake when no other read is
  in flight. The wave ended on or before that edge, so every sample
  accepted on it or later is admitted after the swap edge: s <= c_r.

While m_axis is stalled with a full pipeline ``advance`` stays low, so the
wave waits and BUSY stays set until the stall ends.

Shadow lock. From the edge at which the COMMIT write takes effect until
BUSY clears, a write to K[m] or COMMIT gets SLVERR and changes nothing.
The shadow therefore holds exactly the committed set while the wave copies
it.

Reset
=====

``aresetn`` clears, asynchronously, every control register, the state
registers (g(n-1) = 0), both coefficient banks (all zero) and SAT. Every
sample in flight is discarded and both stream outputs go idle. De-assertion
passes through ``dsp_reset_sync``: the internal reset releases on the second
rising edge after ``aresetn`` rises, and the ready outputs (s_axis_tready,
s_axil_awready, s_axil_wready, s_axil_arready) rise on the third.

Power
=====

Every datapath register loads only with valid data, qualified by the
schedule's valid bits and ``advance``: with s_axis idle and the pipeline
drained no datapath register toggles. In a ragged last engine the cycles
of the missing stages are holds, and engines that would own no stage are
not built. The multiplier operands are registers or the engine's result
registers, which change only on an issue, so an idle engine's multipliers
see stable inputs. The active bank loads only on the wave, one coefficient
at a time.

Units and their interfaces
==========================

Each unit is one module in ``rtl/lat/``. The units that take the block
parameters take all six (M, BIN, BK, GUARD, BOUT, E) and include
``lat_params.vh``; flat vectors hold engine e (or stage m) at bits
``[e*WIDTH +: WIDTH]``. Names are prefixed by the driving unit: ``regs_``,
``bank_``, ``seq_``, ``eng_``, ``out_``, ``inbuf_``, ``outbuf_``.

dsp_reset_sync, dsp_skid_buf, dsp_axil_slave
   The shared cells, used as given: the reset synchroniser, the input and
   the output buffer, and the AXI4-Lite channel logic inside ``lat_regs``.

lat_regs
   The AXI4-Lite ports, ``bank_busy``, the saturation pulses
   ``eng_sat_s2[EU]`` and ``out_sat_s3`` in; ``regs_commit_start``
   (one-cycle pulse from a flop, high in the cycle after the write strobe)
   and ``regs_shadow_k[M*BK]`` out. STATUS.BUSY reads
   ``regs_commit_start | bank_busy``; the lock uses the same condition.

lat_coeff_bank
   ``regs_commit_start``, ``regs_shadow_k``, ``seq_advance``,
   ``seq_stage_s0[EU*JW]`` in; ``bank_busy`` and ``bank_k_s0[EU*BK]``
   (engine e gets k of stage e*S + its issued stage, a multiplexer on the
   registered stage index) out. Inside: the active bank ``bank_k_active``,
   the wave position ``bank_wave_idx`` and phase ``bank_wave_odd``, and
   ``bank_k_load[M]``, the per-stage load enables.

lat_seq
   ``inbuf_valid``, ``inbuf_data[BIN]`` (the input buffer's head),
   ``out_push_valid`` and ``outbuf_ready`` in; ``seq_inbuf_pop`` (the input
   buffer's out_ready), ``seq_advance``, ``seq_x_s0[BIN]``, per engine
   ``seq_valid_s0``, ``seq_stage_s0``, the issue enable ``seq_mul_en_s0``
   and the add enable ``seq_add_en_s1`` (both already ANDed with advance),
   and for ``lat_out`` ``seq_out_en_s2`` (advance and a final result in the
   last engine's result registers) and ``seq_out_waited_s2``. Inside:
   ``seq_valid_s1``, ``seq_stage_s1``, ``seq_waited_s0/_s1`` per engine and
   ``seq_head_waited`` (the head was refused once).

lat_engine #(.., ENG_IDX)
   ``seq_mul_en_s0``, ``seq_stage_s0[JW]``, ``bank_k_s0[BK]``,
   ``up_f``, ``up_g`` (W bits: the previous engine's result registers, or
   for engine 0 the admitted sample sign-extended), ``seq_add_en_s1`` in;
   ``eng_f_s2``, ``eng_g_s2`` (W bits) and ``eng_sat_s2`` out. Registers
   ``eng_state`` (one per stage of the group, in ``g_state[j].g_word``),
   ``eng_fq_s1`` and ``eng_fr_s1`` (k * g(n-1) shifted right by BK-1, W+1
   bits, and its round bit: the term of f), ``eng_gq_s1`` and ``eng_gr_s1``
   (the same for k * f: the term of g), ``eng_f_s1``, ``eng_d_s1`` (the f
   and g(n-1) operands), ``eng_f_s2``, ``eng_g_s2``.

lat_out
   ``seq_advance``, ``seq_out_en_s2``, ``seq_out_waited_s2``, the last
   engine's ``eng_f_s2`` in; ``out_push_valid``, ``out_push_data[MW]``
   (sign-extended) and ``out_sat_s3`` out. Registers ``out_y_s3``,
   ``out_valid_s3``, ``out_waited_s3``, ``out_y_s4``, ``out_valid_s4``.

Observation points
------------------

Beyond the ports, a testbench may read ``u_seq.seq_advance``,
``u_seq.seq_inbuf_pop`` (an admission), ``u_seq.seq_valid_s0`` and
``u_seq.seq_stage_s0`` (flat, per engine), ``u_coeff_bank.bank_busy`` and
``u_coeff_bank.bank_k_load``. A stall mid-wavefront is a cycle with
``seq_advance`` low and any ``seq_valid_s0`` bit high.

Assertions
==========

The checkers in ``rtl/lat/checkers/`` are SystemVerilog modules bound to the
units; they are never in the synthesis file list and run, with
``--assert``, in every Verilator test. The table names the
main properties of each checker; the properties proved without a bound, each
also a concurrent assertion of its unit's checker, are listed in
"dovetail-fir: lattice FIR, formal proofs". The shared cells bring their own.

=====================  ============================================================
checker (bound to)     properties
=====================  ============================================================
dsp_axis_chk           VALID held until the handshake; DATA stable while VALID and
(both stream ports)    not READY; no unknowns out of reset
dsp_axil_chk           the AXI4-Lite channel rules; at most two writes (AW and W
(lat_regs)             counted apart) and two reads accepted and not yet answered
                       (OUTSTANDING = 2); legal responses
lat_regs_chk           shadow K changes only by an accepted write and never while
                       BUSY; commit start only when not BUSY; SAT falls only by a
                       STATUS write with bit 2 and rises only with a pulse
lat_coeff_bank_chk     active K[m] changes only with its load enable; loads only
                       with advance, one stage at a time, in order 1..M, two
                       advancing cycles apart; busy clears only with K[M]
lat_seq_chk            stage index in range; continue and enter never together;
                       every issue of stage j > 0 follows the issue of stage j-1
                       two advancing cycles earlier, of stage 0 in engine e > 0
                       the last stage of engine e-1; admission only with engine 0
                       free; control holds without advance; admissions and final
                       results balance
lat_engine_chk         products, operands and results hold without their enable
                       and equal the reference arithmetic when they load; every
                       state read equals the g written by the last issue of that
                       stage; the saturation pulse follows the reference
lat_out_chk            output rounding and saturation; registers hold without
                       advance; never two results for one push
lat_top_chk            outputs never outnumber inputs; in-flight bounds; the idle
                       latency 2M + 5; m_axis_tdata sign-extended; every stage of a
                       sample reads k from the set that was active when the sample
                       was admitted (set epochs counted per stage); no shadow write
                       accepted while BUSY; ports idle in reset, readies on the
                       third edge after aresetn rises
=====================  ============================================================

Verification
============

The tests, the parameter sets and the cover points are in ``testplan.rst``.
