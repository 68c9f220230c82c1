=============================================
dovetail-fir: folded FIR filter core
=============================================

.. contents::
   :local:
   :depth: 1

Overview
========

``fir_top`` is a time-shared fixed-point FIR filter. Samples arrive on an
AXI4-Stream slave, filtered samples leave on an AXI4-Stream master, and the
taps, the output shift and the commit control sit behind an AXI4-Lite slave.
L multiply-accumulate lanes serve N taps in P = ceil(N/L) cycles per output,
reading a circular buffer of the last N samples. The filter is equation 2 of
"Behavioral IP Specification and Integration Framework for High-Level Design
Reuse", section 4.1:

.. math::

   y(n) = \sum_{i=0}^{N-1} b_i \, x(n-i)

computed in a BACC-bit accumulator that never wraps, then rounded and
saturated to BOUT bits. One clock, ``aclk``; one active-low reset, ``aresetn``.

::

   s_axil ==> fir_axil_regs --commit start, shadow taps, shadow Qout--> dsp_commit_check
               STATUS COMMIT  <----------------- busy, rejected ----------   | swap
               QOUT COEFF[N]                                                  v
   s_axis ==> fir_stream_ctl --pass index---------------------------> dsp_coeff_bank
               input buffer,   <-- Qout of the active set -----------   | L taps
               sequencer,      --swap_ok (output boundary)--> commit_check
               addresses,      |                                         v
               advance         +--write, L read addresses--> fir_sample_buf --L samples--> fir_lane x L
                               +--lane load enables, token --------------------------------^   |
                                                                                    L sums    v
   m_axis <== dsp_skid_buf (output buffer) <==== dsp_final_add (adder tree, round, saturate)

Parameters
==========

=========  =======  ================  =============================================
parameter  default  supported range   meaning
=========  =======  ================  =============================================
N          32       2 .. 256          taps
BIN        8        2 .. 16           input sample width, signed, [-1, 1) format
BCOEFF     12       2 .. 16           tap width, signed, [-1, 1) format
BACC       24       BIN+BCOEFF .. 40  accumulator width, signed
BOUT       12       2 .. 32, <= BACC  output sample width, signed
L          4        1 .. min(16, N)   MAC lanes
=========  =======  ================  =============================================

The ranges keep every array in flops: the sample buffer (N x BIN) and each
tap bank (N x BCOEFF) hold at most 256 x 16 = 4,096 bits. L at most 16 keeps
the adder tree within two stages, so K stays at most 8. BACC at most 40 keeps
two accumulator-wide adds inside one 3.33 ns stage.

Derived values (``rtl/fir/fir_params.vh``):

============  ===========================  =========  =========
name          value                        defaults   N=33, L=4
============  ===========================  =========  =========
P             ceil(N/L): passes per        8          9
              output
R             N - (P-1)*L, lanes in the    4          1
              last pass (1..L)
T             adder-tree stages: 0 for     1          1
              L = 1, 1 for L <= 4, else 2
K             6 + T                        7          7
latency       P + K cycles                 15         16
SW            s_axis_tdata width,          8          8
              8*ceil(BIN/8)
MW            m_axis_tdata width,          16         16
              8*ceil(BOUT/8)
QW            QOUT field width,            5          5
              ceil(log2 BACC)
Qout reset    max(0, BIN+BCOEFF-1-BOUT)    7          7
bound         sum of abs(b_i) below        65536      65536
              2^(BACC-BIN)
============  ===========================  =========  =========

Illegal combinations stop elaboration. Verilog-2005 has no elaboration-time
error task, so ``fir_top`` instantiates, inside a generate branch, a module
that does not exist and whose name states the broken rule. Verilator, slang,
Yosys and Icarus all stop with that name in the message.

=============================  ==============================================
condition                      missing module that stops elaboration
=============================  ==============================================
N < 2 or N > 256               ``fir_illegal_n_out_of_range``
L < 1 or L > 16                ``fir_illegal_l_out_of_range``
L > N                          ``fir_illegal_l_greater_than_n``
BIN < 2 or BIN > 16            ``fir_illegal_bin_out_of_range``
BCOEFF < 2 or BCOEFF > 16      ``fir_illegal_bcoeff_out_of_range``
BACC < BIN + BCOEFF            ``fir_illegal_bacc_below_bin_plus_bcoeff``
BACC > 40                      ``fir_illegal_bacc_out_of_range``
BOUT < 2 or BOUT > 32          ``fir_illegal_bout_out_of_range``
BOUT > BACC                    ``fir_illegal_bout_greater_than_bacc``
=============================  ==============================================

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

