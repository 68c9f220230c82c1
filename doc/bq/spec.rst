=============================================
dovetail-fir: biquad IIR cascade
=============================================

.. contents::
   :local:
   :depth: 1

Overview
========

``bq_top`` is a cascade of second-order IIR sections (biquads) in direct
form I, time-shared on L multiply-accumulate engines. Samples arrive on an
AXI4-Stream slave, filtered samples leave on an AXI4-Stream master, and the
coefficients, the per-section shifts, the number of active sections and the
commit control sit behind an AXI4-Lite slave. Each section is equation 1 of
"Behavioral IP Specification and Integration Framework for High-Level Design
Reuse", section 4.1, with two zeros and two poles:

.. math::

   y_s(n) = b_0 x_s(n) + b_1 x_s(n-1) + b_2 x_s(n-2) - a_1 y_s(n-1) - a_2 y_s(n-2)

with x_0 = the input and x_(s+1) = y_s. Direct form I keeps one accumulator
per section and no internal node that can overflow between sections. One
clock, ``aclk``; one active-low reset, ``aresetn``.

::

   s_axil ==> bq_regs --commit start, shadow COEFF/SHIFT/SECTIONS--> bq_commit_check
              STATUS COMMIT <------------- busy, rejected, pending -----   | swap, group
              SECTIONS SHIFT COEFF  <--- SAT events (engines, output)      v
                                                                     bq_coeff_bank
   s_axis ==> dsp_skid_buf --> bq_seq --slots (section, b2 b1 a2 a1 b0)-->  | coefficient,
              (input)          admit,  <-- frame lengths, used engines ---  | shift, clear
                               advance, swap_ok                             v
                               x(n) --> bq_engine 0 --y--> bq_engine 1 --y--> ... bq_engine L-1
                                        (sections         (sections            |
                                         0..G-1)           G..2G-1)           | final y, BDATA
   m_axis <== dsp_skid_buf (output) <== bq_out (round, saturate to BOUT) <---+

Each engine owns a contiguous group of sections and keeps their history; a
sample passes through engine 0, then engine 1, and so on, each engine
working on a different sample at full load.

Parameters
==========

=========  =======  ==========================  ======================================
parameter  default  supported range             meaning
=========  =======  ==========================  ======================================
NSEC       4        1 .. 8                      sections built
BIN        16       2 .. BDATA                  input sample width, signed, [-1, 1)
BCOEFF     18       4 .. 24                     coefficient width, signed, [-2, 2)
BDATA      24       8 .. 32                     section input, output and history width
BACC       48       BDATA+BCOEFF+2 .. 64        accumulator width, signed
BOUT       16       2 .. BDATA                  output sample width, signed, [-1, 1)
L          1        1 .. NSEC                   MAC engines
=========  =======  ==========================  ======================================

Derived values (``rtl/bq/bq_params.vh``):

============  =======================================  ========  =========
name          value                                    defaults  NSEC = 3,
                                                                 L = 2
============  =======================================  ========  =========
GMAX          ceil(NSEC/L): sections per engine,       4         2
              most
SW            s_axis_tdata width, 8*ceil(BIN/8)        16        16
MW            m_axis_tdata width, 8*ceil(BOUT/8)       16        16
SHW           SHIFT field width, ceil(log2 BACC)       6         6
F             coefficient fraction bits, BCOEFF-2      16        16
SHIFT reset   BCOEFF-2 (unity scale)                   16        16
G             ceil(SECTIONS/L), active sections per    4         2
              engine (run time, SECTIONS active)
frame         5*G cycles: one output per frame at      20        10
              full load
latency       5*SECTIONS + 8 cycles                    28        23
============  =======================================  ========  =========

State arrays, all flops: shadow coefficients NSEC*5*BCOEFF bits, active
coefficients L*GMAX*5*BCOEFF bits, each engine's history 2*(GMAX+1)*BDATA
bits. The largest legal set (NSEC = 8, BCOEFF = 24, BDATA = 32) needs 960,
960 (1,080 at L = 3, 1,200 at L = 5, 1,440 at L = 6, 1,680 at L = 7) and
576 bits, inside the 4,096-bit limit per array; the check exists all the
same.

Illegal combinations stop elaboration. Verilog-2005 has no elaboration-time
error task, so ``bq_top`` instantiates, inside a generate branch, a module
that does not exist and whose name states the broken rule. Verilator, slang,
Yosys and Icarus all stop with that name in the message.

==========================================  ===================================================
condition                                   missing module that stops elaboration
==========================================  ===================================================
NSEC < 1 or NSEC > 8                        ``bq_illegal_nsec_out_of_range``
L < 1                                       ``bq_illegal_l_out_of_range``
L > NSEC                                    ``bq_illegal_l_greater_than_nsec``
BDATA < 8 or BDATA > 32                     ``bq_illegal_bdata_out_of_range``
BIN < 2 or BIN > BDATA                      ``bq_illegal_bin_out_of_range``
BCOEFF < 4 or BCOEFF > 24                   ``bq_illegal_bcoeff_out_of_range``
BACC < BDATA + BCOEFF + 2                   ``bq_illegal_bacc_below_bdata_plus_bcoeff_plus_2``
BACC > 64                                   ``bq_illegal_bacc_out_of_range``
BOUT < 2 or BOUT > BDATA                    ``bq_illegal_bout_out_of_range``
a state array over 4,096 bits               ``bq_illegal_state_array_over_4096_bits``
==========================================  ===================================================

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

