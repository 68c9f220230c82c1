=============================================
ogc: offset and gain correction
=============================================

.. contents::
   :local:
   :depth: 1

Overview
========

``ogc_top`` corrects the offset and the gain of every channel of a
time-interleaved converter stream, one sample per clock cycle:

.. math::

   y = \mathrm{sat}_{BOUT}\left(\mathrm{round}\left((x - OFFSET[c]) \cdot GAIN[c]\right)\right)

Samples arrive on an AXI4-Stream slave as NCH interleaved channels, the
channel NCH-1 sample carrying TLAST; corrected samples leave on an
AXI4-Stream master in the same order with the same framing. OFFSET and GAIN
of every channel sit in a shadow bank behind an AXI4-Lite slave and swap into
the active set together at a frame boundary. An offset calibration measures
the exact mean of 2^CAL_LOG2 raw samples of each channel beside the stream.
One clock, ``aclk``; one active-low reset, ``aresetn``.

::

   s_axil ==> dsp_axil_slave ==> ogc_regs -- shadow OFFSET/GAIN, commit, BYPASS --> ogc_coeff_bank
               (register port)    STATUS CTRL COMMIT   <-- busy ------------------   | active set of
                                  OFFSET GAIN          <-- cal busy, done, results -+ | channel c
                                  CAL_RESULT           <-- FRAME_ERR, SAT[c] set -+ | v
                                                                                  | | ogc_datapath
   s_axis ==> dsp_skid_buf ==x, tlast==> ogc_frame -- channel c, admit, swap_ok --+-+-> subtract   _s1
              (input buffer)    |         (TLAST check,                           |     multiply   _s2
                                |          frame boundary)                        |     round/sat  _s3
                                +==x, admit, channel==> ogc_cal (sums, means) ----+        |
                                                                                           v
   m_axis <== dsp_skid_buf (output buffer) <=========== y, tlast ==========================+

The units are ``ogc_regs`` (register map on the common AXI4-Lite slave cell),
``ogc_coeff_bank`` (active OFFSET, GAIN and BYPASS), ``ogc_frame`` (channel
counter, TLAST check, frame boundary), ``ogc_datapath`` (the arithmetic and
the stall control), ``ogc_cal`` (calibration), the common two-entry buffer
``dsp_skid_buf`` on each stream and the common ``dsp_reset_sync``.
``ogc_top`` only wires them.

Parameters
==========

=========  =======  ================  ==============================================
parameter  default  supported range   meaning
=========  =======  ================  ==============================================
NCH        4        1 .. 8            interleaved channels per frame
BIN        16       2 .. 24           input sample width, signed, [-1, 1) format
BGAIN      18       4 .. 24           gain width, signed, two integer bits, [-2, 2)
BOUT       16       2 .. 32           output sample width, signed, [-1, 1) format
=========  =======  ================  ==============================================

Derived values (``rtl/ogc/ogc_params.vh``):

===========  ==============================================  ========  ==========
name         value                                           defaults  NCH=8 BIN=24
                                                                       BGAIN=24
                                                                       BOUT=32
===========  ==============================================  ========  ==========
SW           s_axis_tdata width, 8*ceil(BIN/8)               16        24
MW           m_axis_tdata width, 8*ceil(BOUT/8)              16        32
OW           OFFSET width, BIN+1                             17        25
DW           difference width, BIN+2                         18        26
PW           product width, BIN+2+BGAIN                      36        50
SH           fraction bits dropped, BIN+BGAIN-2-BOUT         16        14
             (negative: shift left by -SH)
RW           rounded width, BOUT+4 (= PW-SH)                 20        36
UNITY        GAIN of 1.0, 2^(BGAIN-2)                        65536     4194304
AW_CAL       calibration accumulator width, BIN+16           32        40
latency      s_axis handshake to m_axis_tvalid, edges        4         4
===========  ==============================================  ========  ==========