The streams carry no TLAST, TKEEP or TUSER: the filter is a continuous
process and every beat is one sample.

Arithmetic
==========

Samples and taps are two's complement. In the [-1, 1) formats of the
reference document a sample has BIN-1 fraction bits and a tap BCOEFF-1, so
a product has BIN+BCOEFF-2 fraction bits. The BIN+BCOEFF-bit product is
sign-extended to BACC bits and added into the accumulator:

.. math::

   acc(n) = \sum_{i=0}^{N-1} b_i \, x(n-i) \quad \text{(exact, BACC bits)}

   y_{out}(n) = \mathrm{sat}_{BOUT}\left( (acc(n) + 2^{Qout-1}) \gg Qout \right)
   \quad (Qout > 0), \qquad \mathrm{sat}_{BOUT}(acc(n)) \quad (Qout = 0)

``>>`` is an arithmetic shift, so the rounding is half up: a tie goes toward
plus infinity (-2.5 becomes -2, 2.5 becomes 3). The rounding add is BACC+1
bits wide and cannot wrap. ``sat`` clamps to [-2^(BOUT-1), 2^(BOUT-1)-1].
After reset the history is zero, so y(0) = b_0 x(0) rounded.

The commit check (below) guarantees that the exact sum fits in BACC signed
bits, and since every partial sum in the lanes and the adder tree is a sum
over a subset of the same taps, no intermediate value can wrap either.

Worked numbers at the defaults (BIN = 8, BCOEFF = 12, BACC = 24, BOUT = 12):

* a sample is Q0.7, a tap Q0.11, a product Q0.18 in 20 bits, the
  accumulator Q5.18;
* the output is Q0.11, so Qout = 18 - 11 = 7 aligns the [-1, 1) formats:
  this is the reset value of QOUT;
* x = -128 (-1.0) against b = -2048 (-1.0) gives 262144 = 2^18 (+1.0), which
  rounds to 2048 and saturates to 2047 (just below +1.0);
* acc = 192 with Qout = 7 is 1.5 LSB and rounds to 2; acc = -192 is -1.5 LSB
  and rounds to -1.

Register map
============

The register window is 4 KiB (12 address bits). Registers are 32 bits;
address bits 1:0 are ignored, so a register is selected by bits 11:2.

=========  ============  ======  ===========  =================================
offset     name          access  reset        fields
=========  ============  ======  ===========  =================================
0x000      STATUS        RO      0x0          bit 0 BUSY, bit 1 REJECTED
0x004      COMMIT        WO      --           bit 0 START; reads as 0
0x008      QOUT          RW      Qout reset   bits QW-1:0 shadow Qout
0x400+4i   COEFF[i]      RW      0x0          bits BCOEFF-1:0 shadow tap b_i,
           i = 0..N-1                         reads sign-extended to 32 bits
=========  ============  ======  ===========  =================================

* BUSY is set from the write that starts a commit until the swap or the
  rejection; a read of STATUS strobed in the cycle after that write executes
  (BVALID rises) already sees BUSY = 1.
* REJECTED holds the result of the last completed check: set when a set is
  rejected, cleared when an accepted set swaps in. It keeps its value while
  a new check runs.
* Unused bits read as 0 and are ignored on write.
* Timing: a write executes on the edge after both AW and W are held, and
  BVALID rises on that edge; the AR handshake edge registers the address,
  and RDATA and RVALID load on the next edge. A new write or read is taken
  on the cycle after the previous B or R handshake. (This is the common
  AXI4-Lite slave with one request in flight; the register port's write
  strobe is the cycle between the two edges, the read strobe the cycle after
  the AR handshake.)
* The commit walk takes N+2 cycles in CHECK: a rejected set keeps BUSY for
  N+3 cycles after the COMMIT write executes, an accepted one at least one
  cycle more until its swap.
* COEFF and QOUT are the shadow bank. They take effect only with the next
  accepted commit. The active bank is not readable.

Error responses
---------------