All values are two's complement integers. Data words (section inputs,
outputs, history) are BDATA bits with the input's [-1, 1) alignment, BDATA-1
fraction bits. The input enters shifted left:

.. math::

   x_0(n) = x(n) \cdot 2^{BDATA-BIN}

Coefficients are BCOEFF bits with two integer bits, range [-2, 2), F =
BCOEFF-2 fraction bits (1.0 = 2^F). The a coefficients are stored as
scipy's sos rows give them (a0 = 1 implied). Section s (0-based) computes,
exactly:

.. math::

   acc_s(n) = b_0 x_s(n) + b_1 x_s(n-1) + b_2 x_s(n-2) - a_1 y_s(n-1) - a_2 y_s(n-2)

   y_s(n) = \mathrm{sat}_{BDATA}\left( (acc_s(n) + 2^{SHIFT_s-1}) \gg SHIFT_s \right)
   \quad (SHIFT_s > 0), \qquad \mathrm{sat}_{BDATA}(acc_s(n)) \quad (SHIFT_s = 0)

   x_{s+1}(n) = y_s(n), \qquad
   y(n) = \mathrm{sat}_{BOUT}\left( (y_{S-1}(n) + 2^{D-1}) \gg D \right), \quad D = BDATA - BOUT

with S = SECTIONS; for D = 0 the output is y_(S-1)(n) itself. ``>>`` is an
arithmetic shift, so rounding is half up (ties toward plus infinity). ``sat``
clamps to [-2^(W-1), 2^(W-1)-1]. Every history value (x_s and y_s at n-1 and
n-2) is zero after reset.

No wrap anywhere. A product is at most 2^(BDATA+BCOEFF-2) in magnitude, so
five of them stay below 2^(BDATA+BCOEFF+1) and fit in BDATA+BCOEFF+2 <= BACC
signed bits. The engine adds the rounding constant 2^(SHIFT-1) into the
accumulator with the first product, in an accumulator one bit wider than
BACC (BACC+1 bits): the sum (acc + constant) is the same integer, it cannot
wrap, and the round stage is left with the shift and the saturation. Every
saturation (any section, the output) sets the sticky STATUS.SAT.

SHIFT_s = F gives unity scale: the stored integers are the coefficients
times 2^F. Since the same shift divides the feedback terms, SHIFT_s is the
scale of all five coefficients of the section (its implied a0 is 2^SHIFT_s),
not an output gain alone: SHIFT_s = F + k reads them in [-2^(1-k), 2^(1-k))
with k more fraction bits (k < 0: fewer fraction bits, a wider range). The
section's feedback coefficients are therefore a1 = A1 / 2^SHIFT_s and a2 =
A2 / 2^SHIFT_s, and the commit check (below) tests the poles at exactly
that scale, each section at its own SHIFT: it is exact at every SHIFT.
SHIFT ranges over 0 .. BACC-1.

Worked numbers at the defaults (BIN = 16, BCOEFF = 18, BDATA = 24, BACC =
48, BOUT = 16, F = 16):

* x = 0x4000 (0.5) enters as 0x400000; b0 = 0x10000 (1.0), every other
  coefficient 0, SHIFT = 16: acc = 2^22 * 2^16, y_0 = 2^22 (0.5);
* b0 = -2^17 (-2.0) on x_0 = -2^23 (-1.0): acc = 2^40, shifted 2^24, which
  saturates to 2^23-1 and sets SAT;
* acc = 3 * 2^15 with SHIFT = 16 is 1.5 LSB and rounds to 2; acc = -3 * 2^15
  rounds to -1;
* y_(S-1) = 0x000080 (128) to BOUT = 16 (D = 8) is 0.5 output LSB and rounds
  to 1; 0xFFFF80 (-128) rounds to 0; 0x7FFF80 rounds to 0x8000 and saturates
  to 0x7FFF.

Schedule
========

Slots and frames
----------------

An engine issues one product per cycle. A section takes five consecutive
slots, always in this order, the operand that the previous section or the
previous sample has just produced last:

====  ===========  =========================  =======================
slot  coefficient  data operand               from
====  ===========  =========================  =======================
0     b2           x_s(n-2)                   history
1     b1           x_s(n-1)                   history
2     a2           y_s(n-2)                   history
3     a1           y_s(n-1)                   history, or forwarded
4     b0           x_s(n)                     input, or forwarded
====  ===========  =========================  =======================