The largest state array is the calibration accumulator bank, NCH x (BIN+16)
bits, at most 8 x 40 = 320 bits: every array is in flops and far below the
4,096-bit limit within the ranges.

Illegal sets stop elaboration. Verilog-2005 has no elaboration-time error
task, so ``ogc_top`` instantiates, inside a generate branch, a module that
does not exist and whose name states the broken rule; Verilator, slang,
Yosys and Icarus all stop with that name in the message.

=================================  ==============================================
condition                          missing module that stops elaboration
=================================  ==============================================
NCH < 1 or NCH > 8                 ``ogc_illegal_nch_out_of_range``
BIN < 2 or BIN > 24                ``ogc_illegal_bin_out_of_range``
BGAIN < 4 or BGAIN > 24            ``ogc_illegal_bgain_out_of_range``
BOUT < 2 or BOUT > 32              ``ogc_illegal_bout_out_of_range``
a state array over 4,096 bits      ``ogc_illegal_array_over_4096_bits``
=================================  ==============================================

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
s_axis_tlast        in    1       high on the channel NCH-1 sample of a frame
m_axis_tvalid       out   1       from a flop
m_axis_tready       in    1
m_axis_tdata        out   MW      sign-extended from BOUT bits; from flops
m_axis_tlast        out   1       high on every sample processed as channel
                                  NCH-1; from a flop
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

The streams carry no TKEEP or TUSER; every beat is one sample.

Arithmetic
==========

All values are two's complement integers. A sample x has BIN-1 fraction
bits, OFFSET is in input LSBs (BIN+1 bits, so it reaches twice full scale),
GAIN has BGAIN-2 fraction bits (1.0 = UNITY = 2^(BGAIN-2), range
[-2, 2 - 2^-(BGAIN-2)]).

1. Difference, exact in DW = BIN+2 bits: ``d = x - OFFSET[c]``
   (range -3*2^(BIN-1)+1 .. 3*2^(BIN-1)-1).
2. Product, exact in PW = BIN+2+BGAIN bits: ``p = d * GAIN[c]``, with
   BIN+BGAIN-3 fraction bits. Its magnitude is below 3*2^(BIN+BGAIN-2), so
   neither the product nor the rounding add below can wrap.
3. Alignment to the output's BOUT-1 fraction bits, SH = BIN+BGAIN-2-BOUT:

   * SH > 0: ``r = (p + 2^(SH-1)) >>> SH`` (``>>>`` arithmetic: round half
     up, a tie goes toward plus infinity: -1.5 LSB becomes -1, 1.5 becomes 2);
   * SH = 0: ``r = p``;
   * SH < 0: ``r = p * 2^(-SH)`` (exact).

   r always fits in RW = BOUT+4 bits.
4. Saturation: ``y = min(max(r, -2^(BOUT-1)), 2^(BOUT-1)-1)``. Every clamp
   sets SAT[c] of the channel c the sample was processed as.

BYPASS processes the sample with OFFSET = 0 and GAIN = UNITY in place of the
active pair of its channel. The same steps then give exactly the contract's
pass-through: ``y = x * 2^(BOUT-BIN)`` for BOUT >= BIN, and for BOUT < BIN
``y = sat((x + 2^(BIN-BOUT-1)) >>> (BIN-BOUT))`` (round half up; the largest
positive inputs round to 2^(BOUT-1) and saturate, setting SAT[c]). The
active OFFSET and GAIN are kept and used again when BYPASS is cleared.

Worked numbers at the defaults (BIN = 16, BGAIN = 18, BOUT = 16, SH = 16):

