=============================================
dovetail-fir: CIC decimator
=============================================

.. contents::
   :local:
   :depth: 1

Overview
========

``cic_top`` is a multi-channel Hogenauer cascaded integrator-comb (CIC)
decimator for the sigma-delta front end. ORDER integrators run at the input
rate, one sample per clock for any number of channels; at the end of every
R-th input frame the last integrator's per-channel state is taken as the
decimated sample, and ORDER combs with differential delay D run at the
output rate. The decimation ratio R is set at run time (RATE register, up
to RMAX). The comb output is shifted, rounded and saturated to BOUT bits.

.. math::

   H(z) = \left( \sum_{k=0}^{RD-1} z^{-k} \right)^{ORDER}
        = \left( \frac{1 - z^{-RD}}{1 - z^{-1}} \right)^{ORDER}

Samples arrive on an AXI4-Stream slave (NCH channels time-interleaved, TLAST
on the last channel of each frame), output frames leave on an AXI4-Stream
master with the same framing, and STATUS, CTRL, RATE and SHIFT sit behind an
AXI4-Lite slave. One clock ``aclk``; one active-low reset ``aresetn``.

::

   s_axil ==> cic_regs (dsp_axil_slave): STATUS CTRL RATE SHIFT
                 | enable, rate            ^ enabled, frame_err      | shift      ^ sat
                 v                         |                         v            |
   s_axis ==> cic_frame ==> cic_integrator x ORDER ==> cic_decim ==> cic_comb x ORDER ==> cic_round ==> dsp_skid_buf ==> m_axis
              input buffer, (NCH words each,          (snapshot of   (D x NCH words      (SHIFT,         (output buffer)
              channel and    one sample a cycle)        the last       each, decimated    round half up,
              decimation           |                    integrator,    frames only)       saturate)
              counters,            +--- state of the ---> readout          |                  |
              start/clear,              last stage          one word       |                  |
              advance  <------------------------------------- a cycle) ----+-- result held, output buffer ready

Parameters
==========

=========  =======  ===================  ================================================
parameter  default  supported range      meaning
=========  =======  ===================  ================================================
ORDER      5        1 .. 6               integrator and comb stages
D          1        1 .. 2               differential delay of the combs
RMAX       64       2 .. 4096            largest decimation ratio (RATE)
BIN        4        1 .. 16              input width, signed; 1 = one-bit modulator
                                         stream
BOUT       24       2 .. 32, <= BREG     output width, signed
NCH        1        1 .. 8               time-interleaved channels
=========  =======  ===================  ================================================

Derived values (``rtl/cic/cic_params.vh``):

============  ============================================  ========
name          value                                         defaults
============  ============================================  ========
BIN'          BIN, except 2 for BIN = 1                     4
GROWTH        ceil(ORDER * log2(RMAX * D))                  30
BREG          BIN' + GROWTH: integrator and comb width      34
SW            s_axis_tdata width, 8*ceil(BIN/8)             8
MW            m_axis_tdata width, 8*ceil(BOUT/8)            24
CW            channel index width, max(1, ceil(log2 NCH))   1
RW            RATE field width, ceil(log2(RMAX+1))          7
SHW           SHIFT field width, ceil(log2 BREG)            6
SHIFT reset   max(0, BREG - BOUT)                           10
latency       2*ORDER + 6 edges (see `Latency`_)            16
============  ============================================  ========

BREG at a few sets:

=====  ====  ===  ====  ====  ===  ======  ====  ===========
ORDER  RMAX  D    BIN   BOUT  NCH  GROWTH  BREG  SHIFT reset
=====  ====  ===  ====  ====  ===  ======  ====  ===========
5      64    1    4     24    1    30      34    10
5      64    1    1     24    1    30      32    8
5      64    2    4     24    8    35      39    15
1      2     1    1     2     1    1       3     1
3      100   1    16    16    1    20      36    20
4      100   2    1     24    4    31      33    9
6      4096  1    16    32    8    72      88    56
6      4096  2    16    32    8    78      94    62
=====  ====  ===  ====  ====  ===  ======  ====  ===========

GROWTH at elaboration
---------------------