With SECTIONS = S active, the cascade uses G = ceil(S/L) sections per engine:
engine e owns the active sections e*G .. min(S, (e+1)*G)-1; engines with no
section (e*G >= S) are held. A frame is one pass of an engine over its
sections for one sample: 5 slots per section, back to back, G sections at
most, so 5*G cycles. Every used engine but possibly the last has exactly G
sections. When SECTIONS changes, the sections are redistributed on the
swap (the active bank keeps each engine's group in its own slots), so the
output interval is always 5 * ceil(S/L) cycles, S = 1 and S < NSEC
included.

Engine 0 starts a frame when a sample is admitted from the input buffer;
engine e+1 starts its frame for the same sample on the cycle after engine e
issues the last slot of its frame. With no bubble at full load, engine e
works on sample n while engine e+1 works on sample n-1.

Worked tables
-------------

Cycle 0 is the cycle in which slot 0 of sample n is in the issue register
(``_s1``); "slot.section" is the slot in the issue register; "y" marks the
cycle in which that section output sits in the engine's output register
(``eng_y_s6``), five cycles after its b0 slot. Full load: the next sample
waits in the input buffer.

NSEC = 4, L = 1 (SECTIONS = 4, G = 4, one output every 20 cycles)::

   cycle  issue (s1)  y (s6)      cycle  issue (s1)  y (s6)
   0      b2.0                    13     a1.2
   1      b1.0                    14     b0.2        y1(n)
   2      a2.0                    15     b2.3
   3      a1.0                    16     b1.3
   4      b0.0                    17     a2.3
   5      b2.1                    18     a1.3
   6      b1.1                    19     b0.3        y2(n)
   7      a2.1                    20     b2.0 n+1
   8      a1.1                    21     b1.0 n+1
   9      b0.1        y0(n)       22     a2.0 n+1
   10     b2.2                    23     a1.0 n+1
   11     b1.2                    24     b0.0 n+1    y3(n) = output
   12     a2.2                    25     b2.1 n+1

Section s+1's b0 slot (cycles 9, 14, 19) takes y_s(n) in the cycle it sits
in ``eng_y_s6``. Section s's own y_s(n) is the a1 operand of its next visit
20 cycles later, long after it has been written to history.

NSEC = 3, L = 2 (G = 2: engine 0 sections 0 and 1, engine 1 section 2,
one output every 10 cycles)::

   cycle  engine 0 s1  engine 0 s6  engine 1 s1  engine 1 s6
   0      b2.0 n
   4      b0.0 n
   5      b2.1 n
   9      b0.1 n       y0(n)
   10     b2.0 n+1                  b2.2 n
   13     a1.0 n+1                  a1.2 n
   14     b0.0 n+1     y1(n)        b0.2 n
   15     b2.1 n+1                  --
   19     b0.1 n+1     y0(n+1)      --           y2(n) = output
   20     b2.0 n+2                  b2.2 n+1
   24     b0.0 n+2     y1(n+1)      b0.2 n+1

Engine 1 starts its frame for sample n at cycle 10, the cycle after engine 0
issued b0.1 of sample n, and its b0 slot at cycle 14 takes y1(n) from engine
0's output register in that same cycle. Engine 1 has one section in a
10-cycle frame: it issues slots 0..4 and is idle (held) for the other five.

SECTIONS = 1, L = 1 (G = 1, one output every 5 cycles), by stage:

============  ========  ========  ========  ========  ========  =============
cycle         s1        s2        s3        s4        s5        s6
============  ========  ========  ========  ========  ========  =============
4             b0 n      a1 n      a2 n      b1 n      b2 n
5             b2 n+1    b0 n      a1 n      a2 n      b1 n
6             b1 n+1    b2 n+1    b0 n      a1 n      a2 n
7             a2 n+1    b1 n+1    b2 n+1    b0 n      a1 n
8             a1 n+1    a2 n+1    b1 n+1    b2 n+1    b0 n
9             b0 n+1    a1 n+1    a2 n+1    b1 n+1    b2 n+1    y(n)
10            b2 n+2    b0 n+1    a1 n+1    a2 n+1    b1 n+1    y(n)
============  ========  ========  ========  ========  ========  =============

In cycle 9 the a1 slot of sample n+1 is in s2 and its multiplier takes y(n)
straight from ``eng_y_s6`` (the forward path below); in cycle 7 the a2 slot
of sample n+1 loaded y(n-1), which history still holds (it is overwritten at
the end of cycle 9).

Loop timing
-----------

The engine pipeline (see `Pipeline`_) from the issue of a slot to the
rounded section output:

=============  =====  ==============================================
stage          cycle  work
=============  =====  ==============================================
s1 issue       c      b0 slot of section s, sample n, issued
s2 operand     c+1    data word and coefficient in operand registers
s3, s4         c+2,   multiply in two stages (partial products, sum)
multiply       c+3
s5 accumulate  c+4    acc_s(n) complete
s6 round       c+5    y_s(n) in ``eng_y_s6`` (rounded, saturated)
=============  =====  ==============================================

So the issue-to-forward latency is 5 cycles: y_s(n) is usable in cycle c+5.
A consumer slot issued at cycle c+d can take it in two ways:

* into its operand register at the end of its s1 cycle, c+d: needs
  c+5 <= c+d, d >= 5;
* through the forward multiplexer at the multiplier input, in its s2 cycle,
  c+d+1 (its operand register then holds only a "forwarded" flag): needs
  c+5 <= c+d+1, d >= 4.

History is written at the end of cycle c+5; a history read by a slot issued
at c+d sees the new value if and only if d >= 6.

==================================  ========================  ===============  =========
consumer of y_s(n)                  distance d (full load)    path             slack
==================================  ========================  ===============  =========
b0 of section s+1, same engine      5                         operand reg.     0
b0 of the next engine's first       5 (frame start at         operand reg.     0
section (L > 1)                     c+1, b0 at c+5)
b1, b2 of section s+1 (y_s(n-1),    1, 2 (old values)         history,         4, 3
y_s(n-2))                                                     pre-write
a1 of section s, sample n+1,        4                         forward mux      0
G = 1 (SECTIONS <= L)
a2 of section s, sample n+1, G = 1  3 (reads y_s(n-1))        history,         2
                                                              pre-write