=========  =========  ========  ============  =========  ======================
x          OFFSET     GAIN      p             y          note
=========  =========  ========  ============  =========  ======================
1000       200        81920     65536000      1000       gain 1.25, exact
3          0          32768     98304         2          1.5 LSB rounds up
-3         0          32768     -98304        -1         -1.5 LSB rounds to -1
-32768     0          -131072   2^32          32767      gain -2: SAT
32767      0          131071    4294803457    32767      just below 2: SAT
-32768     65535      131071    --            -32768     SAT, r = -196605
32767      0          65536     --            511        BOUT = 10, bypass or
                                                         unity: SAT, r = 512
=========  =========  ========  ============  =========  ======================

Channels and framing
====================

``ogc_frame`` keeps a channel counter ``frm_chan``, 0 after reset. A sample
is processed as the channel the counter gives when it is admitted (leaves
the input buffer into the first pipeline stage). On every admitted beat:

=====================================  ===============================  ===========
admitted beat                          counter after the beat           FRAME_ERR
=====================================  ===============================  ===========
TLAST on channel NCH-1                 0                                --
TLAST on a channel below NCH-1         0 (the TLAST beat ends the       set
                                       frame)
no TLAST on a channel below NCH-1      channel + 1                      --
no TLAST on channel NCH-1              NCH-1 (held until the next       set
                                       TLAST)
=====================================  ===============================  ===========

So after a missing TLAST every further sample is processed as channel NCH-1
(and sets FRAME_ERR again) until a TLAST beat ends the frame; after an early
TLAST the next sample is channel 0. No sample is dropped or added.
``m_axis_tlast`` is high on the output of every sample processed as channel
NCH-1, so with correct framing it copies ``s_axis_tlast``. With NCH = 1 the
counter is always 0, every sample is channel NCH-1, m_axis_tlast is always
high, and a beat without TLAST sets FRAME_ERR.

Frame boundary
--------------

A frame is open from its first admitted beat until its TLAST beat is
admitted. A frame boundary edge is a clock edge after which the next admitted
sample starts a frame, with nothing of the current frame admitted after it:

.. math::

   swap\_ok = (admit \land s\_tlast) \lor (\lnot admit \land \lnot open)

that is the edge admitting a TLAST beat, or any edge without an admission
while no frame is open (idle at a boundary, also while m_axis stalls). An
edge admitting the first beat of a frame is not a boundary. With NCH > 1 a
frame is open exactly when the counter is not 0; with NCH = 1 a frame stays
open after a beat without TLAST, until a TLAST beat closes it.

Register map
============

The register window is 4 KiB (12 address bits), 32-bit registers; address
bits 1:0 are ignored. c runs over 0..NCH-1; indices NCH and above are
unmapped.

==========  ==============  =========  ===========  ===============================================
offset      name            access     reset        fields
==========  ==============  =========  ===========  ===============================================
0x000       STATUS          R, W1C     0x0          bit 0 BUSY (RO), bit 1 CAL_DONE (W1C),
                                                    bit 2 FRAME_ERR (W1C), bit 8+c SAT[c] (W1C)
0x004       CTRL            RW         0x0          bit 0 BYPASS; bit 1 CAL_START (reads 0);
                                                    bits 12:8 CAL_LOG2 (0..16)
0x008       COMMIT          W          --           bit 0 START; reads 0 (OKAY)
0x100+4c    OFFSET[c]       RW         0x0          bits BIN:0 shadow OFFSET, read sign-extended
0x200+4c    GAIN[c]         RW         UNITY        bits BGAIN-1:0 shadow GAIN, read
                                                    sign-extended
0x300+4c    CAL_RESULT[c]   RO         0x0          bits BIN-1:0 mean of channel c, read
                                                    sign-extended
==========  ==============  =========  ===========  ===============================================

* BUSY: a commit is pending, from the edge that executes the COMMIT write
  until the swap edge.
* CAL_DONE: set when a calibration posts its results; cleared by writing 1
  to it, and by an accepted CAL_START write.