=====================================================  =========================================
event                                                  response
=====================================================  =========================================
read or write of an unmapped offset (0x00C..0x3FF,     SLVERR; nothing changes; read data 0
0x400+4N and above)
write to STATUS                                        SLVERR; nothing changes
write to COEFF, QOUT or COMMIT while BUSY              SLVERR; nothing changes
QOUT written with a field value above BACC-1           SLVERR; QOUT unchanged
commit of a set over the bound                         OKAY; the check rejects it; REJECTED = 1
partial WSTRB                                          each strobed byte is written, the others
                                                       keep their value; COMMIT starts only
                                                       when byte 0 is strobed with bit 0 set
WSTRB = 0 on an otherwise legal write                  OKAY; nothing changes (the error rows
                                                       above take precedence)
AW before W, W before AW, or both in one cycle         all accepted; one write outstanding;
                                                       BVALID held until BREADY
AR                                                     one read outstanding; RVALID held until
                                                       RREADY; reads never fail for BUSY
=====================================================  =========================================

For a partial write the new register image is the old image (sign-extended
tap, QOUT field) with the strobed bytes replaced; the range check of QOUT
applies to the merged field.

Folded schedule
===============

Output n takes P consecutive issued passes p = 0..P-1. In pass p lane j
multiplies tap b_(p*L+j) by sample x(n-p*L-j). Lanes with p*L+j >= N are
disabled: in the last pass only lanes 0..R-1 work, and lanes R..L-1 hold
their operand registers and accumulators.

N = 32, L = 4 (P = 8, R = 4)::

   pass    0      1      2      3      4      5      6      7     | 0 (next output)
   lane 0  b0     b4     b8     b12    b16    b20    b24    b28   |
   lane 1  b1     b5     b9     b13    b17    b21    b25    b29   |
   lane 2  b2     b6     b10    b14    b18    b22    b26    b30   |
   lane 3  b3     b7     b11    b15    b19    b23    b27    b31   |

N = 33, L = 4 (P = 9, R = 1)::

   pass    0    1    2    3    4    5    6    7    8
   lane 0  b0   b4   b8   b12  b16  b20  b24  b28  b32
   lane 1  b1   b5   b9   b13  b17  b21  b25  b29  hold
   lane 2  b2   b6   b10  b14  b18  b22  b26  b30  hold
   lane 3  b3   b7   b11  b15  b19  b23  b27  b31  hold

Sample-buffer addressing
------------------------

The buffer holds exactly N samples. The write pointer w starts at 0 after
reset and steps by one modulo N on every admission; x(n) is written at slot
w_n. Lane j in pass p reads slot (w_n - p*L - j) mod N. The sequencer keeps
one read-address register per lane: on pass 0 it loads (w_n - j) mod N, on
each later pass it steps down by L modulo N (subtract, add N on borrow).
The modular arithmetic happens in the issue stage into registers; the read
multiplexers in the fetch stage take those registers directly.

x(n+1) overwrites x(n+1-N), which the last pass of output n reads. The write
of x(n+1) happens on the edge that issues its pass 0, which is at the
earliest the edge that fetches the last pass of output n; the fetch reads
the value before that edge, so the old sample is used.

Back-to-back passes
-------------------

When a sample waits in the input buffer, pass 0 of its output issues on the
edge after pass P-1 of the previous one: there is no idle cycle, and the
core delivers one output every P cycles (8 at the defaults, 37.5 MS/s at
300 MHz), one a cycle when P = 1::

   aclk      _|~|_|~|_|~|_|~|_|~|_|~|_|~|_|~|_|~|_|~|_
   pass_s1    | 0 | 1 | 2 | 3 | 4 | 5 | 6 | 7 | 0 | 1 |
   wr_en      |~~~|___________________________|~~~|___
                x(n) written                    x(n+1) written

Stall in the middle of a pass
-----------------------------

When ``advance`` is low every stage from issue to round holds, the pass
counter and the read addresses included. The pass that was about to issue
issues when ``advance`` returns, and the operands already fetched stay in
their registers, so a stall loses and repeats nothing::

   aclk       _|~|_|~|_|~|_|~|_|~|_|~|_|~|_
   advance    ~~~~~~~~~|_______|~~~~~~~~~~~
   pass_s1     | 2 | 3 | 3 | 3 | 4 | 5 |

A stall begins only on an edge at which a result reaches the round stage
while the output buffer is full, and a result reaches the round stage 4+T
edges after the last pass of its output issued. The next output is then at
most at pass 3+T, so a stall holds the issue stage only at pass indices
0..min(P-1, 3+T). At the defaults that is passes 0..4; at N = 33, L = 4 the
ragged pass 8 cannot be frozen in the issue stage, whereas at P <= 4+T (for
example N = 10, L = 4) every pass, the ragged one included, can.