a1 of section s, sample n+1,        5G - 1 >= 9               history          >= 3
G >= 2
a2 of section s, sample n+1,        5G - 2 >= 8 (y_s(n-1))    history          >= 2
G >= 2
==================================  ========================  ===============  =========

The tightest loop is SECTIONS <= L (G = 1, in particular NSEC = 1 or L =
NSEC), where the a1 slot of sample n+1 comes 4 slots after the b0 slot of
sample n: 4 = 1 (operand) + 2 (multiply) + 1 (accumulate) + 1 (round) - 1
(the forward into the multiplier input saves the operand register). It meets
the budget with no idle slot, in the contract's slot order.

When samples arrive slower than the frame rate, the distance d of the next
sample's a2 and a1 slots grows. For G = 1 the engine therefore decides at
the operand stage, from its own pipeline: if a b0 slot whose result will be
written to history is still in s2..s6 (d <= 5), the a2 slot takes history
word y(n-1) not yet overwritten, and the a1 slot takes the forward path
(``eng_y_s6`` holds y_s(n) from cycle c+5 until the next b0 result, at least
5 cycles after the a1 slot's multiply); otherwise (d >= 6) both read history
as usual. For G >= 2 this case cannot occur. A stall freezes every stage, so
stalls never change d.

Pipeline
========

=============  ======================================  ======================================  ========
stage          work                                    registers and their load condition      suffix
=============  ======================================  ======================================  ========
input          2-entry s_axis buffer                   entry data: on a push, or when a pop    --
                                                       moves the second entry forward
issue          admit (engine 0 frame start), next      slot counters: on an issued slot;       _s0,
               slot per engine, frame chaining         issued slot: on issue; admitted         _s1
                                                       sample (x(n) aligned to BDATA): on
                                                       admission
operand        data select (history, input, own        data, coefficient, shift, flags: on     _s2
               output), coefficient and shift from     advance with a valid slot
               the active bank
multiply 1     forward mux, x * b_low and x * b_high   two partial products: on advance and    _s3
                                                       valid
multiply 2     b_high part * 2^h + b_low part          product: on advance and valid           _s4
accumulate     slot 0: 2^(SHIFT-1) +/- p; later        accumulator (BACC+1 bits): on advance   _s5
               slots: acc +/- p (- for a2, a1)         and valid
section round  arithmetic shift by SHIFT, saturate     y: on advance with a valid b0 slot;     _s6
               to BDATA; history written at the end    SAT flag: on advance; history: on the
                                                       y leaving s6
output round   BDATA to BOUT, round half up,           result: on advance with a final         _s7
               saturate                                section output; SAT flag: on advance
output         2-entry m_axis buffer                   entry data: on a push, or when a pop    --
                                                       moves the second entry forward
=============  ======================================  ======================================  ========

The multiply is split on the coefficient: b = b_high * 2^h + b_low with h =
floor(BCOEFF/2) and b_low unsigned, so stage s3 holds two multiplies of at
most 32 x 12 bits side by side and stage s4 one BDATA+BCOEFF-bit add. The
widest stages at the widest set (BDATA = 32, BCOEFF = 24, BACC = 64) are s3
(one 32 x 12 multiply behind a 2:1 multiplexer), s5 (one 65-bit add behind a
2:1 multiplexer) and s6 (a 65-bit barrel shift and a saturation compare):
at most one multiply or one accumulator-wide add per stage. The commit
check's walk (see `Commit check and swap`_) is shorter still: a section
multiplexer and a SHIFT decoder, then two adds of at most 27 bits.

Operand selection (engine, slot in s1, section j of the engine's group;
history h1_j = y_j(n-1), h2_j = y_j(n-2) of the sample being processed, and
for j = 0 the engine input history xin1, xin2):

====  ==================================  ================================================
slot  j = 0                               j > 0
====  ==================================  ================================================
b2    xin2                                h2 of section j-1
b1    xin1                                h1 of section j-1
a2    h2_j (h1_j while G = 1 and a b0 is  h2_j
      in s2..s6)
a1    h1_j (forwarded ``eng_y_s6`` while  h1_j
      G = 1 and a b0 is in s2..s6)
b0    engine input: x(n) for engine 0,    ``eng_y_s6`` (y_(j-1)(n), same engine)
      ``eng_y_s6`` of engine e-1 else
====  ==================================  ================================================

The x history of section j > 0 is the y history of section j-1 of the same
engine (x_(j+1) = y_j), so an engine stores 2 words per section plus 2 for
its input. The input history shifts (xin2 = xin1, xin1 = input) when the b0
slot of section 0 loads its operand; section j's history shifts (h2 = h1,
h1 = y) when its y leaves s6.

Latency
-------

Counting rising edges of ``aclk``: when x(n) is accepted on s_axis at edge
a, the engine is idle and m_axis_tready is high, y(n) is accepted on m_axis
at edge a + 5*S + 8, S = SECTIONS (active):