* FRAME_ERR, SAT[c]: sticky, set by the events in `Channels and framing`_ and
  `Arithmetic`_, cleared by writing 1. FRAME_ERR is set on the edge that
  admits the offending beat, SAT[c] on the edge that loads the clamped result
  into _s3, once: a stall that then holds the result there does not set it
  again. An event in the same cycle as the clearing write wins: the bit stays
  set.
* A write to STATUS is always OKAY; bit 0 and the unused bits ignore it.
* CTRL.BYPASS written here is taken into use at the first frame boundary
  edge after the edge that executes the write (and at every later one); CTRL
  reads back the written value.
* CAL_START is a request: a write with bit 1 set starts a calibration with
  the CAL_LOG2 of the same write (the merged field, see partial writes).
* OFFSET and GAIN take bits BIN:0 and BGAIN-1:0 of the data; the bits above
  are ignored on write (every field value is legal) and read as the sign
  extension.
* Unused bits read as 0 and are ignored on write.
* Timing (``dsp_axil_slave`` with OUTSTANDING = 2): a write executes on the
  edge that ends its register-port strobe, and BVALID rises on that edge;
  with the slave idle that is the edge after the AW and W handshakes (the
  later of the two). A read is answered from the register state in its
  strobe cycle, the cycle after its AR handshake with the slave idle, and
  RDATA and RVALID load on the edge that ends it. One further write and one
  further read may be accepted and wait while the previous one awaits its
  response. A read strobed in the same cycle as a write sees the old
  values.

Partial WSTRB is honoured byte by byte: the new register image is the old
image (the sign-extended field) with the strobed bytes replaced, then cut to
the field. In CTRL byte 0 holds BYPASS and CAL_START, byte 1 CAL_LOG2; a
CAL_START needs byte 0 strobed, and the range check applies to the merged
CAL_LOG2. COMMIT starts only with byte 0 strobed and bit 0 set. In STATUS
byte 0 clears CAL_DONE and FRAME_ERR, byte 1 the SAT bits.

Error responses
---------------

=====================================================  =========================================
event                                                  response
=====================================================  =========================================
read or write of an unmapped offset (0x00C..0x0FF,     SLVERR; nothing changes; read data 0
OFFSET/GAIN/CAL_RESULT index NCH and above,
0x400..0xFFF)
write to CAL_RESULT[c]                                 SLVERR; nothing changes
write to OFFSET[c], GAIN[c] or COMMIT while BUSY       SLVERR; nothing changes
CTRL write with CAL_START (byte 0 strobed, bit 1 set)  SLVERR; nothing in CTRL changes
while a calibration runs (armed or summing)
CTRL write with byte 1 strobed and CAL_LOG2 above 16   SLVERR; nothing in CTRL changes, no
                                                       calibration starts
WSTRB = 0 on an otherwise legal write                  OKAY; nothing changes (the error rows
                                                       above take precedence)
reads of STATUS, CTRL, COMMIT, OFFSET, GAIN,           always OKAY, never refused for BUSY or a
CAL_RESULT                                             running calibration
=====================================================  =========================================

There is no commit check: every committed set is accepted.

Coefficient swap
================

::

            reset
              |
              v
   +-----> IDLE (BUSY = 0) ---- COMMIT.START written (OKAY) ----> PENDING (BUSY = 1)
   |                                                                 |
   +------ swap: frame boundary edge, all NCH OFFSET and GAIN -------+
           copied from the shadow into the active set at once

``ogc_coeff_bank`` holds the active OFFSET[c], GAIN[c] and BYPASS. The swap
copies every shadow OFFSET and GAIN at once on the first frame boundary edge
after the edge that executed the COMMIT write (at the earliest the next
edge, so BUSY is high for at least one cycle). The active BYPASS loads
CTRL.BYPASS on every frame boundary edge, so it too changes only between
frames, independently of COMMIT.

