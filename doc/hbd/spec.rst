=============================================
dovetail-fir: polyphase half-band decimator
=============================================

.. contents::
   :local:
   :depth: 1

Overview
========

``hbd_top`` decimates a sample stream by two with a half-band FIR filter.
Samples arrive on an AXI4-Stream slave at the input rate, filtered samples
leave on an AXI4-Stream master at half that rate, and the unique taps, the
output shift and the commit control sit behind an AXI4-Lite slave. The filter
is equation 2 of "Behavioral IP Specification and Integration Framework for
High-Level Design Reuse", section 4.1, with NT = 4K - 1 taps, evaluated at
every second input sample:

.. math::

   y(m) = y_{full}(2m), \qquad y_{full}(n) = \sum_{i=0}^{NT-1} h_i \, x(n-i)

A half-band filter has every other tap zero except the centre one, which is
exactly one half, and its taps are symmetric. The block stores only the K
unique taps, splits the input into its even and odd phases, pre-adds the two
even samples that share a tap, and applies the centre tap as a shift of the
delayed odd sample. L multiply-accumulate lanes serve the K unique taps in
P = ceil(K/L) passes per output. The sum is kept in a BACC-bit accumulator
that never wraps, then rounded and saturated to BOUT bits. One clock,
``aclk``; one active-low reset, ``aresetn``.

::

   s_axil ==> hbd_regs --commit start, shadow taps, shadow Qout--> dsp_commit_check
              STATUS COMMIT <------------ busy, rejected ------------   | swap
              QOUT COEFF[K] <-- SAT event --------------------+         v
                                                              |   dsp_coeff_bank
   s_axis ==> hbd_stream_ctl --pass index---------------------|---> (active taps,
              input buffer,  <-- Qout of the active set ------|---   active Qout)
              phase,         --swap_ok (output boundary)--> dsp_commit_check
              pass sequencer,                                 |         | L taps
              pointers,      --even/odd write, 2L read        |         v
              read addresses,  addresses--> hbd_sample_buf ==2L samples==> hbd_lane x L
              advance                       even buffer (2K)  |          pre-add, multiply,
                  |                         odd line (K)      |          accumulate
                  |                               | centre    |               | L sums
                  +--lane and centre enables,     v sample    |               v
                     token -----------------> hbd_final_add: centre delay; dsp_final_add
                                              (tree over L+1 addends, round, saturate)
                                                          |
   m_axis <== dsp_skid_buf (output buffer) <==============+

Parameters
==========

=========  =======  =====================  ==========================================
parameter  default  supported range        meaning
=========  =======  =====================  ==========================================
NT         23       7 .. 127, NT = 4K - 1  taps of the full half-band filter
BIN        16       2 .. 24                input sample width, signed, [-1, 1) format
BCOEFF     18       2 .. 24                tap width, signed, [-1, 1) format
BACC       40       BIN+BCOEFF+1 .. 56     accumulator width, signed
BOUT       16       2 .. 32, <= BACC       output sample width, signed
L          3        1 .. min(16, K)        MAC lanes
=========  =======  =====================  ==========================================

NT mod 4 = 3 is what makes the filter a half-band one with a centre tap: the
centre index c = (NT-1)/2 = 2K-1 is odd, so the taps at odd indices other
than c are the zeros and the 2K even-indexed taps form K symmetric pairs.
L at most 16 keeps the adder tree over the L+1 addends within three stages.
BACC at most 56 keeps two accumulator-wide adds inside one 3.33 ns stage.
BACC at least BIN+BCOEFF+1 holds one full product of a pre-added pair.