=============  ==================================================
edge           event
=============  ==================================================
a              x(n) into the input buffer
a+1            admitted: slot 0 of section 0 issues on engine 0
a+5*S          the b0 slot of the last section issues
a+5*S+5        y_(S-1)(n) into ``eng_y_s6``
a+5*S+6        output round: into ``out_res_s7``
a+5*S+7        into the output buffer, m_axis_tvalid rises
a+5*S+8        m_axis handshake
=============  ==================================================

The latency does not depend on L: engine e starts the sample 5*G cycles after
engine e-1, and the sections before the last one take 5 slots each. At the
defaults it is 28 cycles (93.3 ns at 300 MHz); SECTIONS = 1 gives 13. It is
the same for every output as long as samples arrive no faster than one per
frame and m_axis is ready; at full load a sample also waits in the input
buffer for the previous frame of engine 0.

Flow control
============

``advance`` is a function of registered state only::

   advance = !(out_res_valid_s7 && output buffer full)

When ``advance`` is high the output round stage's result (if any) moves into
the output buffer and every stage of every engine and of the sequencer moves
on; when it is low everything holds: slot counters, issued slots, operand,
product, accumulator and output registers, history writes. A stall therefore
changes no distance between producer and consumer. The input buffer keeps
accepting samples while the engines are frozen until both its entries are
full, then drops ``s_axis_tready``: m_axis backpressure stalls s_axis and no
sample is dropped or duplicated. Outputs leave in input order. A frame that
has started always completes, and so does every later engine's frame for
that sample.

Register map
============

The register window is 4 KiB (12 address bits). Registers are 32 bits;
address bits 1:0 are ignored, so a register is selected by bits 11:2.

===============  ===========  ========  ===========  ==========================================
offset           name         access    reset        fields
===============  ===========  ========  ===========  ==========================================
0x000            STATUS       R, W1C    0x0          bit 0 BUSY (RO), bit 1 REJECTED (RO),
                                                     bit 2 SAT (sticky, write 1 to clear)
0x004            COMMIT       W         --           bit 0 START; reads as 0
0x008            SECTIONS     RW        NSEC         bits 3:0 shadow SECTIONS, 1 .. NSEC
0x040 + 4s       SHIFT[s]     RW        BCOEFF-2     bits SHW-1:0 shadow SHIFT of section s,
s = 0..NSEC-1                                        0 .. BACC-1
0x100 + 32s +    COEFF[s][c]  RW        0x0          bits BCOEFF-1:0 shadow coefficient, signed,
4c, c = 0..4                                         reads sign-extended; c = 0 b0, 1 b1, 2 b2,
                                                     3 a1, 4 a2
===============  ===========  ========  ===========  ==========================================

* BUSY is set from the write that starts a commit until the swap or the
  rejection; a read of STATUS strobed in the cycle after that write executes
  (BVALID rises) already sees BUSY = 1.
* REJECTED holds the verdict of the last completed check: set when a set is
  rejected, cleared when an accepted set swaps in. It keeps its value while
  a new check runs.
* SAT is set by any saturation in a section round or the output round, and
  by nothing else, once per saturated value: on the edge with ``advance``
  high that moves the value out of ``_s6`` (section round) or ``_s7``
  (output round); while a stall holds it there it sets nothing. A STATUS
  write with byte 0 strobed and bit 2 set clears SAT. A saturated value
  that leaves on the edge at which the clearing write executes wins: SAT
  stays 1.
  Bits 0 and 1 ignore writes; STATUS writes are accepted (OKAY), also while
  BUSY.
* Unused bits read as 0 and are ignored on write.
* Timing (``dsp_axil_slave`` with OUTSTANDING = 2): a write executes on the
  edge that ends its register-port strobe, and BVALID rises on that edge;
  with the slave idle that is the edge after the AW and W handshakes (the
  later of the two). A read is answered from the register state in the cycle
  after its AR handshake (idle slave), and RDATA and RVALID load on the next
  edge. One further write and one further read may be accepted and wait
  while the previous one awaits its response.
* COEFF, SHIFT and SECTIONS are the shadow bank. They take effect only with
  the next accepted commit. The active bank is not readable.

Error responses
---------------

=====================================================  =========================================
event                                                  response
=====================================================  =========================================
read or write of an unmapped offset (0x00C..0x03F,     SLVERR; nothing changes; read data 0
0x040+4*NSEC..0x0FF, 0x100+32s+4c with c = 5..7,
0x100+32*NSEC and above)
write to COMMIT, SECTIONS, SHIFT or COEFF while BUSY   SLVERR; nothing changes
SECTIONS written with a field value 0 or above NSEC    SLVERR; SECTIONS unchanged
SHIFT written with a field value above BACC-1          SLVERR; SHIFT unchanged
commit of an unstable set                              OKAY; the check rejects it; REJECTED = 1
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
coefficient, SECTIONS or SHIFT field) with the strobed bytes replaced; the
range checks apply to the merged field. COMMIT reads as 0 with OKAY. There
is no read-only register: STATUS takes W1C writes.

Commit check and swap
=====================