A sample reads the active set of its channel when it is admitted and carries
the values down the pipeline. A sample admitted on or before the swap edge
uses the old set, every later one the new set; since the swap edge is a
frame boundary, no frame mixes two sets, and a swap never disturbs a sample
already in flight. While m_axis stalls nothing is admitted: the swap happens
at once if the stall holds the stream at a boundary, otherwise at the edge
that admits the frame's TLAST beat once the stall ends. A stream whose
TLAST never comes keeps BUSY set.

From the COMMIT write until BUSY clears the shadow is locked: writes to
OFFSET, GAIN and COMMIT get SLVERR. The active set is not readable.

Calibration
===========

::

            reset
              |
              v
   +-----> IDLE ---- CTRL.CAL_START written (OKAY): CAL_DONE = 0, counts = 0,
   |         ^       CAL_LOG2 latched ----> ARMED
   |         |                                |
   |         |                                | frame boundary edge
   |         |                                v
   |         +-- every count = 2^CAL_LOG2: -- RUN: each admitted sample of channel c
   |             CAL_RESULT[c] posted,             whose count is below 2^CAL_LOG2
   |             CAL_DONE = 1                      is summed into channel c
   |
   (a calibration "runs" in ARMED and RUN)

With k = CAL_LOG2, each admitted raw sample x (before the offset) is shifted
left by 16-k and added into its channel's BIN+16-bit accumulator; the first
sample of a channel loads it. After 2^k samples the accumulator holds
sum * 2^(16-k), which fits exactly (the magnitude is at most 2^(BIN+15)),
so its top BIN bits are

.. math::

   CAL\_RESULT[c] = \left\lfloor \frac{\sum x}{2^k} \right\rfloor

exactly, the sum followed by an arithmetic shift. No per-channel shifter is
needed: one shifter on the admitted sample serves all channels.

Timing: a sample counted at its admission edge a is added at edge a+1. When
the last channel's count completes at edge a, every CAL_RESULT and CAL_DONE
are posted together at edge a+2. Samples beyond a channel's count (for
example the extra channel NCH-1 samples after a missing TLAST) are not
summed. The calibration observes the admissions only: it never stalls the
stream or changes an output. A stream that never carries some channel keeps
the calibration running (and CAL_START refused) until reset. CAL_RESULT
keeps the previous result until the next posting.

Pipeline
========

============  ======================================  ======================================  ======
stage         work                                    registers and their load condition      suffix
============  ======================================  ======================================  ======
input         2-entry s_axis buffer, {tlast, x}       entry data: on a push, or when a pop    --
                                                      moves the second entry forward
subtract      admit; channel from the counter; the    ``dp_diff_s1``, ``dp_gain_s1``,         _s1
              active OFFSET/GAIN of that channel      ``dp_chan_s1``, ``dp_last_s1``:
              (0/UNITY in BYPASS); d = x - OFFSET     on an admission
multiply      p = d * GAIN                            ``dp_prod_s2``, ``dp_chan_s2``,         _s2
                                                      ``dp_last_s2``: advance and s1 valid
round,        round half up, saturate, SAT event,     ``dp_res_s3``, ``dp_last_s3``:          _s3
saturate      sign-extend to MW                       advance and s2 valid
output        2-entry m_axis buffer, {tlast, y}       entry data: on a push, or when a pop    --
                                                      moves the second entry forward
calibration   shifted sample, then accumulate         ``cal_x_s1``: on a counted admission;   _s1,
              (beside the stream)                     ``cal_acc_s2``: the next edge           _s2
============  ======================================  ======================================  ======

Each stage holds one multiply or one add: the subtract stage a DW-bit
subtract behind the channel multiplexer (whose select is the counter
register), the multiply stage one DW x BGAIN multiply, the round stage one
PW-bit add and the saturation compare. The valid bits ``dp_valid_s1..s3``
are reset control state; the datapath registers have no reset.

Flow control
------------

``advance`` is a function of registered state only::

   advance = !(dp_valid_s3 && output buffer full)