Pipeline
========

============  =================================  ======================================  ========
stage         work                               registers and their load condition      suffix
============  =================================  ======================================  ========
input         2-entry s_axis buffer              entry data: on a push, or when a pop    --
                                                 moves the second entry forward
issue         admit, step pass counter, lane     valid: on advance; pass counter, pass   _s0,_s1
              mask, next read addresses          index, addresses, first/last: on an
                                                 issued pass
fetch         L samples, L taps into operands    lane operands: advance and lane         _s2
                                                 enabled in an issued pass
multiply      L products                         products: advance and lane enabled      _s3
accumulate    first pass loads, later add;       accumulators: advance and lane          _s4
              disabled lanes hold                enabled
tree          adder tree, at most two BACC-wide  tree registers: advance and sum valid   _t
              adds per stage
round         round and saturate                 result: advance and tree valid          _rnd
output        2-entry m_axis buffer              entry data: on a push, or when a pop    --
                                                 moves the second entry forward
============  =================================  ======================================  ========

The load conditions are also the low-power contract: with s_axis idle and
the pipeline drained no register of the core changes. Datapath registers
(operands, products, accumulators, tree, result, buffer entries) have no
reset, since a valid bit always qualifies them; every control register and
the sample and tap arrays are reset. Clock gating cells are not used; the
load enables are written so that a flow can turn them into gates.

``advance`` is a function of registered state only::

   advance = !(round result held && output buffer full)

When ``advance`` is high the round stage's result (if any) moves into the
output buffer and every stage moves on; when it is low every stage holds.
The input buffer keeps accepting samples while the engine is frozen until
both its entries are full, then drops ``s_axis_tready``: m_axis
backpressure stalls s_axis and no sample is dropped or duplicated. Outputs
leave strictly in input order. An output whose first pass has issued always
completes.

Each output carries a token through the stages: its valid bit and the Qout
of the active set that supplied its taps. The Qout is taken from the active
bank when the output's last pass is fetched; since a swap falls only between
outputs, that is the set every pass of the output fetched, and the round
stage never mixes two sets.

Latency
-------

Counting rising edges of ``aclk``: when x(n) is accepted on s_axis at edge
a, the engine is idle and m_axis_tready is high, y(n) is accepted on m_axis
at edge a + P + K, with K = 6 + T:

========  ==================================================
edge      event
========  ==================================================
a         x(n) into the input buffer
a+1       pass 0 issues, x(n) written to the sample buffer
a+P       pass P-1 issues
a+P+1     fetch of the last pass
a+P+2     multiply
a+P+3     accumulate: lane sums complete
a+P+3+T   adder tree
a+P+4+T   round and saturate
a+P+5+T   into the output buffer, m_axis_tvalid rises
a+P+6+T   m_axis handshake
========  ==================================================

The latency is the same for every output as long as samples arrive no
faster than one every P cycles and m_axis is ready. At full rate a sample
also waits in the input buffer for the previous output's passes.

Commit check and swap
=====================

::

          reset
            |
            v
   +------> IDLE ----- COMMIT.START written (OKAY) -----> CHECK
   |         ^                                              |  walk b_0..b_(N-1),
   |         |                                              |  one tap a cycle,
   |         +---- sum >= bound: REJECTED = 1 --------------+  sum |b_i|
   |                                                        |
   |                                                        | sum < bound
   |                                                        v
   +---- swap at an output boundary: REJECTED = 0 ---- SWAP_PENDING