::

          reset
            |
            v
   +------> IDLE ----- COMMIT.START written (OKAY) -----> CHECK
   |         ^                                              |  walk sections
   |         |                                              |  0 .. SECTIONS-1 of the
   |         +---- an unstable section: REJECTED = 1 -------+  shadow, one a cycle
   |                                                        |
   |                                                        | every section stable
   |                                                        v
   +---- swap at an output boundary: REJECTED = 0 ---- SWAP_PENDING

With A1, A2 the signed integer fields of the shadow a1 and a2 of section s
and SHIFT_s its shadow SHIFT, the section's feedback coefficients are a1 =
A1 / 2^SHIFT_s and a2 = A2 / 2^SHIFT_s (see `Arithmetic`_), and the section
is stable if and only if

.. math::

   |A_2| < 2^{SHIFT_s} \quad\text{and}\quad |A_1| < 2^{SHIFT_s} + A_2

the second-order stability triangle abs(a2) < 1, abs(a1) < 1 + a2 multiplied
through by 2^SHIFT_s, in exact integers: no multiplier, no shifter and no
rounding. Only the shadow sections below the shadow SECTIONS are checked,
each at its own SHIFT; the others are copied but never used. The b
coefficients are not checked. SHIFT_s = 0 accepts only A1 = A2 = 0 (a
section without feedback); SHIFT_s = F is the unity scale.

The scale is clamped, exactly. A1 and A2 are BCOEFF-bit integers, so
abs(A1), abs(A2) <= 2^(BCOEFF-1). From SHIFT_s = BCOEFF + 1 on, abs(A2) <
2^SHIFT_s and 2^SHIFT_s + A2 >= 2^(BCOEFF+1) - 2^(BCOEFF-1) > abs(A1): every
stored pair is stable (abs(a1), abs(a2) <= 1/4). The check therefore uses P
= 2^min(SHIFT_s, BCOEFF+1), which gives the same verdict as 2^SHIFT_s for
every SHIFT in 0 .. BACC-1, and compares in BCOEFF+3 signed bits (P + A2 <
2^(BCOEFF+2)). One below the clamp, at SHIFT_s = BCOEFF, the pair A1 = A2 =
-2^(BCOEFF-1) is still rejected (abs(A1) = 2^SHIFT_s + A2).

At the defaults (F = 16, coefficients -131072 .. 131071):

=======  ============  ======================  ======================
SHIFT    A2            A1 accepted             first A1 rejected
=======  ============  ======================  ======================
16 (F)   65535         -131070 .. 131070       131071, -131071
16       0             -65535 .. 65535         65536, -65536
16       -65535        0                       1, -1
16       65536         none (A2 rejected)      --
16       -65536        none (A2 rejected)      --
15       32767         -65534 .. 65534         65535, -65535
15       32768         none (A2 rejected)      --
17       0             -131071 .. 131071       -131072
17       131071        every value             --
18       -131072       -131071 .. 131071       -131072
19..47   any           every value             --
0        0             0                       1, -1
0        not 0         none (A2 rejected)      --
=======  ============  ======================  ======================

The walk takes SECTIONS + 2 cycles in CHECK: one cycle selects a section's
a1, a2 and SHIFT and decodes the SHIFT, the next compares. A rejected set
keeps BUSY for SECTIONS + 3 cycles after the COMMIT write executes, an
accepted one at least one cycle more until its swap. The check also
computes G = ceil(SECTIONS/L) of the shadow set.

The two stages of the walk, within the timing rule:

==========  ==================================================  ===================
stage       work                                                registers
==========  ==================================================  ===================
select      NSEC-way multiplexer on the registered index for    a1, a2 (BCOEFF
            a1, a2 and SHIFT; SHIFT decoded into the one-hot    bits each), P
            P (bit k for SHIFT = k, k <= BCOEFF, the top bit    (BCOEFF+2 bits,
            for SHIFT >= BCOEFF+1): comparisons of SHW bits     one-hot): on
            with constants, no shifter                          select
compare     abs(A1) and P + A2 side by side, then abs(A1) <     any-unstable flag
            P + A2; -P < A2 < P alongside: two adds of          and the walk
            BCOEFF+3 bits (at most 27) in series                control
==========  ==================================================  ===================

Swap
----

The swap copies the shadow coefficients, SHIFT values and SECTIONS into the
active bank in one cycle, section s into engine floor(s/G) slot s mod G of
the new G. It happens on an edge at which ``advance`` is high and every
engine is between frames (no frame in progress and none about to start from
the previous engine): an output boundary. The in-flight tails (the last b0
slots still in s2..s7) carry their own shift and coefficients and finish
with the old set.

* L = 1, or only one engine used: every frame boundary of engine 0 is an
  output boundary, so the swap waits at most one frame (5*G cycles) plus
  stalls, and the stream loses no cycle.
* More than one engine used: while SWAP_PENDING, engine 0 admits no new
  sample until the cascade has drained (every later engine has finished the
  samples it holds); the swap edge is also the edge on which the next sample
  can be admitted. This costs one gap of at most (E-1)*5*G cycles per
  accepted commit at full load, E the number of engines used before the
  swap. Without it a sample could meet the old set in one engine and the new
  one in the next.