When ``advance`` is high every stage moves on, the round stage's result (if
any) enters the output buffer, and the input buffer's head, if any, is
admitted; when it is low every stage holds, nothing is admitted and the
channel counter holds. The input buffer keeps accepting until both its
entries are full, then drops ``s_axis_tready``: m_axis backpressure stalls
s_axis and nothing is dropped or duplicated. Outputs leave in input order.
``s_axis_tready`` and ``m_axis_tvalid`` are state bits of the two buffers,
so no path runs from an input port to an output port.

Latency and throughput
----------------------

Counting rising edges of ``aclk``, with the pipeline empty and m_axis
ready, a sample accepted on s_axis at edge a gives:

========  ==================================================
edge      event
========  ==================================================
a         x into the input buffer
a+1       admitted: channel, d = x - OFFSET into _s1
a+2       product into _s2
a+3       rounded and saturated result into _s3
a+4       into the output buffer, m_axis_tvalid rises
a+5       m_axis handshake
========  ==================================================

The latency, s_axis handshake edge to the edge on which m_axis_tvalid rises,
is 4 cycles at every parameter set, and it is constant: with m_axis always
ready every sample's output is offered 4 edges after its acceptance. The
block takes and delivers one sample per cycle (300 MS/s at 300 MHz) for as
long as m_axis is ready; with m_axis stalled the pipeline holds at most
2 + 3 + 2 = 7 samples.

Reset
=====

``aresetn`` clears, asynchronously, every control register, the shadow and
active banks (OFFSET 0, GAIN UNITY, BYPASS 0), the sticky bits, the
calibration state and CAL_RESULT (0), and discards every sample in flight.
The release passes through the two-flop ``dsp_reset_sync``: the internal
reset releases on the second rising edge after ``aresetn`` rises, and
``s_axis_tready`` rises on the edge after that. A handshake offered earlier
is simply not taken.

Power
=====

With s_axis idle and the pipeline drained no datapath register changes:

* the input and output buffer entries load only on a push or a
  pop-forward;
* ``dp_diff_s1``, ``dp_gain_s1`` and the channel tag load only on an
  admission; ``_s2`` and ``_s3`` only with advance and a valid sample in the
  stage before;
* the calibration's ``cal_x_s1`` loads only on an admission during a
  calibration whose channel still counts, and the accumulators only on the
  edge after it; CAL_RESULT loads once per calibration;
* the active OFFSET and GAIN load only on a swap, the active BYPASS on a
  frame boundary edge; the shadow bank only on an accepted write.

Clock gating cells are not used; the load enables are written so that a flow
can turn them into gates.

Units and their interfaces
==========================

Each unit is one module in ``rtl/ogc/`` taking the four parameters (NCH,
BIN, BGAIN, BOUT) and including ``ogc_params.vh``. Flat vectors hold channel
c at bits ``[c*W +: W]``. Names are prefixed by the driving unit: ``regs_``,
``bank_``, ``frm_``, ``dp_``, ``cal_``, ``inbuf_``, ``outbuf_``.

ogc_regs
   The AXI4-Lite ports (through ``dsp_axil_slave``); ``bank_busy``,
   ``cal_busy``, ``cal_done_set``, ``cal_result[NCH*BIN]``,
   ``frm_err_set``, ``dp_sat_set[NCH]`` in; ``regs_shadow_offset[NCH*OW]``,
   ``regs_shadow_gain[NCH*BGAIN]``, ``regs_commit`` (a one-cycle strobe in
   the cycle the COMMIT write executes), ``regs_bypass``, ``regs_cal_start``
   (strobe, the same cycle as the CTRL write) and ``regs_cal_log2`` (the
   CAL_LOG2 the calibration starts with) out.