GROWTH is the smallest g with 2^g >= (RMAX*D)^ORDER, which is exactly
ceil(ORDER * log2(RMAX*D)). (RMAX*D)^ORDER reaches 2^78, beyond the 32-bit
integers of Verilog-2005 constant arithmetic, so the constant function
``cic_growth`` never holds the power in one integer: it forms
P = (RMAX*D)^ORDER in six 16-bit limbs, each an ``integer``, by ORDER
multiplications by RMAX*D (a limb times at most 2^15 plus a carry stays below
2^31), subtracts one with a borrow chain, and returns the bit length of
P - 1 from the highest non-zero limb. The result is exact; it was compared
with Python's ``(p - 1).bit_length()`` for every legal (ORDER, RMAX, D),
6 x 4095 x 2 sets, by running the same function in a simulator.

Elaboration rules
-----------------

Illegal sets stop elaboration: ``cic_top`` instantiates, inside a generate
branch, a module that does not exist and whose name states the broken rule.
Verilator, slang, Yosys and Icarus all stop with that name in the message.

================================  ==================================================
condition                         missing module that stops elaboration
================================  ==================================================
ORDER < 1 or ORDER > 6            ``cic_illegal_order_out_of_range``
D < 1 or D > 2                    ``cic_illegal_d_out_of_range``
RMAX < 2 or RMAX > 4096           ``cic_illegal_rmax_out_of_range``
BIN < 1 or BIN > 16               ``cic_illegal_bin_out_of_range``
BOUT < 2 or BOUT > 32             ``cic_illegal_bout_out_of_range``
BOUT > BREG                       ``cic_illegal_bout_greater_than_breg``
NCH < 1 or NCH > 8                ``cic_illegal_nch_out_of_range``
D*NCH*BREG > 4096 (the largest    ``cic_illegal_state_array_over_4096_bits``
state array, a comb's delays)
================================  ==================================================

Within the ranges the largest array is a comb's delay set, 2 x 8 x 94 =
1,504 bits, so the last rule cannot fire for a legal set; it stands so that
a widened range cannot silently exceed the flop-array limit.

Ports
=====

All ports are synchronous to ``aclk``. No output depends combinationally on
an input.

==================  ====  ======  ==============================================
port                dir   width   notes
==================  ====  ======  ==============================================
aclk                in    1       the only clock
aresetn             in    1       active low, asserted asynchronously
s_axis_tvalid       in    1
s_axis_tready       out   1       from a flop (loaded with the next cycle's
                                  buffer room, RUN and ENABLE)
s_axis_tdata        in    SW      sample in bits BIN-1:0; pad bits ignored
s_axis_tlast        in    1       high on channel NCH-1
m_axis_tvalid       out   1       from a flop
m_axis_tready       in    1
m_axis_tdata        out   MW      sign-extended from BOUT bits; from flops
m_axis_tlast        out   1       high on channel NCH-1; from a flop
s_axil_*            --    --      as ``fir_top``: 12-bit byte address (bits 1:0
                                  ignored), 32-bit data, WSTRB, PROT ignored,
                                  BRESP/RRESP OKAY (00) or SLVERR (10)
==================  ====  ======  ==============================================

Arithmetic
==========

Input word. For BIN >= 2 the input word is ``s_axis_tdata[BIN-1:0]`` as a
two's-complement number. For BIN = 1 the stream is one bit per sample:
``tdata[0] = 0`` is -1 and ``1`` is +1, so the input word is -1 or +1 (BIN'
= 2 bits). The word is sign-extended to BREG bits.

Integrators and combs. Every integrator and comb register is BREG bits and
wraps modulo 2^BREG (two's complement). For channel c, with x_c(n) its n-th
sample since the enable and every state zero at the enable:

.. math::

   I_1(n) = I_1(n-1) + x_c(n), \qquad I_k(n) = I_k(n-1) + I_{k-1}(n)
   \quad (k = 2..ORDER)

The decimated sample j of channel c is the value of I_ORDER of channel c
after input frame (j+1)R - 1 (that frame's sample included). The combs run
on the decimated samples, each channel on its own:

.. math::

   C_0(j) = I_{ORDER}\left((j+1)R-1\right), \qquad
   C_k(j) = C_{k-1}(j) - C_{k-1}(j-D) \quad (k = 1..ORDER),
   \quad C_{k-1}(j) = 0 \text{ for } j < 0

v(j) = C_ORDER(j) is exact in BREG bits: the wrap of the integrators is
undone by the combs because abs(v) <= 2^(BIN'-1) (RD)^ORDER <= 2^(BREG-1)
(BIN = 1: abs(v) <= (RD)^ORDER). The exact integer reference is the convolution
of the input with ORDER boxcars of length R*D, sampled at input indices
R-1, 2R-1, ...

Output. With s the SHIFT of the output frame:

.. math::

   y = \mathrm{sat}_{BOUT}\left( (v + 2^{s-1}) \gg s \right) \quad (s > 0),
   \qquad y = \mathrm{sat}_{BOUT}(v) \quad (s = 0)

``>>`` is arithmetic, so the rounding is half up (-2.5 becomes -2, 2.5
becomes 3); the rounding add is BREG+1 bits wide and cannot wrap. ``sat``
clamps to [-2^(BOUT-1), 2^(BOUT-1)-1]; a clamped word sets STATUS.SAT one
edge after the word is shifted and saturated, also while a stall holds the
word (for the channel-0 word, edge a+6+2*ORDER of the table in `Latency`_,
with m_axis ready the edge that moves it into the output buffer).

Worked numbers at the defaults (ORDER = 5, R = RMAX = 64, D = 1, BIN = 4,
BREG = 34, BOUT = 24, SHIFT = 10): a full-scale DC input of -8 settles at
v = -8 * 64^5 = -2^33, the most negative BREG value, and y = -2^23, the most
negative output; DC +7 settles at 7 * 2^30 and y = 7 * 2^20 = 7340032. With
R = 4 the gain is 4^5 = 1024: DC +7 gives v = 7168 and y = 7.

Channels and frames
===================

Samples are time-interleaved in channel order 0..NCH-1; ``s_axis_tlast``
marks channel NCH-1. The channel counter gives each admitted sample its
channel:

* the counter starts at 0 at the enable;
* after a sample with TLAST, or a sample of channel NCH-1, it returns to 0;
  otherwise it steps by one;
* a frame ends with the sample that returns the counter to 0 (channel NCH-1,
  or an earlier TLAST);
* a sample whose TLAST differs from (channel == NCH-1) sets STATUS.FRAME_ERR
  (sticky); FRAME_ERR is set one edge after the sample's admission. No
  sample is dropped: every sample is integrated into the state of the
  channel the counter gives it. NCH = 1: every sample is a frame and must
  carry TLAST.

Per-channel state is addressed, not rotated: each integrator keeps one word
per channel and each comb D words per channel, and a sample reads and writes
the words of its own channel, selected by the registered channel index that
travels with it (``frm_chan_s1`` and its copies down the chain). A rotating
register set would present the next channel's word at a fixed tap instead.
Addressing is chosen for two reasons: an early TLAST restarts the channel
count at 0 with no dead cycle (the next sample simply addresses word 0,
where a ring would first have to turn round to channel 0), and only one
state word per stage changes per sample (a ring moves all NCH words every
sample), which is the low-power choice.

The decimation counter counts completed frames 0..R-1 from the enable. A
frame whose count is R-1 is a decimating frame: when it ends, the per-channel
state of the last integrator (all NCH channels, whether or not the frame
held a sample of each) becomes one output frame. An output frame always has
NCH words in channel order with ``m_axis_tlast`` on channel NCH-1, also
after a framing error.

Frames shortened by a TLAST error can end decimating frames closer together
than the decimator reads out (one word a cycle): the last sample of a
decimating frame is admitted at least NCH cycles after the last sample of
the previous one, and s_axis waits for the difference. With well-formed
frames (NCH samples, R >= 2) this never stalls the input.

Enable, disable and drain
=========================

CTRL.ENABLE is the request; STATUS.ENABLED says that the block accepts
samples. ``cic_frame`` runs a three-state sequence:

::

        reset
          |
          v
   +--> IDLE ---- ENABLE = 1, input buffer empty, pipeline drained ----> CLEAR
   |     ^                                                                 | one cycle: every integrator,
   |     |                                                                 | comb, the channel and decimation
   |     |                                                                 | counters cleared; RATE latched
   |     +------------ ENABLE = 0 ------------ RUN (ENABLED = 1) <---------+

* Writing ENABLE = 1 while it is 0 requests a start. When the block is
  drained the start takes the CLEAR cycle and enters RUN; from the edge that
  executes the write (BVALID rises) ENABLED rises two edges later, and
  s_axis_tready with it. Writing 1 while ENABLE is already 1 changes nothing.
* Writing ENABLE = 0 drops ENABLED and s_axis_tready on the edge that
  executes the write. ENABLED is RUN and ENABLE, so an ENABLE = 0 executed on
  the edge that ends CLEAR leaves ENABLED and s_axis_tready low. The samples
  already accepted (at most two, in the input buffer) are still integrated,
  and every output frame completed by them or already in the pipeline still
  leaves on m_axis; a partial decimating frame is abandoned. Nothing already
  computed is dropped.
* The pipeline is drained 2*ORDER + NCH + 4 advancing cycles after the last
  admission. A start requested before that (or while m_axis backpressure
  holds the pipeline) waits in IDLE, with ENABLED = 0, until it is drained;
  output words still in the output buffer may leave after the start.
* RATE is latched into the decimation counter's limit in the CLEAR cycle.
  While disabled s_axis_tready is low.

Register map
============

The register window is 4 KiB (12 address bits). Registers are 32 bits;
address bits 1:0 are ignored. Unused bits read as 0.

=========  ========  ==========  ===========  =========================================
offset     name      access      reset        fields
=========  ========  ==========  ===========  =========================================
0x000      STATUS    R, W1C      0x0          bit 0 ENABLED (RO), bit 1 SAT (sticky,
                                              W1C), bit 2 FRAME_ERR (sticky, W1C)
0x004      CTRL      RW          0x0          bit 0 ENABLE
0x008      RATE      RW          RMAX         bits RW-1:0 R, legal 2..RMAX; written
                                              only while ENABLE = 0
0x00C      SHIFT     RW          BREG-BOUT    bits SHW-1:0 SHIFT, legal 0..BREG-1
                                 (min 0)
=========  ========  ==========  ===========  =========================================

* STATUS: writing 1 to SAT or FRAME_ERR clears it; writing 0 leaves it. A
  sticky bit set by an event in the same cycle as its clear stays set. Bits
  3..31 are ignored on write. STATUS reacts only to strobed bytes: the bit-0
  SLVERR and the clears of SAT and FRAME_ERR need byte 0 strobed.
* CTRL: bits 1..31 are ignored on write.
* RATE and SHIFT are numbers: the legality check applies to the whole 32-bit
  image after the byte merge, so a value with any bit above its field set is
  out of range.
* SHIFT may be written at any time; the new value takes effect at the next
  output frame: the round stage takes SHIFT when the channel-0 word of an
  output frame enters it and keeps it for the other NCH-1 words. An output
  frame whose channel-0 word was accepted on m_axis before the edge that
  executes the write uses the old value; an output frame whose decimating
  input frame's first sample is accepted on s_axis after that edge uses the
  new one.
* Timing (``dsp_axil_slave`` with OUTSTANDING = 2): with the slave idle, a
  write executes on the edge after AW and W are both held, and BVALID rises
  on that edge; the AR handshake edge registers the address, and RDATA and
  RVALID load on the next edge. A read in the same cycle as a write's
  execution sees the old value.

Partial writes: the new image of a register is its old image with the
strobed bytes replaced. The checks apply to the merged image. WSTRB = 0 on
an otherwise legal write is OKAY and changes nothing.

Error responses
---------------

=====================================================  =========================================
event                                                  response
=====================================================  =========================================
read or write of an unmapped offset (0x010..0xFFF)     SLVERR; nothing changes; read data 0
STATUS write with byte 0 strobed and 1 in bit 0        SLVERR (ENABLED is read-only); nothing
                                                       changes (SAT and FRAME_ERR are not
                                                       cleared either)
RATE write while CTRL.ENABLE = 1                       SLVERR; RATE unchanged (any WSTRB)
RATE write with a merged value below 2 or above RMAX   SLVERR; RATE unchanged
SHIFT write with a merged value above BREG - 1         SLVERR; SHIFT unchanged
AW before W, W before AW, or both in one cycle         all accepted; at most two writes in
                                                       flight, answered in order; BVALID held
                                                       until BREADY
AR                                                     at most two reads in flight; RVALID held
                                                       until RREADY; reads never fail on a
                                                       mapped offset
=====================================================  =========================================

Pipeline
========

``advance`` is a function of registered state only::

   advance = !(round result held && output buffer full)

When ``advance`` is low every stage from admission to the round stage holds;
the input buffer keeps accepting until both its entries are full, then drops
s_axis_tready. m_axis backpressure therefore stalls s_axis, and nothing is
dropped or duplicated.

Input stage. ``s_axis_tready`` is a single flop of ``cic_frame``, so no
gate sits between a flop and the port. Its D input is the AND of three next
values: the room in the input buffer after the edge (the buffer's in_ready
is "fewer than two entries"; it is full after the edge when it holds two
entries and none is admitted, or holds one, takes one and admits none), the
RUN state after the edge (the sequence's next state) and ENABLE after the
edge (``regs_enable_nxt`` from ``cic_regs``, decoded from the register
port's flops). It therefore equals, in every cycle, the buffer's in_ready
AND ENABLED (an assertion of ``cic_frame_chk``), and the port timing is that
of those two: s_axis_tready rises with ENABLED two edges after
the edge that executes ENABLE = 1 (given a drained pipeline), falls on the
edge that executes ENABLE = 0, and falls and rises with the buffer's room.
The buffer pushes on the s_axis handshake (``s_axis_tvalid`` and
``s_axis_tready``).

=============  ==============  =====================================  ======================================  ========
stage          unit            work                                   registers and their load condition      suffix
=============  ==============  =====================================  ======================================  ========
input          cic_frame       2-entry s_axis buffer, {TLAST,         entry data: on a push, or when a pop    --
               (dsp_skid_buf)  tdata}; s_axis_tready from its flop    moves the second entry forward;
                                                                      s_axis_tready: every edge (control)
admit          cic_frame       channel, decimation and TLAST check,   sample, channel: on admission           _s1
                               BIN = 1 mapping                        (advance, buffer valid, not held off)
integrate k    cic_integrator  state[channel] + input, k = 1..ORDER   state word of the channel and stage     _s1 in
                                                                      output: advance and input valid; all    the unit
                                                                      words zero on clear                     (s(k+1))
snapshot       cic_decim       copy all NCH words of the last         on the end of a decimating frame        --
                               integrator                             leaving the last integrator
readout        cic_decim       one word a cycle, channel 0 first      advance and readout busy                _d1
comb k         cic_comb        in - delay[channel][D-1],              delays of the channel and stage         _s1 in
                               k = 1..ORDER                           output: advance and input valid; all    the unit
                                                                      zero on clear
round          cic_round       SHIFT select, + 2^(SHIFT-1)            advance and input valid                 _r1
saturate       cic_round       >>> SHIFT, clamp to BOUT, SAT          advance (valid bit); data when valid    _r2
output         dsp_skid_buf    2-entry m_axis buffer                  as the input buffer                     --
=============  ==============  =====================================  ======================================  ========

Every stage holds one add or subtract of BREG bits at most (at most 94 bits),
behind a channel multiplexer whose select comes from a register. The
integrator loop is one cycle (for NCH = 1 the word feeds its own add) and
needs no split: at ORDER = 6, RMAX = 4096, D = 2, BIN = 16, NCH = 8 the
multiplexer and the 94-bit add take 1.37 ns at the slow corner after
floorplan (the figures are in ``integration.rst``).

The load conditions are the low-power contract: with s_axis idle and the
pipeline drained no datapath register changes; combs and the round stage
load only with the words of a decimated frame; state words of channels that
are not addressed hold. Datapath registers have no reset: the integrator,
comb and snapshot state is undefined after reset and zeroed by the CLEAR
cycle of the first enable, and every other datapath register is qualified by
a valid bit. Control registers are reset.

Latency
-------

Counting rising edges of ``aclk``, with m_axis_tready high and the input
buffer not holding an earlier sample: when the last sample of a decimating
input frame is accepted on s_axis at edge a, m_axis_tvalid rises with the
channel-0 word of its output frame on edge a + 2*ORDER + 6, and channel c
follows on edge a + 2*ORDER + 6 + c.

==============  ======================================================
edge            event
==============  ======================================================
a               last sample into the input buffer
a+1             admitted (_s1)
a+1+k           integrator k (k = 1..ORDER)
a+2+ORDER       snapshot of the last integrator
a+3+ORDER       readout of channel 0 (_d1)
a+3+ORDER+k     comb k (k = 1..ORDER)
a+4+2*ORDER     round (_r1)
a+5+2*ORDER     shift and saturate (_r2)
a+6+2*ORDER     into the output buffer, m_axis_tvalid rises
==============  ======================================================

At the defaults the latency is 16 edges, at ORDER = 6 it is 18. It is the
same for every output frame: the pipeline never waits at full input rate.

Throughput: one input sample per cycle at every legal set (300 MS/s at
300 MHz, shared by the NCH channels); one output frame of NCH words every R
input frames, which the output side carries at one word a cycle.

Reset
=====

``aresetn`` clears, asynchronously, every control register: the registers
(CTRL, RATE, SHIFT, STATUS at their reset values), the sequence (IDLE), the
counters and every valid bit. Samples in flight are discarded; the state
words are zeroed by the next enable. De-assertion passes through
``dsp_reset_sync``: the internal reset releases on the second rising edge
after ``aresetn`` rises, and the AXI4-Lite ready outputs rise on the third.

Units and their interfaces
==========================

Each unit is one module in ``rtl/cic/``. The units take the six parameters
(ORDER, D, RMAX, BIN, BOUT, NCH) and include ``cic_params.vh``. Names are
prefixed by the driving unit: ``regs_``, ``frm_``, ``intg_``, ``dec_``,
``comb_``, ``rnd_``, ``outbuf_``. Inside a unit instantiated in a chain, the
stage input is ``in_*_s0`` and its registered output ``*_s1``; at the top,
stage k of a chain sits at bits [k*W +: W] of the chain vector, element 0
being the chain's source.

cic_top
   Ports and parameters, the elaboration checks, the wiring; no logic.

cic_regs
   AXI4-Lite ports (through ``dsp_axil_slave``); in ``frm_enabled``,
   ``frm_frame_err`` (one-cycle pulse), ``rnd_sat`` (one-cycle pulse); out
   ``regs_enable``, ``regs_rate[RW]``, ``regs_shift[SHW]``, all from flops,
   and ``regs_enable_nxt``, the value ``regs_enable`` takes on the next edge
   (the D input of its flop: a CTRL write with byte 0 strobed in the cycle of
   its register-port strobe sets it to bit 0 of the data, otherwise it is
   ``regs_enable``), decoded from the register port's flops.

cic_frame
   s_axis ports (it holds the input ``dsp_skid_buf``; ``s_axis_tready``
   from a flop, see `Pipeline`_), ``regs_enable``, ``regs_enable_nxt``
   (contract: ``regs_enable`` on each edge takes the value
   ``regs_enable_nxt`` had before it), ``regs_rate``, ``rnd_valid_r2``,
   ``outbuf_ready``. Out: ``frm_advance``;
   ``frm_clear`` (the CLEAR cycle, from a flop); ``frm_enabled``;
   ``frm_frame_err``; the admitted sample ``frm_valid_s1``,
   ``frm_chan_s1[CW]``, ``frm_data_s1[BREG]`` (sign-extended); and
   ``frm_snap_en``, high in the cycle whose edge copies the last integrator
   (the end of a decimating frame has reached the output of integrator
   ORDER, and advance). Inside: ``frm_state`` (IDLE, CLEAR, RUN),
   ``frm_chan_cnt``, ``frm_dec_cnt``, ``frm_rate_m1`` (R-1 latched at
   CLEAR), ``frm_holdoff`` (cycles before another decimating frame may
   end), ``frm_drain`` (advancing cycles until the pipeline is empty).

cic_integrator (x ORDER)
   ``frm_advance``, ``frm_clear``, ``in_valid_s0``, ``in_chan_s0[CW]``,
   ``in_data_s0[BREG]`` in; ``intg_valid_s1``, ``intg_chan_s1``,
   ``intg_data_s1[BREG]`` and ``intg_state[NCH*BREG]`` (channel c at
   [c*BREG +: BREG]) out. One state word per channel, ``intg_word``; the
   word of ``in_chan_s0`` is read through a multiplexer, added to the input
   and written back, and the sum is also the stage output. The words are
   addressed by the channel index rather than rotated: only the addressed
   word loads (one word in NCH toggles per sample), and the restart of the
   channel counter after a TLAST error needs no re-alignment of the set.

cic_decim
   ``frm_advance``, ``frm_snap_en``, ``intg_state`` of the last integrator
   in; ``dec_valid_d1``, ``dec_chan_d1[CW]``, ``dec_data_d1[BREG]`` out.
   The snapshot ``dec_snap`` (NCH words) loads on ``frm_snap_en``; the
   readout index ``dec_idx`` walks 0..NCH-1 with ``dec_busy``.

cic_comb (x ORDER)
   ``frm_advance``, ``frm_clear``, ``in_valid_s0``, ``in_chan_s0``,
   ``in_data_s0[BREG]`` in; ``comb_valid_s1``, ``comb_chan_s1``,
   ``comb_data_s1[BREG]`` out. Delays ``comb_dly1`` (and ``comb_dly2`` for
   D = 2), one word per channel.

cic_round
   ``frm_advance``, ``regs_shift``, the last comb's ``comb_valid_s1``,
   ``comb_chan_s1``, ``comb_data_s1`` in; ``rnd_valid_r2``, ``rnd_last_r2``,
   ``rnd_data_r2[MW]`` (sign-extended) and ``rnd_sat`` out, from flops.
   ``rnd_shift_r1`` holds the SHIFT of the output frame in progress.

dsp_reset_sync, dsp_skid_buf, dsp_axil_slave
   The common cells, used as they are.

Observation points
------------------

For cover points and measurements the top-level testbench may read
``u_frame.frm_advance``, ``u_frame.frm_state``, ``u_frame.frm_chan_cnt``,
``u_frame.frm_dec_cnt``, ``u_frame.frm_snap_en``, ``u_frame.frm_clear`` and
``u_round.rnd_shift_r1``.

Assertions
==========

The checkers in ``rtl/cic/checkers/`` are SystemVerilog modules bound to the
units; they are never in the synthesis file list and run, with
``--assert``, in every Verilator test. The table names the
main properties of each checker; the properties proved without a bound, each
also a concurrent assertion of its unit's checker, are listed in
"dovetail-fir: CIC decimator, formal proofs".

=======================  ==============================================================
checker (bound to)       properties
=======================  ==============================================================
dsp_axis_chk             VALID held until the handshake; DATA stable while VALID and
(s_axis, m_axis)         not READY; no X out of reset
dsp_axil_chk             AXI4-Lite channel rules, at most two writes and two reads in
(cic_regs)               flight, legal responses
cic_regs_chk             RATE changes only while ENABLE = 0 and stays in 2..RMAX; SHIFT
                         stays in 0..BREG-1; sticky bits set only by their event, cleared
                         only by a write
cic_frame_chk            channel counter below NCH, decimation counter below R; admission
                         only with advance; tready low while not enabled, and in every
                         cycle equal to the buffer's in_ready AND ENABLED;
                         ``regs_enable`` follows ``regs_enable_nxt``; clear only from
                         a drained IDLE; snapshot strobes at least NCH cycles apart
cic_integrator_chk       the state words and the output change only on advance with a
                         valid input, or on clear; only the addressed word changes; the
                         new word is the old one plus the input
cic_decim_chk            snapshot loads only on the strobe; readout index below NCH;
                         readout words only after a snapshot
cic_comb_chk             delays and output change only with a valid (decimated) input
                         or on clear; output is input minus the delayed word
cic_round_chk            result and valid hold while advance is low; the frame's SHIFT
                         changes only at a channel-0 word; result within BOUT
dsp_skid_buf_chk,        the common cells' own checkers (buffer occupancy and order, the
dsp_axil_slave_chk,      register port against the accepted requests, reset release)
dsp_reset_sync_chk
cic_top_chk              handshakes on both streams; outputs never outnumber NCH times
                         the decimated frames; combs load only words of a decimated
                         frame; m_axis_tlast on every NCH-th word; tready low while
                         disabled; m_axis_tdata sign-extended; idle latency
=======================  ==============================================================

Verification
============

The tests, the parameter sets and the cover points are in ``testplan.rst``.