An output uses the new set if and only if its sample is admitted (engine 0
issues its slot 0) on or after the swap edge. If the swap changes SECTIONS,
every section's history (every engine's input history included) is cleared
to zero on the swap edge, and the in-flight tails of the old set no longer
write history; otherwise every history word is kept.

A scoreboard can bound the switch point s (the index of the first output
with the new set) from port events:

* let c_w be the number of samples accepted on s_axis up to and including
  the edge at which BVALID rises for the COMMIT write; at most two of them
  (the input buffer) can still wait for admission at the swap, so
  s >= c_w - 2 (with BREADY high, the B handshake is one edge later and the
  same bound holds, since the swap comes at least SECTIONS + 4 edges after
  BVALID rises);
* let c_r be the number of samples accepted before the edge that starts the
  read strobe of the first STATUS read whose AR handshake is later than that
  BVALID edge and that returns BUSY = 0: the edge one cycle before its
  RVALID rises, which is the edge of its AR handshake when no other read is
  in flight. The swap lies at or before that edge, and every sample accepted
  on that edge or later is admitted after it, so s <= c_r.

While m_axis is stalled with a full pipeline ``advance`` stays low, so the
swap waits and BUSY stays set until the stall ends.

Shadow lock
-----------

From the write that starts a commit until BUSY clears, the shadow is locked:
a write to COEFF, SHIFT, SECTIONS or COMMIT gets SLVERR and changes nothing.
Reads are always allowed, and so are STATUS writes. The shadow therefore
holds exactly the set that was checked when it is copied.

Reset
=====

``aresetn`` clears, asynchronously, every control register, all history (all
zero), both coefficient banks (all zero), both SHIFT banks (BCOEFF-2) and
both SECTIONS registers (NSEC). Every sample in flight is discarded and both
stream outputs go idle. De-assertion passes through ``dsp_reset_sync``: the
internal reset releases on the second rising edge after ``aresetn`` rises,
and the ready outputs (s_axis_tready, s_axil_awready, s_axil_wready,
s_axil_arready) rise later. A handshake offered earlier is simply not taken.

Power
=====

Every datapath register loads only with valid data: the admitted-sample
register on admission, operand and pipeline registers on advance with a
valid slot behind them, history on its write, the active bank on a swap
(and history on a clearing swap). With s_axis idle and the pipeline drained
no register changes. Sections past SECTIONS are never issued and their
history and operand paths stay still; an engine with no section never
starts a frame; a ragged last engine issues only its own sections' slots and
holds for the rest of its frame. Datapath registers (operands, products,
accumulators, results, buffer entries, admitted sample) have no reset;
every control register, the history and both banks are reset. Clock gating
cells are not used; the load enables are written so that a flow can turn
them into gates.

Units and their interfaces
==========================

Each unit is one module in ``rtl/bq/``. The units that take the block
parameters take all seven (NSEC, BIN, BCOEFF, BDATA, BACC, BOUT, L) and
include ``bq_params.vh``; flat vectors hold engine e (or section s) at bits
``[e*W +: W]``. Names are prefixed by the driving unit: ``regs_``, ``cc_``,
``bank_``, ``seq_``, ``eng_``, ``out_``, ``inbuf_``, ``outbuf_``. GW =
max(1, ceil(log2 GMAX)) is the width of a section index inside an engine;
counts (SECTIONS, G) are 4 bits.

bq_top
   Ports and parameters, the elaboration checks, ``dsp_reset_sync``, the
   input and output ``dsp_skid_buf`` and the wiring; no logic of its own.

bq_regs
   The AXI4-Lite ports through ``dsp_axil_slave``; ``cc_busy``,
   ``cc_rejected``, ``eng_sat[L]`` and ``out_sat`` (saturation events, one
   cycle each) in; ``regs_commit_start`` (one-cycle pulse from a flop, rising
   on the edge that executes the write), ``regs_shadow_coeff[NSEC*5*BCOEFF]``
   (section s, coefficient c in register order at ``[(5s+c)*BCOEFF +:
   BCOEFF]``), ``regs_shadow_shift[NSEC*SHW]`` and
   ``regs_shadow_sections[4]`` out. BUSY reads ``cc_busy |
   regs_commit_start``; the shadow is locked under the same condition.

bq_commit_check
   ``regs_commit_start``, ``regs_shadow_coeff``, ``regs_shadow_shift``
   (the SHIFT of each shadow section, the scale its check uses),
   ``regs_shadow_sections``, ``seq_swap_ok`` in; ``cc_busy`` (state not IDLE), ``cc_rejected``,
   ``cc_pending`` (SWAP_PENDING), ``cc_swap`` (= SWAP_PENDING and
   ``seq_swap_ok``: the cycle whose edge copies the shadow) and
   ``cc_group[4]`` (G of the shadow set) out.