ogc_coeff_bank
   ``regs_shadow_offset``, ``regs_shadow_gain``, ``regs_commit``,
   ``regs_bypass``, ``frm_swap_ok``, ``frm_chan`` in; ``bank_busy``,
   ``bank_offset``, ``bank_gain`` (the active pair of channel ``frm_chan``,
   a multiplexer on the counter register) and ``bank_bypass`` out. Inside,
   ``bank_swap`` is high in the cycle whose edge swaps.

ogc_frame
   ``inbuf_valid``, ``inbuf_last`` (TLAST of the head), ``dp_advance`` in;
   ``frm_admit``, ``frm_chan`` (register), ``frm_last`` (frm_chan is NCH-1),
   ``frm_swap_ok`` and ``frm_err_set`` out.

ogc_datapath
   ``frm_admit``, ``inbuf_x``, ``frm_chan``, ``frm_last``, ``bank_offset``,
   ``bank_gain``, ``bank_bypass``, ``outbuf_ready`` in; ``dp_advance``,
   ``dp_valid_s3``, ``dp_res_s3[MW]``, ``dp_last_s3`` and
   ``dp_sat_set[NCH]`` (one cycle, at the edge that loads ``_s3``) out.

ogc_cal
   ``regs_cal_start``, ``regs_cal_log2``, ``frm_swap_ok``, ``frm_admit``,
   ``frm_chan``, ``inbuf_x`` in; ``cal_busy``, ``cal_done_set`` and
   ``cal_result[NCH*BIN]`` out.

Observation points
------------------

A testbench may read ``u_frame.frm_chan``, ``u_frame.frm_open``, ``u_frame.frm_swap_ok``,
``u_coeff_bank.bank_swap``, ``u_coeff_bank.bank_busy``,
``u_datapath.dp_advance`` and ``u_cal.cal_state`` (0 IDLE, 1 ARMED, 2 RUN).

Assertions
==========

The checkers in ``rtl/ogc/checkers/`` are SystemVerilog modules bound to
the units; they are never in the synthesis file list and run, with
``--assert``, in every Verilator test. The table names the
main properties of each checker; the properties proved without a bound, each
also a concurrent assertion of its unit's checker, are listed in
"dovetail-fir: offset and gain correction, formal proofs".

======================  ============================================================
checker (bound to)      properties
======================  ============================================================
dsp_axis_chk            VALID held until the handshake, DATA (with TLAST) stable while
(both stream ports)     VALID and not READY, VALID and READY never unknown
dsp_axil_chk            AXI4-Lite channel rules, at most two writes and two reads in
(top AXI4-Lite port)    flight, legal responses
dsp_skid_buf_chk,       the common cells' own checkers, bound wherever the cells are
dsp_reset_sync_chk,     used: buffer occupancy and order, reset release timing, the
dsp_axil_slave_chk      register-port strobes
ogc_regs_chk            shadow OFFSET/GAIN change only by an accepted write and never
                        while BUSY; commit strobe only when not BUSY; CAL_START only
                        when no calibration runs; CAL_LOG2 at most 16; sticky bits
                        fall only on a W1C write
ogc_coeff_bank_chk      swap only while pending and at a frame boundary edge; the
                        active set changes only on a swap, BYPASS only at a boundary;
                        BUSY from the commit until the swap
ogc_frame_chk           channel counter below NCH; admission only with a head and
                        advance; the counter after each beat as tabulated; FRAME_ERR
                        exactly on a framing error
ogc_datapath_chk        every stage holds while advance is low; d, p and y are the
                        exact arithmetic of the stage before; SAT only with a clamp
ogc_cal_chk             counts never above 2^CAL_LOG2; accumulators load only on a
                        counted sample; posting only with every count complete
ogc_top_chk             outputs never outnumber inputs; at most 7 samples in flight;
                        constant latency into an idle pipeline; swap never inside a
                        frame; m_axis_tdata sign-extended; ports idle in reset
======================  ============================================================

Verification
============

The tests, the parameter sets and the cover points are in ``testplan.rst``.