The walk (``dsp_commit_check`` at the core's mapping) sums abs(b_i) of the
shadow taps in an unsigned register of BCOEFF + ceil(log2 N) bits that cannot
wrap; abs(-2^(BCOEFF-1)) is
2^(BCOEFF-1). The set is accepted if and only if
2^(BIN-1) * sum <= 2^(BACC-1) - 1, which for integers is

.. math::

   \sum_{i=0}^{N-1} |b_i| < 2^{BACC-BIN}

No multiplier is needed. At the defaults a sum of 65535 is accepted and
65536 (for example all 32 taps at -2048) is rejected. A rejected set leaves
the active bank and Qout alone.

Swap point
----------

The swap copies the N shadow taps and the shadow Qout into the active bank
in one cycle. It happens on an edge at which ``advance`` is high and the
issue stage is between two outputs (the next pass to issue is pass 0,
whether or not a sample is waiting). Every output takes all its taps and
its Qout from one set: the taps of its passes are read in fetch cycles that
all lie between two such edges.

An output uses the new set if and only if its sample is admitted (its pass 0
issues) on or after the swap edge. A scoreboard can bound the switch point
s (the index of the first output with the new set) from port events:

* let c_w be the number of samples accepted on s_axis up to and including
  the edge at which BVALID rises for the COMMIT write; at most two of them
  (the input buffer) can still wait for admission, so s >= c_w - 2;
* let c_r be the number of samples accepted before the edge of the AR
  handshake of the first STATUS read whose AR handshake is later than that
  BVALID edge and that returns BUSY = 0; all later samples are admitted
  after the swap, so s <= c_r.

While m_axis is stalled with a full pipeline ``advance`` stays low, so the
swap waits and BUSY stays set until the stall ends.

Shadow lock
-----------

From the write that starts a commit until BUSY clears, the shadow is locked:
a write to COEFF, QOUT or COMMIT gets SLVERR and changes nothing. Reads are
always allowed. The shadow therefore holds exactly the set that was checked
when it is copied.

Reset
=====

``aresetn`` clears, asynchronously, every control register, the sample
history (all zero), both tap banks (all zero) and both Qout registers
(Qout reset). Every sample in flight is discarded and both stream outputs
go idle. De-assertion passes through a two-flop synchroniser
(``dsp_reset_sync``): the internal reset releases on the second rising edge
after ``aresetn`` rises, and the ready outputs (s_axis_tready,
s_axil_awready, s_axil_wready, s_axil_arready) rise on the third. A
handshake offered earlier is simply not taken.

Units and their interfaces
==========================

Each unit is one module in ``rtl/fir/`` or, for the roles the FIR core shares
with other blocks, a cell of ``rtl/common/``. The units that take the core
parameters take all six (N, BIN, BCOEFF, BACC, BOUT, L) and include
``fir_params.vh``; flat vectors hold lane j (or tap i) at bits
``[j*W +: W]``. Names are prefixed by the driving unit: ``regs_``, ``cc_``,
``bank_``, ``ctl_``, ``sbuf_``, ``lane_``, ``fa_``, ``outbuf_``, and ``slv_``
for the register port of the AXI4-Lite slave inside fir_axil_regs.

Six shared cells of ``rtl/common/``, specified in "dovetail common cells:
specification", complete the core; ``fir_rtl.f`` lists them. Three of them,
at the parameters fir_top sets, are the core's commit check, active bank and
final adder; their ports carry the nets named here (the cell's own port names
in parentheses):

dsp_reset_sync
   ``clk``, ``arst_n`` in, ``rst_n_sync`` out. Two flops, asynchronous
   assert, synchronous de-assert. The only place a reset is synchronised
   (``u_reset_sync`` in fir_top).

dsp_skid_buf #(WIDTH)
   ``clk``, ``rst_n``, ``in_valid``, ``in_ready``, ``in_data[WIDTH]``,
   ``out_valid``, ``out_ready``, ``out_data[WIDTH]``. A two-entry FIFO;
   ``in_ready`` (fewer than two entries; low in reset, it rises on the
   first edge after ``rst_n`` releases), ``out_valid`` (at least one) and
   ``out_data`` (the oldest entry) come from flops; ``out_data`` is stable
   while ``out_valid`` is high and ``out_ready`` low. Used as the s_axis input
   buffer (``u_in_buf`` inside fir_stream_ctl) and as the m_axis output
   buffer (``u_out_buf`` in fir_top).

dsp_axil_slave #(ADDR_W = 12, OUTSTANDING = 1)
   The AXI4-Lite channels (``u_slave`` inside fir_axil_regs), turned into a
   one-cycle register port: a write strobe ``slv_wr_en`` with the word address
   ``slv_wr_word``, ``slv_wr_data`` and ``slv_wr_strb``, answered in the same
   cycle by ``regs_wr_err``; a read strobe ``slv_rd_en`` with ``slv_rd_word``,
   answered in the same cycle by ``regs_rd_data`` and ``regs_rd_err``. Every
   output of the slave comes from a flop. The core sets OUTSTANDING = 1: one
   write and one read in flight, a new request taken on the cycle after the
   previous response handshake, which is the register timing given under
   "Register map".

dsp_commit_check #(NWORDS = N, WORD_W = BCOEFF, WEIGHT_LOG2 = 0, FIXED_EN = 0, FIXED_LOG2 = 0, BOUND_LOG2 = BACC - BIN)
   The commit check (``u_commit_check`` in fir_top), S = sum abs(b_i):
   ``regs_commit_start`` (``commit_start``), ``regs_shadow_taps``
   (``shadow_words``), ``ctl_swap_ok`` (``swap_ok``) in; ``cc_busy``
   (``busy``: state is not IDLE), ``cc_rejected`` (``rejected``), ``cc_swap``
   (``swap``) out. ``cc_swap`` is high in the one cycle whose edge copies the
   shadow into the active bank: ``SWAP_PENDING && ctl_swap_ok``.

dsp_coeff_bank #(NTAPS = N, BCOEFF, QW, QOUT_RST = Qout reset, L)
   The active bank (``u_coeff_bank``): ``regs_shadow_taps`` (``shadow_taps``),
   ``regs_shadow_qout`` (``shadow_qout``), ``cc_swap`` (``swap``),
   ``ctl_pass_idx_s1`` (``pass_idx_s1``) in; ``bank_taps_s1[L*BCOEFF]``
   (``taps_s1``: lane j gets tap pass*L+j, zero where that is N or more) and
   ``bank_qout[QW]`` (``qout``) out. The read is a multiplexer on the
   registered pass index.

dsp_final_add #(NIN = L, BACC, BOUT)
   The final adder (``u_final_add``): ``ctl_advance`` (``advance``),
   ``ctl_sum_valid_s4`` (``sum_valid``), ``ctl_sum_qout_s4`` (``sum_qout``),
   ``lane_acc_s4[L*BACC]`` (``sums``) in; ``fa_res_valid`` (``res_valid``) and
   ``fa_res_data[MW]`` (``res_data``, sign-extended) out, both from flops. T
   tree stages (registers ``g_stage[t].fa_sum_t``, t = 1..T); stage t adds
   consecutive groups of four sums, 4g..4g+3, as (s_4g + s_4g+1) +
   (s_4g+2 + s_4g+3), a short last group adding what it has; then the round
   stage.
   ``fa_res_valid`` loads on advance: lane sums valid after edge e reach
   ``fa_res_valid`` after edge e+T+1 (with advance high throughout). The
   cell's clamp flag ``res_sat`` is left unread (``unused_fa_res_sat``): the
   core has no saturation status bit.

fir_axil_regs
   The AXI4-Lite slave ports, ``cc_busy`` and ``cc_rejected`` in;
   ``regs_commit_start`` (one-cycle pulse from a flop; it rises on the edge
   that ends the write strobe, the edge after AW and W are both held, the same
   edge at which BVALID rises), ``regs_shadow_taps[N*BCOEFF]`` and ``regs_shadow_qout[QW]`` out.
   The register map behind dsp_axil_slave: the decode, the shadow bank, the
   lock and the QOUT range check answer the slave's strobes. STATUS.BUSY reads
   ``cc_busy | regs_commit_start``; the shadow is locked under the same
   condition, so a write strobed while it holds is answered SLVERR.

fir_stream_ctl
   s_axis ports, ``outbuf_ready`` (the output buffer's ``in_ready``),
   ``fa_res_valid``, ``bank_qout`` in. Out: ``ctl_advance``;
   ``ctl_swap_ok`` (= advance and next pass is 0); the sample-buffer write
   ``ctl_buf_wr_en``, ``ctl_buf_wr_addr[AW]``, ``ctl_buf_wr_data[BIN]``;
   ``ctl_buf_rd_addr_s1[L*AW]``; ``ctl_pass_idx_s1[PW]`` (the pass issued and
   waiting for its fetch); the lane load enables ``ctl_fetch_en_s1[L]``,
   ``ctl_mult_en_s2[L]``, ``ctl_acc_en_s3[L]`` (each already ANDed with
   advance, the stage's valid bit and the lane mask) and
   ``ctl_acc_first_s3``; the token ``ctl_sum_valid_s4`` (the lane sums hold
   a complete output) and ``ctl_sum_qout_s4[QW]``. Inside, the registers
   ``ctl_next_pass_s0`` (the pass to issue next, 0 between outputs) and
   ``ctl_valid_s1`` (a pass has issued and waits for its fetch) hold the
   sequencer state.

fir_sample_buf
   ``ctl_buf_wr_en``, ``ctl_buf_wr_addr``, ``ctl_buf_wr_data``,
   ``ctl_buf_rd_addr_s1`` in; ``sbuf_rd_data_s1[L*BIN]`` out, a
   multiplexer on the registered addresses. The array ``sbuf_mem`` is
   reset to zero and written only on admission.

fir_lane
   ``clk``, ``ctl_fetch_en_s1``, ``sbuf_rd_data_s1[BIN]``,
   ``bank_tap_s1[BCOEFF]``, ``ctl_mult_en_s2``, ``ctl_acc_en_s3``,
   ``ctl_acc_first_s3`` in; ``lane_acc_s4[BACC]`` out. Registers
   ``lane_x_s2``, ``lane_b_s2``, ``lane_prod_s3``, ``lane_acc_s4``; no
   reset, no control state.

Observation points
------------------

The top-level testbench reads these internal signals for its cover points
and measurements, in addition to the ports: ``u_stream_ctl.ctl_advance``,
``u_stream_ctl.ctl_valid_s1``, ``u_stream_ctl.ctl_pass_idx_s1``,
``u_stream_ctl.ctl_next_pass_s0`` and ``u_commit_check.cc_swap``. A stall
at pass index p is a cycle with ``ctl_advance`` low, ``ctl_valid_s1`` high
and ``ctl_pass_idx_s1`` equal to p.

Assertions
==========

The checkers in ``rtl/fir/checkers/`` are SystemVerilog modules bound to the
units; they are never in the synthesis file list and run, with
``--assert``, in every Verilator test.

The checkers of the shared cells live in ``rtl/common/checkers/`` and are
listed in ``fir_checkers.f`` as well.

=====================  ============================================================
checker (bound to)     properties
=====================  ============================================================
dsp_axis_chk           VALID held until the handshake; DATA stable while VALID and
(both stream ports)    not READY; VALID and READY never unknown out of reset
dsp_axil_chk           per channel: VALID held until READY, payload stable while
(inside                held; B only after both AW and W, R only after AR; at most
dsp_axil_slave_chk)    one write and one read outstanding; RESP only OKAY or SLVERR
dsp_axil_slave_chk     one strobe per request, in order, with its address, data and
(u_slave)              strobes, on the first edge the request is complete and the
                       response free; BRESP, RDATA and RRESP from the strobe
                       cycle's answer; readies low from a complete request to its
                       response handshake
fir_axil_regs_chk      every write strobe answered SLVERR exactly for STATUS,
                       unmapped offsets, QOUT above BACC-1 and while BUSY; read
                       data and error from the map; shadow taps and shadow Qout
                       equal a model of the accepted writes, change only by a
                       write strobe and never while BUSY; commit start on the edge
                       after an accepted COMMIT.START write, only when not BUSY
dsp_commit_check_chk   swap only while SWAP_PENDING and ctl_swap_ok; busy while a
(u_commit_check)       check or a swap is pending; the verdict is sum abs(b_i) <
                       2^(BACC-BIN); rejected is set only at the end of a check
                       and cleared only on a swap; the walk registers cycle by
                       cycle
dsp_coeff_bank_chk     lane taps are the active bank's at the pass index; active
(u_coeff_bank)         taps and Qout change only on a swap
fir_stream_ctl_chk     next pass and issued pass index below P; lane mask all ones
                       except the last pass, which enables exactly lanes 0..R-1;
                       swap_ok only with advance at next pass 0; sample write only
                       with advance at pass 0; enables only with advance
fir_sample_buf_chk     the array changes only on a write
fir_lane_chk           operands, product and accumulator hold when their enable is
                       low
dsp_final_add_chk      result, clamp flag and valid hold while advance is low; the
(u_final_add)          result is the rounded, saturated sum of the lane sums, T+1
                       advancing edges after them
dsp_skid_buf_chk       never more than two entries; no push when not ready; output
(both buffers)         data the oldest entry, stable while stalled
dsp_reset_sync_chk     internal reset low while aresetn is low; released only on
(u_reset_sync)         the second rising edge after aresetn rises
fir_top_chk            outputs never outnumber inputs; the engine holds at most one
                       output in issue plus the pipeline depth
=====================  ============================================================

Verification
============

The tests, the parameter sets and the cover points are in ``testplan.rst``.