bq_coeff_bank
   The shadow bank, ``cc_group`` and ``cc_swap`` in; the engines' issued
   slots ``seq_sec_s1[L*GW]`` and ``seq_slot_s1[L*3]`` in. Out: per engine
   the coefficient ``bank_coeff_s1[L*BCOEFF]`` and shift
   ``bank_shift_s1[L*SHW]`` of its issued slot (multiplexers on the
   registered slot), ``bank_g1`` (G = 1), ``bank_eng_used[L]``,
   ``bank_eng_last_sec[L*GW]`` (the engine's last active section),
   ``bank_eng_final[L]`` (the last used engine), ``bank_sections[4]``,
   ``bank_group[4]`` and ``bank_hist_clear`` (``cc_swap`` with a SECTIONS
   change).

bq_seq
   ``inbuf_valid``, ``inbuf_data[BIN]``, ``out_res_valid_s7``,
   ``outbuf_ready``, ``cc_pending``, ``bank_eng_used``,
   ``bank_eng_last_sec``, ``bank_eng_final`` in. Out: ``seq_advance``,
   ``seq_admit`` (pops the input buffer), ``seq_swap_ok``, ``seq_x_s1[BDATA]``
   (the admitted sample, aligned), and per engine ``seq_valid_s1``,
   ``seq_sec_s1``, ``seq_slot_s1`` (0 b2, 1 b1, 2 a2, 3 a1, 4 b0),
   ``seq_final_s1`` (the slot belongs to the cascade's last section: high
   on every slot of that section, b2 to b0, of the last used engine; decoded
   from the registered slot's section and ``bank_eng_final``,
   ``bank_eng_last_sec``, as the coefficient is looked up in the active
   bank, so a slot issued on the swap edge is judged by the set it runs
   with).
   Inside, per engine, ``seq_sec_s0`` and ``seq_slot_s0`` (the slot to
   issue next; both 0 between frames) and ``seq_last_s1`` (the issued slot
   ends the frame).

bq_engine (L instances, ``g_engine[e].u_engine``)
   ``seq_advance``, the engine's issued slot, ``bank_coeff_s1``,
   ``bank_shift_s1``, ``bank_g1``, ``bank_hist_clear`` and ``chain_x`` (the
   engine input: ``seq_x_s1`` for engine 0, ``eng_y_s6`` of engine e-1 for
   the others) in; ``eng_y_s6[BDATA]``, ``eng_final_s6`` (the final section
   output is in ``eng_y_s6``: the result of a b0 slot whose ``seq_final_s1``
   was high; the flag of the section's other slots flags nothing) and
   ``eng_sat`` (a saturating result leaves
   s6) out. Holds the operand, multiplier, accumulator, round stages and the
   history of its sections.

bq_out
   ``seq_advance``, ``eng_final_s6[L]``, ``eng_y_s6[L*BDATA]`` in;
   ``out_res_valid_s7``, ``out_res_data_s7[MW]`` (sign-extended) and
   ``out_sat`` out.

Observation points
------------------

The top-level testbench may read ``u_seq.seq_advance``, ``u_seq.seq_admit``,
``u_commit_check.cc_swap``, ``u_coeff_bank.bank_sections``,
``u_coeff_bank.bank_group`` and, per engine, ``u_seq.seq_valid_s1``,
``u_seq.seq_slot_s1`` and ``u_seq.seq_sec_s1``.

Assertions
==========

The checkers in ``rtl/bq/checkers/`` are SystemVerilog modules bound to the
units; they are never in the synthesis file list and run, with
``--assert``, in every Verilator test. The table names the
main properties of each checker; the properties proved without a bound, each
also a concurrent assertion of its unit's checker, are listed in
"dovetail-fir: biquad IIR cascade, formal proofs".

=====================  ============================================================
checker (bound to)     properties
=====================  ============================================================
dsp_axis_chk           VALID held until the handshake; DATA stable while VALID and
(both stream ports)    not READY; VALID and READY never unknown out of reset
dsp_axil_chk           per channel: VALID held until READY, payload stable while
(bq_regs)              held; B only after AW and W, R only after AR; at most two
                       writes and two reads in flight; RESP only OKAY or SLVERR
bq_regs_chk            shadow changes only by an accepted write and never while
                       BUSY; commit start only when not BUSY; SAT falls only on a
                       W1C write and rises only on a saturation event
bq_commit_check_chk    swap only while SWAP_PENDING and ``seq_swap_ok``; busy while a
                       check or a swap is pending; rejected changes only at the end
                       of a check or on a swap; the verdict is the triangle at each
                       checked section's SHIFT, recomputed at full width without the
                       clamp; the walk takes SECTIONS + 2 cycles; the group is
                       ceil(SECTIONS/L)
bq_coeff_bank_chk      active set changes only on a swap; history clear only on a
                       swap that changes SECTIONS
bq_seq_chk             per engine the issued slots run b2 b1 a2 a1 b0 and sections
                       0.. last in order; a frame starts only at slot 0; swap_ok
                       only with advance and every engine between frames;
                       admission only at a frame boundary of engine 0 and only with
                       advance; nothing issues while advance is low; the final flag
                       exactly on the slots of the last section of the last used
                       engine, and its b0 slot ends the frame
bq_engine_chk          pipeline registers hold without their load condition;
                       history changes only on a write or a clear; the forward path
                       is used only with G = 1 on an a1 slot
bq_out_chk             result and valid hold while advance is low; the result is
                       the rounded, saturated final section output
bq_top_chk             outputs never outnumber inputs; samples in the block never
                       exceed the input buffer plus one per engine plus the output
                       path; the swap only at an output boundary
=====================  ============================================================

Verification
============

The tests, the parameter sets and the cover points are in ``testplan.rst``.