Derived values (``rtl/hbd/hbd_params.vh``, prefix ``HBD_``; the parameter
derivation rules of "Behavioral IP Specification and Integration Framework
for High-Level Design Reuse", section 3.7):

============  ==================================  ========  ========  ============
name          value                               defaults  NT = 19,  NT = 127,
                                                            L = 2     L = 16 (1)
============  ==================================  ========  ========  ============
K             (NT+1)/4, unique taps               6         5         32
P             ceil(K/L), passes per output        2         3         2
R             K - (P-1)*L, lanes busy in the      3         1         16
              last pass (1..L)
interval      max(2, P), cycles per output at     2         3         2
              full load
EW            ceil(log2 2K), even-buffer          4         4         6
              address width
OW            ceil(log2 K), odd-line address      3         3         5
              width
PW            pass-index width, ceil(log2 P),     1         2         1
              1 when P = 1
QW            ceil(log2 BACC), QOUT field width   6         6         6
SW            8*ceil(BIN/8), s_axis_tdata width   16        16        24
MW            8*ceil(BOUT/8), m_axis_tdata width  16        16        32
XW            BIN+1, pre-added pair width         17        17        25
PROD_W        BIN+1+BCOEFF, product width         35        35        49
T             adder-tree stages over L+1          1         1         3
              addends: 1 for L <= 3, 2 for
              L <= 15, 3 for L = 16
LAT_K         6 + T                               7         7         9
latency       P + LAT_K cycles                    9         10        11
Qout reset    max(0, BIN+BCOEFF-1-BOUT)           17        17        15
bound         2^(BACC-BIN): accept iff S below    2^24      2^24      2^32
============  ==================================  ========  ========  ============

(1) The widest set: NT = 127, L = 16, BIN = 24, BCOEFF = 24, BACC = 56,
BOUT = 32.

State arrays, all flops: the even buffer (2K x BIN), the odd line (K x BIN),
the shadow and the active tap bank (K x BCOEFF each). Over the supported
range they hold at most 64 x 24 = 1,536, 32 x 24 = 768 and 768 bits, far
under the 4,096-bit limit per array, so no parameter set is illegal for its
array sizes and there is no array rule. At the defaults they are 192, 96 and
108 bits.

Illegal combinations stop elaboration. Verilog-2005 has no elaboration-time
error task, so ``hbd_top`` instantiates, inside a generate branch, a module
that does not exist and whose name states the broken rule. Verilator, slang,
Yosys and Icarus all stop with that name in the message.

=====================================  ====================================================
condition                              missing module that stops elaboration
=====================================  ====================================================
NT < 7 or NT > 127                     ``hbd_illegal_nt_out_of_range``
NT mod 4 != 3                          ``hbd_illegal_nt_not_4k_minus_1``
BIN < 2 or BIN > 24                    ``hbd_illegal_bin_out_of_range``
BCOEFF < 2 or BCOEFF > 24              ``hbd_illegal_bcoeff_out_of_range``
BACC < BIN + BCOEFF + 1                ``hbd_illegal_bacc_below_bin_plus_bcoeff_plus_1``
BACC > 56                              ``hbd_illegal_bacc_out_of_range``
BOUT < 2 or BOUT > 32                  ``hbd_illegal_bout_out_of_range``
BOUT > BACC                            ``hbd_illegal_bout_greater_than_bacc``
L < 1 or L > 16                        ``hbd_illegal_l_out_of_range``
L > K                                  ``hbd_illegal_l_greater_than_k``
=====================================  ====================================================

A set may break several rules at once (NT = 3 with L = 3 breaks the NT range
and L > K); each broken rule is named. The shared cells check their own
parameters too, so some illegal sets also name a cell's rule beside the
block's: L > K also stops with ``dsp_illegal_l_out_of_range`` from
``dsp_coeff_bank``, BOUT > BACC also with ``dsp_illegal_bout_out_of_range``
from ``dsp_final_add``.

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

The streams carry no TLAST, TKEEP or TUSER: every input beat is one sample
at the input rate, every output beat one sample at half that rate. The
phase is counted from reset: the first sample after reset is x(0), an even
sample.

Arithmetic
==========

The half-band identity
----------------------

Input x(n), n = 0, 1, 2, ... counted from reset, with x(n) = 0 for n < 0.
The full filter has taps h_0 .. h_(NT-1), NT = 4K-1, with

* the centre tap h_c = 1/2 exactly, c = 2K-1;
* h_i = 0 for every other odd i;
* the even taps symmetric: h_i = h_(NT-1-i).

The K unique taps are COEFF[k] = h_(2k), k = 0..K-1: k = 0 is the outermost
tap, k = K-1 the tap next to the centre. Split the input into its phases,
the even phase e(m) = x(2m) and the odd phase o(m) = x(2m+1). In
y(m) = y_full(2m) the even taps h_(2k) meet x(2m-2k) = e(m-k), the pair
partner h_(4K-2-2k) = h_(2k) meets e(m-2K+1+k), and the centre meets
x(2m-2K+1) = o(m-K). So, with C_k the BCOEFF-bit signed integer of COEFF[k]
and x in BIN-bit signed integers:

.. math::

   acc(m) = \sum_{k=0}^{K-1} C_k \left( e(m-k) + e(m-2K+1+k) \right)
            + o(m-K) \cdot 2^{BCOEFF-2}

in exact integers. The centre term is the odd sample delayed by K odd
samples, scaled by the centre tap: 1/2 is 2^(BCOEFF-2) in the tap format,
which no multiplier needs. After reset e(0) is the only non-zero sample of
output 0, so y(0) = C_0 x(0) rounded.

Pre-add and products
--------------------

Each lane adds the two even samples that share its tap before the multiply:
the pre-added pair is BIN+1 bits (XW) and cannot wrap, since
abs(e + e') <= 2^BIN. The product with C_k is BIN+1+BCOEFF bits (PROD_W), sign
extended to BACC bits and accumulated. The centre sample is sign-extended to
BACC bits and shifted left by BCOEFF-2 (wiring only); it is the (L+1)-th
addend of the final adder tree.

Round and saturate
------------------

.. math::

   y(m) = \mathrm{sat}_{BOUT}\left( (acc(m) + 2^{Qout-1}) \gg Qout \right)
   \quad (Qout > 0), \qquad \mathrm{sat}_{BOUT}(acc(m)) \quad (Qout = 0)

``>>`` is an arithmetic shift, so the rounding is half up: a tie goes toward
plus infinity (-2.5 becomes -2, 2.5 becomes 3). The rounding add is BACC+1
bits wide and cannot wrap. ``sat`` clamps to [-2^(BOUT-1), 2^(BOUT-1)-1]; every
clamped output sets the sticky STATUS.SAT.

The commit check (below) guarantees that the exact sum fits in BACC signed
bits, and since every partial sum in the lanes and the adder tree is a sum
over a subset of the same taps, no intermediate value can wrap either.

Worked numbers at the defaults (BIN = 16, BCOEFF = 18, BACC = 40, BOUT = 16):

* a sample is Q0.15, a tap Q0.17 (the centre tap 1/2 is 2^16 = 65536), a
  pre-added pair Q1.15 in 17 bits, a product Q2.32 in 35 bits, the
  accumulator Q7.32;
* the output is Q0.15, so Qout = 32 - 15 = 17 aligns the [-1, 1) formats:
  this is the reset value of QOUT;
* a filter with DC gain 1 has 2 * sum C_k + 2^16 = 2^17; a constant input
  -32768 (-1.0) then settles to acc = -2^32 and y = -32768 exactly;
* C_0 = -131072 (-1.0) against x(0) = -32768 (-1.0) gives y(0): acc = 2^32
  (+1.0) rounds to 32768 and saturates to 32767, and SAT is set;
* the centre alone (all C_k = 0): o(m-6) = 1001 gives acc = 1001 * 2^16 and
  y(m) = 501 (500.5 rounded up);
* acc = 3 * 2^16 is 1.5 LSB and rounds to 2; acc = -3 * 2^16 is -1.5 LSB and
  rounds to -1.

Register map
============

The register window is 4 KiB (12 address bits). Registers are 32 bits;
address bits 1:0 are ignored, so a register is selected by bits 11:2.

===========  ============  ========  ===========  =================================
offset       name          access    reset        fields
===========  ============  ========  ===========  =================================
0x000        STATUS        R, W1C    0x0          bit 0 BUSY (RO), bit 1 REJECTED
                                                  (RO), bit 2 SAT (sticky, write 1
                                                  to clear)
0x004        COMMIT        W         --           bit 0 START; reads as 0
0x008        QOUT          RW        Qout reset   bits QW-1:0 shadow Qout,
                                                  0 .. BACC-1
0x400 + 4k,  COEFF[k]      RW        0x0          bits BCOEFF-1:0 shadow unique tap
k = 0..K-1                                        C_k, reads sign-extended to 32
                                                  bits
===========  ============  ========  ===========  =================================

At the defaults COEFF[0..5] lie at 0x400 .. 0x414; at NT = 127 COEFF[0..31]
at 0x400 .. 0x47C. The centre tap is fixed and has no register.

* BUSY reads ``cc_busy | regs_commit_start``: it is set from the write that
  starts a commit until the swap or the rejection; a read of STATUS strobed
  in the cycle after that write executes already sees BUSY = 1.
* REJECTED holds the verdict of the last completed check: set when a set is
  rejected, cleared when an accepted set swaps in. It keeps its value while
  a new check runs.
* SAT is set by an output that saturated, on the edge at which that result
  moves into the output buffer, and by nothing else; a STATUS write with
  byte 0 strobed and bit 2 set clears it. A saturation on the same edge as
  the clearing write wins: SAT stays 1. Bits 0 and 1 ignore writes. STATUS
  writes are answered OKAY, also while BUSY.
* Unused bits read as 0 and are ignored on write.
* Timing (``dsp_axil_slave`` with OUTSTANDING = 2): a write executes on the
  edge that ends its register-port strobe, and BVALID rises on that edge;
  with the slave idle that is the edge after the AW and W handshakes (the
  later of the two). A read is answered from the register state in the cycle
  after its AR handshake (idle slave), and RDATA and RVALID load on the next
  edge. One further write and one further read may be accepted and wait
  while the previous one awaits its response.
* The commit walk takes K+2 cycles in CHECK: a rejected set keeps BUSY for
  K+3 cycles after the COMMIT write executes, an accepted one at least one
  cycle more until its swap.
* COEFF and QOUT are the shadow bank. They take effect only with the next
  accepted commit. The active bank is not readable.

Error responses
---------------

=====================================================  =========================================
event                                                  response
=====================================================  =========================================
read or write of an unmapped offset (0x00C..0x3FF,     SLVERR; nothing changes; read data 0
0x400+4K and above)
write to COEFF, QOUT or COMMIT while BUSY              SLVERR; nothing changes
QOUT written with a field value above BACC-1           SLVERR; QOUT unchanged
commit of a set over the bound                         OKAY; the check rejects it; REJECTED = 1
write to STATUS                                        OKAY, also while BUSY; only SAT (bit 2,
                                                       byte 0 strobed) reacts
partial WSTRB                                          each strobed byte is written, the others
                                                       keep their value; COMMIT starts only
                                                       when byte 0 is strobed with bit 0 set;
                                                       SAT clears only with byte 0 strobed
WSTRB = 0 on an otherwise legal write                  OKAY; nothing changes (the error rows
                                                       above take precedence)
AW before W, W before AW, or both in one cycle         all accepted; at most two writes in
                                                       flight, answered in order; BVALID held
                                                       until BREADY
AR                                                     at most two reads in flight; RVALID held
                                                       until RREADY; reads never fail for BUSY
=====================================================  =========================================

For a partial write the new register image is the old image (sign-extended
tap, QOUT field) with the strobed bytes replaced; the range check of QOUT
applies to the merged field. COMMIT reads as 0 with OKAY.

Folded schedule
===============

Output m takes P issued passes p = 0..P-1. In pass p lane j serves unique
tap k = p*L + j: it pre-adds e(m-k) + e(m-2K+1+k), multiplies by C_k and
accumulates. Lanes with k >= K are disabled: in the last pass only lanes
0..R-1 work, and lanes R..L-1 hold their operand registers and
accumulators. Every lane has at least one tap, since L <= K, so after the
last pass all L lane sums are valid. The centre sample o(m-K) is fetched
with pass 0 and travels beside the lanes to the adder tree.

Defaults, NT = 23: K = 6, L = 3 (P = 2, R = 3)::

   pass     0                        1
   lane 0   C0: e(m)   + e(m-11)     C3: e(m-3) + e(m-8)
   lane 1   C1: e(m-1) + e(m-10)     C4: e(m-4) + e(m-7)
   lane 2   C2: e(m-2) + e(m-9)      C5: e(m-5) + e(m-6)
   centre   o(m-6) * 2^16

Ragged, NT = 19: K = 5, L = 2 (P = 3, R = 1)::

   pass     0                        1                        2
   lane 0   C0: e(m)   + e(m-9)      C2: e(m-2) + e(m-7)      C4: e(m-4) + e(m-5)
   lane 1   C1: e(m-1) + e(m-8)      C3: e(m-3) + e(m-6)      hold
   centre   o(m-5) * 2^16

Even-buffer addressing
----------------------

The even buffer holds exactly 2K samples, e(m-2K+1) .. e(m): the oldest and
newest samples any output needs. The write pointer we starts at 0 after
reset and steps by one modulo 2K on every even admission; e(m) is written
at slot we_m. Port a of lane j in pass p reads slot (we_m - k) mod 2K, the
newer sample of the pair; port b reads slot (we_m + 1 + k) mod 2K, the older
one, since e(m-2K+1+k) lies 2K-1-k slots behind e(m).

The sequencer keeps one address register per port (2L of them). Pass 0
loads a = (we_m - j) mod 2K and b = (we_m + 1 + j) mod 2K, where we_m is the
slot written on the same edge; each later pass steps a down by L and b up by
L modulo 2K (subtract and add 2K on a borrow; add and subtract 2K on a
carry past 2K-1). Since L <= K < 2K one correction always suffices. The
modular arithmetic ends in these registers in the issue stage; the read
multiplexers of the fetch stage take them directly.

Defaults with we_m = 0 (slots 0..11): over the two passes port a visits
slots 0, 11, 10, 9, 8, 7 and port b slots 1 .. 6, every slot exactly once::

   pass     0                1
   lane 0   a 0   b 1        a 9   b 4
   lane 1   a 11  b 2        a 8   b 5
   lane 2   a 10  b 3        a 7   b 6

Overwrite. e(m+1) is written into slot we_m + 1, which holds e(m-2K+1),
the oldest sample of output m and no sample of output m+1. Output m reads
that slot only once: port b of lane 0 (k = 0) in pass 0, on the fetch edge
of pass 0. That edge is the first advance edge after pass 0 issued; the
next even sample cannot be admitted before the odd sample o(m) has been,
and o(m) is admitted at the earliest on that same fetch edge. So e(m+1) is
written at least one advance edge after the old sample was read. Every
other slot is read by output m on or before the edge that writes e(m+1)
(the fetch of the last pass can coincide with it), and a fetch reads the
value before the edge.

Odd-line addressing
-------------------

The odd line holds K samples. Its pointer wo starts at 0 after reset and
steps by one modulo K on every odd admission; o(m) is written at slot
wo_m = m mod K. ``ctl_odd_ptr`` is both the write address and the centre
read address.

The centre sample of output m is the slot wo points at when pass 0 of
output m is fetched. The odd samples o(0) .. o(m-1) precede e(m) in the
stream, so they are all admitted before it; o(m) follows e(m) and is
admitted at the earliest on the fetch edge of pass 0 (the first advance
edge after e(m)'s admission). On that edge wo = m mod K, and that slot holds
o(m-K), the oldest odd sample, or zero from reset while m < K. When o(m) is
written into the same slot on the same edge, the fetch still reads the
value before the edge. The centre registers then carry the sample through
the multiply and accumulate stages of pass 0, so later odd admissions
during the remaining passes cannot disturb it.

Phase handling
--------------

The register ``ctl_phase`` is 0 after reset and toggles on every admission
and on nothing else: 0 means the next sample to admit is even, 1 odd. The
phase therefore survives every stall and every gap in s_axis, however long,
and it is independent of where the sequencer is:

* an even sample is admitted on an edge with ``advance`` high, the input
  buffer holding a sample, phase 0 and the sequencer between outputs (the
  next pass is 0): it is written to the even buffer and pass 0 of its output
  issues on that edge;
* an odd sample is admitted on any edge with ``advance`` high, the input
  buffer holding a sample and phase 1, also in the middle of an output's
  passes: it is written to the odd line and issues no pass.

So if an odd number of samples has arrived before a gap or a stall, the
phase is 1 and the next sample, whenever it comes, goes to the odd line. A
reset is the only event that returns the phase to 0 with a sample pending
(and the sample is discarded with the rest).

Throughput
----------

At full load (the input buffer never empty, m_axis ready) the sequence is:
even at edge t (pass 0), odd at t+1 (alongside pass 1 when P >= 2), the
next even at t + max(2, P). One output every max(2, P) cycles, two input
samples per output:

Defaults (P = 2): one input sample per cycle, 300 MS/s in and 150 MS/s out
at 300 MHz::

   edge        t      t+1    t+2     t+3    t+4
   admitted    e(m)   o(m)   e(m+1)  o(m+1) e(m+2)
   phase       1      0      1       0      1         (after the edge)
   pass_s1     0      1      0       1      0

NT = 19, L = 2 (P = 3): two samples every three cycles; the even sample waits
in the input buffer while pass 2 issues::

   edge        t      t+1    t+2     t+3    t+4
   admitted    e(m)   o(m)   --      e(m+1) o(m+1)
   pass_s1     0      1      2       0      1

P = 1 (for example NT = 23, L = 6): the issue stage is idle on the odd
edges, one output every two cycles::

   edge        t      t+1    t+2     t+3
   admitted    e(m)   o(m)   e(m+1)  o(m+1)
   pass_s1     0      --     0       --

Since one output needs two input samples, P = 2 already reaches one input
sample per cycle: L above ceil(K/2) buys no throughput.

Stall in the middle of an output
--------------------------------

When ``advance`` is low every stage from issue to round holds, the pass
counter, the read addresses, the phase and both pointers included; nothing
is admitted. The pass that was about to issue issues when ``advance``
returns, and the operands already fetched stay in their registers, so a
stall loses and repeats nothing::

   aclk       _|~|_|~|_|~|_|~|_|~|_|~|_|~|_
   advance    ~~~~~~~~~|_______|~~~~~~~~~~~
   pass_s1     | 0 | 1 | 1 | 1 | 0 | 1 |
   phase       | 1 | 0 | 0 | 0 | 1 | 0 |

A stall begins only on an edge at which a result reaches the round stage
while the output buffer is full, and a result reaches the round stage 4+T
edges after the last pass of its output issued. The issue stage then holds
at most pass 3+T of a later output, so a stall freezes the issue stage only
at pass indices 0..min(P-1, 3+T). At the defaults, and whenever
P <= 4+T, every pass can be frozen, the ragged one included; at NT = 127
with L = 4 (P = 8, T = 2) only passes 0..5 can. A stall can land with
the phase at 0 or 1.

Pipeline
========

============  ===================================  ========================================  ========
stage         work                                 registers and their load condition        suffix
============  ===================================  ========================================  ========
input         2-entry s_axis buffer                entry data: on a push, or when a pop      --
                                                   moves the second entry forward
issue         admission (even: even buffer write,  phase: on admission; even pointer: on     _s0,
              pass 0; odd: odd-line write), pass   even admission; odd pointer: on odd       _s1
              counter, lane mask, 2L read          admission; valid: on advance; pass
              addresses                            counter, pass index, first/last, read
                                                   addresses: on an issued pass
fetch         2L even samples, L pre-adds, L       pre-added pair, tap: advance and lane     _s2
              taps; the centre sample              enabled in an issued pass; centre:
                                                   advance and pass 0
multiply      L products; centre delay             products: advance and lane enabled;       _s3
                                                   centre: advance and pass 0
accumulate    first pass loads, later add;         accumulators: advance and lane enabled;   _s4
              disabled lanes hold; centre delay    centre: advance and pass 0
tree          adder tree over L sums and the       tree registers: advance and sum valid     _t1 ..
              centre term, at most two BACC-wide                                             _tT
              adds per stage
round         round and saturate, SAT flag         result, SAT flag: advance and tree valid  _rnd
output        2-entry m_axis buffer                entry data: on a push, or when a pop      --
                                                   moves the second entry forward
============  ===================================  ========================================  ========

The issue stage holds the sequencer state (``ctl_next_pass_s0``, the pass
to issue next, 0 between outputs) and the issued pass (``_s1``). The even
buffer and the odd line load only on admission, the centre registers only
on pass 0, the banks only on a swap or an AXI write. The load conditions are
also the low-power contract: with s_axis idle and the pipeline drained no
register of the block changes. Datapath registers (operands, products,
accumulators, centre registers, tree, result, buffer entries) have no
reset, since a valid bit always qualifies them; every control register, the
even buffer, the odd line and both tap banks are reset. Clock gating cells
are not used; the load enables are written so that a flow can turn them
into gates.

Each stage holds at most one multiply (the lane product) or two BACC-wide
adds (each tree stage adds (a+b)+(c+d)); the fetch stage holds a read
multiplexer on registered addresses followed by one BIN+1-bit add, the
round stage the decode of the half-LSB constant from Qout, one BACC+1-bit
add, the arithmetic right shift by Qout (a ceil(log2 BACC)-level barrel
shifter) and the saturation compare. The round stage is the longest of the
final adder; the lane accumulator and the round stage are the worst paths
of the floorplan timing runs.

Advance
-------

``advance`` is a function of registered state only::

   advance = !(fa_res_valid && !outbuf_ready)

When ``advance`` is high the round stage's result (if any) moves into the
output buffer and every stage moves on; when it is low every stage holds.
The input buffer keeps accepting samples while the engine is frozen until
both its entries are full, then drops ``s_axis_tready``: m_axis
backpressure stalls s_axis and no sample is dropped or duplicated. Outputs
leave strictly in input order. An output whose pass 0 has issued always
completes.

Each output carries a token through the stages: its valid bit and the Qout
of the active set that supplied its taps. The Qout is taken from the active
bank when the output's last pass is fetched; since a swap falls only between
outputs, that is the set every pass of the output fetched, and the round
stage never mixes two sets.

Latency
-------

Counting rising edges of ``aclk``: when the even sample x(2m) is accepted on
s_axis at edge a, the engine is idle (between outputs, nothing waiting in
the input buffer, phase 0) and m_axis_tready is high, y(m) is accepted on
m_axis at edge a + P + LAT_K, LAT_K = 6 + T:

==========  ==================================================
edge        event
==========  ==================================================
a           x(2m) into the input buffer
a+1         admitted: e(m) written, pass 0 issues
a+P         pass P-1 issues
a+P+1       fetch of the last pass
a+P+2       multiply
a+P+3       accumulate: lane sums and centre complete
a+P+3+T     adder tree
a+P+4+T     round and saturate
a+P+5+T     into the output buffer, m_axis_tvalid rises
a+P+6+T     m_axis handshake
==========  ==================================================

At the defaults that is a + 9 (30 ns at 300 MHz); at NT = 19, L = 2 it is
a + 10; at the widest set a + 11. The latency is the same for every output
as long as even samples arrive no faster than one every max(2, P) cycles
and m_axis is ready; at full rate an even sample may also wait in the input
buffer for the previous output's passes. It is counted from the even
sample, the newest one the output uses.

Commit check and swap
=====================

::

          reset
            |
            v
   +------> IDLE ----- COMMIT.START written (OKAY) -----> CHECK
   |         ^                                              |  walk C_0..C_(K-1),
   |         |                                              |  one tap a cycle,
   |         +---- S >= bound: REJECTED = 1 ----------------+  S = 2^(BCOEFF-2) + 2 sum |C_k|
   |                                                        |
   |                                                        | S < bound
   |                                                        v
   +---- swap at an output boundary: REJECTED = 0 ---- SWAP_PENDING

The check is the dynamic-range rule of "Behavioral IP Specification and
Integration Framework for High-Level Design Reuse", section 4.3, on the full
tap set: every unique tap counts twice and the centre tap once,

.. math::

   S = \sum_{i=0}^{NT-1} |h_i| = 2^{BCOEFF-2} + 2 \sum_{k=0}^{K-1} |C_k|

in tap LSBs. The set is accepted if and only if 2^(BIN-1) * S <=
2^(BACC-1) - 1, which for integers is

.. math::

   S < 2^{BACC-BIN}

abs(-2^(BCOEFF-1)) is 2^(BCOEFF-1); the walk keeps S in an unsigned register
of BCOEFF + 1 + ceil(log2 K) + 1 bits that cannot wrap, and no multiplier is
needed. The shared cell ``dsp_commit_check`` does the walk with NWORDS = K,
WORD_W = BCOEFF, WEIGHT_LOG2 = 1, FIXED_EN = 1, FIXED_LOG2 = BCOEFF-2 and
BOUND_LOG2 = BACC-BIN. A rejected set leaves the active bank and Qout alone.

The largest S any set can reach is 2^(BCOEFF-2) + 2K * 2^(BCOEFF-1). At the
defaults that is 1,638,400, below the bound 2^24: every set is accepted. The
bound bites when BACC-BIN is small; at BIN = 16, BCOEFF = 18, BACC = 35 (the
minimum) the bound is 2^19 = 524,288, so a sum of abs(C_k) of 229,375 is accepted
(S = 524,286) and 229,376 (for example C_0 = -131072 and C_1 = 98304) is
rejected.

Swap point
----------

The swap copies the K shadow taps and the shadow Qout into the active bank
in one cycle. It happens on an edge at which ``advance`` is high and the
sequencer is between two outputs (``ctl_swap_ok``: the next pass to issue is
pass 0, whether or not an even sample is waiting, whatever the phase). Every
output takes all its taps and its Qout from one set: the taps of its passes
are read in fetch cycles that all lie between two such edges. Odd samples
use no tap, so an odd admission on the swap edge does not matter.

An output uses the new set if and only if its even sample is admitted (its
pass 0 issues) on or after the swap edge. Let A be the number of samples
admitted before the swap edge; the first output with the new set is
s = ceil(A/2), the output of the first even sample x(2s) with 2s >= A. A
scoreboard can bound s from port events:

* let c_w be the number of samples accepted on s_axis up to and including
  the edge at which BVALID rises for the COMMIT write; the swap comes at
  least K+4 edges later, and at most two samples (the input buffer) can
  still wait for admission at the swap, so A >= c_w - 2 and
  s >= ceil(c_w/2) - 1 (with BREADY high, the B handshake is one edge later
  and the same bound holds);
* let c_r be the number of samples accepted before the edge that starts the
  read strobe of the first STATUS read that returns BUSY = 0 (REJECTED = 0)
  after that BVALID: the edge one cycle before its RVALID rises, which is
  the edge of its AR handshake when no other read is in flight. The swap lies
  at or before that edge, and every sample accepted on that edge or later is
  admitted after it, so s <= ceil(c_r/2).

While m_axis is stalled with a full pipeline ``advance`` stays low, so the
swap waits and BUSY stays set until the stall ends.

Shadow lock
-----------

From the write that starts a commit until BUSY clears, the shadow is locked:
a write to COEFF, QOUT or COMMIT gets SLVERR and changes nothing. Reads are
always allowed, and so are STATUS writes. The shadow therefore holds exactly
the set that was checked when it is copied.

Reset
=====

``aresetn`` clears, asynchronously, every control register (the phase, both
pointers, the pass counter, every valid bit, BUSY, REJECTED, SAT), the even
buffer and the odd line (all zero: the history before x(0)), both tap banks
(all zero) and both Qout registers (Qout reset). Every sample in flight is
discarded and both stream outputs go idle; the first sample after reset is
x(0), an even sample. De-assertion passes through a two-flop synchroniser
(``dsp_reset_sync``): the internal reset releases on the second rising edge
after ``aresetn`` rises, and the ready outputs (s_axis_tready,
s_axil_awready, s_axil_wready, s_axil_arready) rise on the third. A
handshake offered earlier is simply not taken.

Units and their interfaces
==========================

Each unit is one module in ``rtl/hbd/``. The hbd units take all six block
parameters (NT, BIN, BCOEFF, BACC, BOUT, L) and include ``hbd_params.vh``;
flat vectors hold lane j (or tap k) at bits ``[j*W +: W]``. Names are
prefixed by the driving unit: ``regs_``, ``cc_``, ``bank_``, ``ctl_``,
``sbuf_``, ``lane_``, ``fa_``, ``outbuf_``. Vectors and cell parameters
sized by K use K clamped to at least 2 (``HBD_KC``), which is K at every
legal set, so that an illegal NT reaches its named check instead of failing
on a width first.

Six shared cells of ``rtl/common/``, specified in "dovetail common cells:
specification", complete the block; ``hbd_rtl.f`` lists them:

dsp_reset_sync
   ``u_reset_sync`` in hbd_top: ``aresetn`` in, the internal ``rst_n`` out.

dsp_skid_buf #(WIDTH)
   The s_axis input buffer (``u_in_buf`` inside hbd_stream_ctl, WIDTH = BIN)
   and the m_axis output buffer (``u_out_buf`` in hbd_top, WIDTH = MW). Its
   ``in_ready`` is ``s_axis_tready`` and ``outbuf_ready`` respectively.

dsp_axil_slave #(ADDR_W = 12, OUTSTANDING = 2)
   The AXI4-Lite channels inside hbd_regs, turned into the one-cycle register
   port whose timing is given under "Register map".

dsp_commit_check #(NWORDS = K, WORD_W = BCOEFF, WEIGHT_LOG2 = 1, FIXED_EN = 1, FIXED_LOG2 = BCOEFF-2, BOUND_LOG2 = BACC-BIN)
   ``u_commit_check`` in hbd_top: ``commit_start`` (``regs_commit_start``),
   ``shadow_words`` (``regs_shadow_taps``), ``swap_ok`` (``ctl_swap_ok``) in;
   ``busy`` (``cc_busy``: state not IDLE), ``rejected`` (``cc_rejected``) and
   ``swap`` (``cc_swap`` = SWAP_PENDING and ``ctl_swap_ok``: the cycle whose
   edge copies the shadow) out.

dsp_coeff_bank #(NTAPS = K, BCOEFF, QW, QOUT_RST = Qout reset, L)
   ``u_coeff_bank`` in hbd_top: ``shadow_taps`` (``regs_shadow_taps``),
   ``shadow_qout`` (``regs_shadow_qout``), ``swap`` (``cc_swap``),
   ``pass_idx_s1`` (``ctl_pass_idx_s1``) in; ``taps_s1``
   (``bank_taps_s1[L*BCOEFF]``: lane j gets tap pass*L+j, zero where that is
   K or more) and ``qout`` (``bank_qout[QW]``) out. The read is a multiplexer
   on the registered pass index.

dsp_final_add #(NIN = L+1, BACC, BOUT)
   ``u_final_add`` inside hbd_final_add: the adder tree over the L lane sums
   (addends 0..L-1) and the centre term (addend L), T stages, then the round
   stage; ``res_valid``, ``res_data[MW]`` and ``res_sat`` from flops.

hbd_top
   Ports and parameters, the elaboration checks and the wiring; no logic of
   its own. Instances ``u_reset_sync``, ``u_regs``, ``u_commit_check``,
   ``u_coeff_bank``, ``u_stream_ctl``, ``u_sample_buf``, ``g_lane[j].u_lane``,
   ``u_final_add`` and ``u_out_buf``.

hbd_regs
   ``clk``, ``rst_n``, the AXI4-Lite slave ports (as fir_top's),
   ``cc_busy``, ``cc_rejected``, ``fa_res_valid``, ``fa_res_sat`` and
   ``ctl_advance`` in; ``regs_commit_start`` (one-cycle pulse from a flop,
   rising on the edge that executes the COMMIT write, with BVALID),
   ``regs_shadow_taps[K*BCOEFF]`` and ``regs_shadow_qout[QW]`` out. The
   register map behind dsp_axil_slave: the decode, the shadow bank, the lock,
   the QOUT range check and STATUS. SAT sets on an edge with
   ``fa_res_valid && fa_res_sat && ctl_advance`` (the saturated result moves
   into the output buffer).

hbd_stream_ctl
   ``clk``, ``rst_n``, ``s_axis_tvalid``, ``s_axis_tready``,
   ``s_axis_tdata[SW]``, ``outbuf_ready`` (the output buffer's
   ``in_ready``), ``fa_res_valid`` and ``bank_qout[QW]`` in. Out:
   ``ctl_advance``; ``ctl_swap_ok`` (advance and next pass 0); the writes
   ``ctl_even_wr_en``, ``ctl_even_wr_addr[EW]`` (the even pointer),
   ``ctl_odd_wr_en``, ``ctl_odd_ptr[OW]`` (the odd pointer, also the centre
   read address) and ``ctl_wr_data[BIN]`` (the admitted sample, the input
   buffer's head); the read addresses ``ctl_rd_addr_a_s1[L*EW]`` and
   ``ctl_rd_addr_b_s1[L*EW]``; ``ctl_pass_idx_s1[PW]`` (the pass issued and
   waiting for its fetch); the lane load enables ``ctl_fetch_en_s1[L]``,
   ``ctl_mult_en_s2[L]``, ``ctl_acc_en_s3[L]`` (each already ANDed with
   advance, the stage's valid bit and the lane mask) and
   ``ctl_acc_first_s3``; the centre enables ``ctl_centre_en_s1``,
   ``ctl_centre_en_s2``, ``ctl_centre_en_s3`` (the fetch, multiply and
   accumulate stage of pass 0, ANDed with advance); the token
   ``ctl_sum_valid_s4`` (the lane sums and the centre hold a complete
   output) and ``ctl_sum_qout_s4[QW]`` (Qout of the active set at the last
   pass's fetch). Inside, ``u_in_buf``, ``ctl_phase``, ``ctl_next_pass_s0``
   and ``ctl_valid_s1`` (a pass has issued and waits for its fetch).

hbd_sample_buf
   ``clk``, ``rst_n``, ``ctl_even_wr_en``, ``ctl_even_wr_addr``,
   ``ctl_odd_wr_en``, ``ctl_odd_ptr``, ``ctl_wr_data``, ``ctl_rd_addr_a_s1``,
   ``ctl_rd_addr_b_s1`` in; ``sbuf_rd_a_s1[L*BIN]``, ``sbuf_rd_b_s1[L*BIN]``
   and ``sbuf_centre_s1[BIN]`` (odd slot ``ctl_odd_ptr``) out, multiplexers
   on registered addresses. The arrays ``sbuf_even_mem`` (2K) and
   ``sbuf_odd_mem`` (K) are reset to zero and written only on admission.

hbd_lane (L instances, ``g_lane[j].u_lane``)
   ``clk``, ``ctl_fetch_en_s1``, ``sbuf_rd_a_s1[BIN]``,
   ``sbuf_rd_b_s1[BIN]``, ``bank_tap_s1[BCOEFF]``, ``ctl_mult_en_s2``,
   ``ctl_acc_en_s3``, ``ctl_acc_first_s3`` in; ``lane_acc_s4[BACC]`` out.
   Registers ``lane_x_s2`` (the BIN+1-bit pre-added pair), ``lane_c_s2``,
   ``lane_prod_s3`` (PROD_W bits), ``lane_acc_s4``; no reset, no control
   state.

hbd_final_add
   ``clk``, ``rst_n``, ``ctl_advance``, ``ctl_centre_en_s1``,
   ``sbuf_centre_s1[BIN]``, ``ctl_centre_en_s2``, ``ctl_centre_en_s3``,
   ``ctl_sum_valid_s4``, ``ctl_sum_qout_s4[QW]``, ``lane_acc_s4[L*BACC]`` in;
   ``fa_res_valid``, ``fa_res_data[MW]`` (sign-extended) and ``fa_res_sat``
   out, from flops. Registers ``fa_centre_s2``, ``fa_centre_s3``,
   ``fa_centre_s4`` (BIN bits, each loading on its enable); the centre term
   is ``fa_centre_s4`` sign-extended to BACC and shifted left by BCOEFF-2,
   addend L of ``u_final_add``. Lane sums valid after edge e reach
   ``fa_res_valid`` after edge e+T+1 (with advance high throughout).

Observation points
------------------

The top-level testbench reads these internal signals for its cover points
and measurements, in addition to the ports: ``u_stream_ctl.ctl_advance``,
``u_stream_ctl.ctl_phase``, ``u_stream_ctl.ctl_valid_s1``,
``u_stream_ctl.ctl_pass_idx_s1``, ``u_stream_ctl.ctl_next_pass_s0``,
``u_stream_ctl.ctl_even_wr_en``, ``u_stream_ctl.ctl_odd_wr_en`` and the
nets ``cc_swap`` and ``cc_busy`` of hbd_top. A stall at pass index p is a
cycle with ``ctl_advance`` low, ``ctl_valid_s1`` high and
``ctl_pass_idx_s1`` equal to p; a stall with an odd sample due is a cycle
with ``ctl_advance`` low and ``ctl_phase`` high.

Assertions
==========

The checkers in ``rtl/hbd/checkers/`` are SystemVerilog modules bound to the
units; they are never in the synthesis file list and run, with
``--assert``, in every Verilator test. The table names the
main properties of each checker; the properties proved without a bound, each
also a concurrent assertion of its unit's checker, are listed in
"dovetail-fir: polyphase half-band decimator, formal proofs". The checkers
of the shared cells live in ``rtl/common/checkers/`` and are listed in
``hbd_checkers.f`` as well.

=====================  ============================================================
checker (bound to)     properties
=====================  ============================================================
dsp_axis_chk           VALID held until the handshake; DATA stable while VALID and
(both stream ports)    not READY; VALID and READY never unknown out of reset
dsp_axil_chk           per channel: VALID held until READY, payload stable while
(inside                held; B only after AW and W, R only after AR; at most two
dsp_axil_slave_chk)    writes and two reads in flight; RESP only OKAY or SLVERR
dsp_axil_slave_chk     one strobe per request, in order, with its address, data and
(the slave)            strobes; responses from the strobe cycle's answer
hbd_regs_chk           every write answered SLVERR exactly for unmapped offsets,
                       QOUT above BACC-1 and COEFF, QOUT or COMMIT while BUSY;
                       STATUS writes OKAY; read data and error from the map; the
                       shadow changes only by an accepted write and never while
                       BUSY; commit start a one-cycle pulse, only when not BUSY;
                       SAT rises only on a saturated result moving on and falls
                       only on a clearing STATUS write; a saturation wins
dsp_commit_check_chk   busy from the commit start to the swap or the rejection; the
                       verdict against S recomputed; swap only with swap_ok;
                       REJECTED changes only at the end of a check or on a swap;
                       the walk registers cycle by cycle
dsp_coeff_bank_chk     a reference active bank (reset, loaded from the shadow only on
                       a swap) matches the read ports and Qout
hbd_stream_ctl_chk     phase toggles exactly on admission; even admission only with
                       advance, phase 0 and next pass 0, odd admission only with
                       advance and phase 1, never from an empty input buffer, and
                       never withheld when allowed; admitted data the oldest
                       buffered sample; even and odd pointers 0 after reset, +1
                       modulo 2K and K; the odd pointer at the pass-0 fetch of
                       output m is m mod K; read addresses (we - k) and
                       (we + 1 + k) mod 2K on every used lane; next and issued pass
                       below P; lane masks and centre enables by stage; token;
                       advance and swap_ok; nothing moves while advance is low
hbd_sample_buf_chk     both arrays zero after reset and changed only in the written
                       slot on an admission; every port reads the slot its address
                       names; the centre port reads o(m-K)
hbd_lane_chk           each register loads exactly on its enable (pre-added pair and
                       tap, product, first or accumulated sum) and holds otherwise
hbd_final_add_chk      centre registers load only on pass 0's enables, in stage
                       order, and hold otherwise; a sum valid only with its centre
                       in stage 4; a reference of the tree and round stage predicts
                       valid, result and SAT flag
dsp_final_add_chk      a reference of the tree and round stage predicts the valid
                       bit, the result and the clamp flag; all hold while advance
                       is low
dsp_skid_buf_chk       never more than two entries; no push when not ready; output
(both buffers)         data the oldest entry, stable while stalled
dsp_reset_sync_chk     internal reset low while aresetn is low; released only on
(u_reset_sync)         the second rising edge after aresetn rises
hbd_top_chk            outputs never outnumber the even samples accepted; the
                       engine holds at most one output in issue plus the pipeline
                       depth; idle latency P + LAT_K; m_axis_tdata sign-extended;
                       the swap only at an output boundary, never between two
                       fetches of one output; one Qout per output; a stall freezes
                       the issue stage only at passes 0..min(P-1, 3+T); ports idle
                       in reset and readies released on the third edge
=====================  ============================================================

Verification
============

The Python model is bit-true and written from this specification: the
half-band identity in exact integers, the phase split, round and saturate,
SAT, the commit check and the derived values (K, P, R, latency). Expected
values come from the model or from an independent implementation, never
from the design: the model is itself checked against ``lfilter`` on the full
NT-tap filter followed by keeping samples 0, 2, 4, .... Tap sets come from
``scipy.signal.remez`` designs with the half-band property forced (odd taps
zero, centre exactly one half, quantized to BCOEFF bits).

The testbench is cocotb with cocotbext-axi on both buses, on Verilator with
the bound checkers and assertions on and random initial state. Every output
is compared bit for bit with the model; counts prove nothing is dropped or
duplicated. Random streams use named fixed seeds, random source gaps and
random m_axis backpressure (stalls in every pass index that can be frozen,
the ragged one included, and stalls with either phase are cover points).
The corner cases: an odd number of input samples before a stall and before
a gap (phase kept), the commit bound and one LSB over it, full-scale
alternating input, a commit while m_axis is stalled, reset during
streaming, bad register accesses, K not a multiple of L. The parameter sets
at the top level include the defaults, NT = 19 with L = 2, L = 1, P = 1
(NT = 23, L = 6) and a narrow accumulator (BACC = BIN + BCOEFF + 1), where
the commit bound can be reached. The widest set (NT = 127, L = 16) is taken
through lint, elaboration, the model's tests and the floorplan timing run,
not through a top-level simulation.

The tests, the parameter sets and the cover points are in "dovetail-fir:
polyphase half-band decimator, test plan".
