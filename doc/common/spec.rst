==========================================
dovetail common cells: specification
==========================================

.. contents::
   :local:
   :depth: 1

Overview
========

Six cells in ``rtl/common/`` are shared by the blocks of the family: the
first three by every block, the last three by the folded FIR filters (the
FIR core and the half-band decimator). Each block instantiates the ones it
uses and names their files in its ``BLK_rtl.f``; no block keeps a copy of
its own.

=====================  =========================================================
cell                   job
=====================  =========================================================
``dsp_reset_sync``     the only reset synchroniser: asynchronous assert,
                       release on the second clock edge
``dsp_skid_buf``       two-entry valid/ready buffer, every handshake output from
                       a flop, one push and one pop per cycle sustained
``dsp_axil_slave``     AXI4-Lite channel logic turned into a one-cycle register
                       port; the block's register file decodes, the slave never
                       knows the map
``dsp_commit_check``   dynamic-range check of a shadow coefficient set: walks the
                       words one a cycle, accepts S < 2^BOUND_LOG2, then waits
                       for the block's swap point
``dsp_coeff_bank``     active coefficient bank, copied from the shadow in one
                       cycle on a swap; L read ports selected by the pass index
``dsp_final_add``      adder tree over NIN sums, round half up by Qout, saturate
                       to BOUT bits, clamp flag
=====================  =========================================================

Conventions: one clock ``clk``, active-low asynchronous reset ``rst_n``
(the block's internal reset, already synchronised) except for
``dsp_reset_sync``, which makes it. Control state is reset; datapath
registers carry no reset (the slave's RDATA excepted, which resets to 0, and
the coefficient bank's active set, which resets to zero taps and the Qout
reset value) and load only with valid data, so with the ports idle no
register of a cell toggles. No output depends combinationally on an input,
except where a cell's table says so: ``swap`` of ``dsp_commit_check``
(SWAP_PENDING and ``swap_ok``) and ``taps_s1`` of ``dsp_coeff_bank`` (a
multiplexer on ``pass_idx_s1``, which the block drives from a register).

dsp_reset_sync
==============

=============  ====  =====  ==============================================
port           dir   width  notes
=============  ====  =====  ==============================================
clk            in    1
arst_n         in    1      asynchronous, active low (the block's aresetn)
rst_n_sync     out   1      from the second flop
=============  ====  =====  ==============================================

Two flops. ``arst_n`` low clears both at once, so ``rst_n_sync`` falls
without a clock edge. Once ``arst_n`` is high, the first flop loads 1 and the
second copies it: ``rst_n_sync`` rises on the second rising edge after
``arst_n`` rises, never between edges. A pulse of ``arst_n`` shorter than a
clock period still resets. Units reset by ``rst_n_sync`` whose ready outputs
come from reset-low flops (``dsp_skid_buf``, ``dsp_axil_slave``) raise them on
the next edge, the third after ``arst_n`` rises::

   aclk         _|~|_|~|_|~|_|~|_|~|_|~|_    edges 0 1 2 3 4 5
   arst_n       ___|~~~~~~~~~~~~~~~~~~~~~    (rises between edges 0 and 1)
   rsync_meta   _____|~~~~~~~~~~~~~~~~~~~    edge 1
   rst_n_sync   _________|~~~~~~~~~~~~~~~    edge 2
   ready flops  _____________|~~~~~~~~~~~    edge 3

dsp_skid_buf
============

``dsp_skid_buf #(WIDTH = 8)``

=============  ====  =======  =============================================
port           dir   width    notes
=============  ====  =======  =============================================
clk            in    1
rst_n          in    1
in_valid       in    1
in_ready       out   1        from a flop: fewer than two entries
in_data        in    WIDTH
out_valid      out   1        from a flop: at least one entry
out_ready      in    1
out_data       out   WIDTH    from a flop: the oldest entry
=============  ====  =======  =============================================

A two-entry FIFO with the handshake outputs as state bits. A push is
``in_valid && in_ready``, a pop ``out_valid && out_ready``; both in one cycle
are sustained with one entry held. Data leave in arrival order, none is
dropped or duplicated. ``out_data`` is stable while ``out_valid`` is high and
``out_ready`` low. The head register loads only on a push into an empty
buffer, a push with a pop, or a pop that moves the second entry forward; the
second register only on a push that makes the buffer full. In reset the
buffer is empty and ``in_ready`` low; ``in_ready`` rises on the first edge
after ``rst_n`` releases::

   cycle             0    1    2    3    4    5    6
   in_valid        ~~~~~~~~~~~~~~~~~~~~_______________
   in_data         | a  | b  | c  | c  |    |    |
   in_ready        ~~~~~~~~~~_____~~~~~~~~~~~~~~~~~~~~    full in cycle 2
   out_valid       _____~~~~~~~~~~~~~~~~~~~~__________
   out_ready       __________~~~~~~~~~~~~~~~~~~~~~~~~~
   out_data        |    | a  | a  | b  | c  |    |

dsp_axil_slave
==============

``dsp_axil_slave #(ADDR_W = 12, OUTSTANDING = 2)``

===========  =======  ========================================================
parameter    default  meaning
===========  =======  ========================================================
ADDR_W       12       byte address width (4 KiB window); 3 .. 32
OUTSTANDING  2        writes (and reads) in flight at most: 2 holds one request
                      behind the one awaiting its response and sustains one
                      write and one read every two cycles; 1 takes a new
                      request only on the cycle after the previous response
                      handshake (one every three cycles)
===========  =======  ========================================================

An illegal value stops elaboration with the missing module
``dsp_illegal_addr_w_out_of_range`` or ``dsp_illegal_outstanding_out_of_range``.

==================  ====  ========  ============================================
port                dir   width     notes
==================  ====  ========  ============================================
clk                 in    1
rst_n               in    1
s_axil_awvalid      in    1
s_axil_awready      out   1         from a flop
s_axil_awaddr       in    ADDR_W    byte address; bits 1:0 ignored
s_axil_awprot       in    3         accepted and ignored
s_axil_wvalid       in    1
s_axil_wready       out   1         from a flop
s_axil_wdata        in    32
s_axil_wstrb        in    4
s_axil_bvalid       out   1         from a flop
s_axil_bready       in    1
s_axil_bresp        out   2         from a flop: OKAY (00) or SLVERR (10)
s_axil_arvalid      in    1
s_axil_arready      out   1         from a flop
s_axil_araddr       in    ADDR_W    byte address; bits 1:0 ignored
s_axil_arprot       in    3         accepted and ignored
s_axil_rvalid       out   1         from a flop
s_axil_rready       in    1
s_axil_rdata        out   32        from a flop
s_axil_rresp        out   2         from a flop: OKAY (00) or SLVERR (10)
reg_wr_en           out   1         from a flop: one cycle per AXI write
reg_wr_addr         out   ADDR_W-2  from a flop: word address (AWADDR bits
                                    ADDR_W-1:2)
reg_wr_data         out   32        from a flop: WDATA
reg_wr_strb         out   4         from a flop: WSTRB
reg_wr_err          in    1         answer of the register file, same cycle
reg_rd_en           out   1         from a flop: one cycle per AXI read
reg_rd_addr         out   ADDR_W-2  from a flop: word address (ARADDR bits
                                    ADDR_W-1:2)
reg_rd_data         in    32        answer of the register file, same cycle
reg_rd_err          in    1         answer of the register file, same cycle
==================  ====  ========  ============================================

Register-port handshake
-----------------------

* ``reg_wr_en`` is high for exactly one cycle per AXI write, with
  ``reg_wr_addr``, ``reg_wr_data`` and ``reg_wr_strb`` valid in that cycle.
  The register file decodes, applies the write at the edge ending that cycle
  (only if it answers ``reg_wr_err`` = 0) and answers ``reg_wr_err``
  combinationally in that same cycle (1 = SLVERR, and the register file must
  then change nothing). BRESP follows on the next edge: ``s_axil_bvalid``
  rises with ``s_axil_bresp`` = SLVERR if ``reg_wr_err`` was 1, else OKAY.
* ``reg_rd_en`` is high for exactly one cycle per AXI read; the register
  file answers ``reg_rd_data`` and ``reg_rd_err`` combinationally in that
  cycle (read data 0 on error). ``s_axil_rdata`` and ``s_axil_rresp`` load on
  that edge and ``s_axil_rvalid`` rises.
* The answers may depend only on the register port's flops and on the
  register file's own state, never on an AXI input, so the slave's outputs
  stay flop-driven through the register file as well.
* Writes and reads are independent: both strobes can be high in one cycle,
  and a read in the same cycle as a write sees the old value.
* A strobe never comes while a response is pending that it would overwrite:
  ``reg_wr_en`` only with ``s_axil_bvalid`` low, ``reg_rd_en`` only with
  ``s_axil_rvalid`` low, and never two strobes of one kind in consecutive
  cycles.

Behaviour
---------

* AW and W are taken in either order or together; each has a one-entry
  holding register. A write is complete when both are held (or handshaking).
  The strobe follows on the edge at which the write is complete and the B
  slot is free (no strobe in the cycle before and no BVALID that stays
  high): an AW+W handshake (or the later of the two) at edge t with the slave
  idle puts ``reg_wr_en`` high in the cycle after t, and BVALID rises at t+1.
* With OUTSTANDING = 2, AWREADY (WREADY) is high whenever the AW (W) holding
  register is free after the edge: a second write is accepted while the
  first awaits its response and waits there; it is strobed on the edge of the
  first one's B handshake. At most one write is held behind the one awaiting
  its response, so at most two are in flight. Reads alike. One write and one
  read every two cycles are sustained with BREADY and RREADY high.
* With OUTSTANDING = 1, AWREADY, WREADY (ARREADY) are also low from the edge
  that completes a write (read) until its response handshake: a new request
  is taken on the cycle after the previous B (R) handshake.
* Responses leave in request order, one per request; BVALID (RVALID) and its
  payload hold until BREADY (RREADY). PROT is ignored; address bits 1:0 are
  ignored.
* Reset: the readies are low in reset and rise on the first edge after
  ``rst_n`` releases; every request and response in flight is dropped.

Back-to-back writes, AW and W together, BREADY high, OUTSTANDING = 2::

   cycle             0    1    2    3    4    5    6    7
   awvalid, wvalid ~~~~~~~~~~~~~~~~~~~~____________________
   awaddr, wdata   | A  | B  | C  | C  |    |    |    |
   awready, wready ~~~~~~~~~~_____~~~~~_____~~~~~~~~~~~~~~~
   reg_wr_en       _____~~~~~_____~~~~~_____~~~~~__________
   reg_wr_addr     |    | A  |    | B  |    | C  |    |
   bvalid          __________~~~~~_____~~~~~_____~~~~~_____
   bready          ~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

B is accepted at edge 2 while A's strobe is high and waits in the holding
registers (AWREADY, WREADY low in cycle 2); it is strobed after A's B
handshake at edge 3.

The same master, OUTSTANDING = 1 (a new write on the cycle after the B
handshake)::

   cycle             0    1    2    3    4    5    6    7    8
   awvalid, wvalid ~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~__________
   awaddr, wdata   | A  | B  | B  | B  | C  | C  | C  |    |
   awready, wready ~~~~~__________~~~~~__________~~~~~__________
   reg_wr_en       _____~~~~~__________~~~~~__________~~~~~_____
   reg_wr_addr     |    | A  |    |    | B  |    |    | C  |
   bvalid          __________~~~~~__________~~~~~__________~~~~~
   bready          ~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A response held by BREADY, OUTSTANDING = 2: B is held behind A and strobed
on the edge of A's B handshake (edge 5)::

   cycle             0    1    2    3    4    5    6    7
   awvalid, wvalid ~~~~~~~~~~______________________________
   awaddr, wdata   | A  | B  |    |    |    |    |    |
   awready, wready ~~~~~~~~~~_______________~~~~~~~~~~~~~~~
   reg_wr_en       _____~~~~~_______________~~~~~__________
   reg_wr_addr     |    | A  |    |    |    | B  |    |
   bvalid          __________~~~~~~~~~~~~~~~_____~~~~~_____
   bready          ~~~~~~~~~~__________~~~~~~~~~~~~~~~~~~~~

W before AW (OUTSTANDING = 2; with 1, AWREADY and WREADY stay low from edge
3 until the B handshake at edge 5)::

   cycle             0    1    2    3    4    5
   wvalid          ~~~~~_________________________
   wready          ~~~~~__________~~~~~~~~~~~~~~~
   awvalid         __________~~~~~_______________
   awready         ~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~
   reg_wr_en       _______________~~~~~__________
   bvalid          ____________________~~~~~_____
   bready          ~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Back-to-back reads, RREADY high, OUTSTANDING = 2 (with 1, as for writes:
one read every three cycles)::

   cycle             0    1    2    3    4    5    6    7
   arvalid         ~~~~~~~~~~~~~~~~~~~~____________________
   araddr          | A  | B  | C  | C  |    |    |    |
   arready         ~~~~~~~~~~_____~~~~~_____~~~~~~~~~~~~~~~
   reg_rd_en       _____~~~~~_____~~~~~_____~~~~~__________
   reg_rd_addr     |    | A  |    | B  |    | C  |    |
   rvalid          __________~~~~~_____~~~~~_____~~~~~_____
   rdata           |    |    | A  |    | B  |    | C  |
   rready          ~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Using the cell
--------------

The block's register file (``BLK_regs``) instantiates ``dsp_axil_slave`` and
holds the map, the shadow bank, the lock rule (shadow writes while BUSY get
SLVERR), write-one-to-clear sticky bits and range checks, all decoded from
``reg_wr_addr``/``reg_rd_addr``. The FIR core uses OUTSTANDING = 1, which
keeps the register timing of its specification; new blocks use
the default.

dsp_commit_check
================

``dsp_commit_check #(NWORDS = 32, WORD_W = 12, WEIGHT_LOG2 = 0, FIXED_EN = 0, FIXED_LOG2 = 0, BOUND_LOG2 = 16)``

The dynamic-range check of a shadow coefficient set before it is swapped in.
The defaults are the FIR core's set.

===========  =======  ========================================================
parameter    default  meaning
===========  =======  ========================================================
NWORDS       32       words walked (the shadow taps); 2 or more
WORD_W       12       word width, signed; 2 or more
WEIGHT_LOG2  0        each abs(w_i) counts 2^WEIGHT_LOG2 times; 0 or more
FIXED_EN     0        1 adds the fixed term 2^FIXED_LOG2 to S; 0 or 1
FIXED_LOG2   0        log2 of the fixed term; 0 .. SW-1 when FIXED_EN = 1
BOUND_LOG2   16       a set is accepted if and only if S < 2^BOUND_LOG2; 1 or
                      more
===========  =======  ========================================================

SW = WORD_W + WEIGHT_LOG2 + ceil(log2 NWORDS) + FIXED_EN is the width of
the unsigned sum register, which cannot wrap: NWORDS magnitudes of at most
2^(WORD_W-1), scaled by 2^WEIGHT_LOG2, sum to at most
2^(WORD_W+WEIGHT_LOG2+ceil(log2 NWORDS)-1), and the fixed term takes one bit
more. An illegal value stops elaboration with the missing module
``dsp_illegal_nwords_below_2``, ``dsp_illegal_word_w_below_2``,
``dsp_illegal_weight_log2_negative``, ``dsp_illegal_fixed_en_not_0_or_1``,
``dsp_illegal_fixed_log2_out_of_range`` or ``dsp_illegal_bound_log2_below_1``.

==============  ====  ==============  ============================================
port            dir   width           notes
==============  ====  ==============  ============================================
clk             in    1
rst_n           in    1
commit_start    in    1               one-cycle pulse; taken only in IDLE
shadow_words    in    NWORDS*WORD_W   word i at bits [i*WORD_W +: WORD_W]
swap_ok         in    1               the block's swap point (between outputs)
busy            out   1               from flops: state is not IDLE
rejected        out   1               from a flop: the last completed check
                                      rejected its set
swap            out   1               SWAP_PENDING and swap_ok: the cycle whose
                                      edge copies the shadow into the active bank
==============  ====  ==============  ============================================

.. math::

   S = \mathrm{FIXED\_EN} \cdot 2^{FIXED\_LOG2} + 2^{WEIGHT\_LOG2} \sum_{i=0}^{NWORDS-1} |w_i|

::

          reset
            |
            v
   +------> IDLE ----- commit_start -----------------------> CHECK
   |         ^                                              |  walk w_0..w_(NWORDS-1),
   |         |                                              |  one word a cycle,
   |         +---- S >= 2^BOUND_LOG2: rejected = 1 ---------+  S
   |                                                        |
   |                                                        | S < 2^BOUND_LOG2
   |                                                        v
   +---- swap_ok (swap high): rejected = 0 ------------ SWAP_PENDING

* The walk has two stages: a cycle selects word c into the operand register
  (an NWORDS-to-1 multiplexer on the registered index), the next adds
  2^WEIGHT_LOG2 * abs(w_c) into the sum (for a negative word the ones'
  complement and the sign as carry-in, both shifted by the weight: one adder).
  The sum starts at the fixed term, a constant, so the term costs no adder.
  CHECK lasts NWORDS+2 cycles: words are selected in busy cycles
  0..NWORDS-1, added in cycles 1..NWORDS, and S is compared with the bound in
  cycle NWORDS+1, on the registered sum (a power-of-two bound is an OR over
  the sum's top bits).
* A rejected set leaves busy low and rejected high after the edge ending
  CHECK. An accepted set goes to SWAP_PENDING and waits for swap_ok; swap is
  high exactly in the one cycle of SWAP_PENDING with swap_ok high, and the
  edge ending it returns to IDLE with rejected low. rejected keeps its value
  while a new check runs.
* A commit_start outside IDLE is ignored. Usage rule, asserted by the
  checker: shadow_words hold from the commit_start cycle until the first
  cycle after busy falls (a block's register file locks its shadow bank under
  busy or a commit start, as the FIR core's does).
* Reset returns the cell to IDLE with rejected low and the walk at rest
  (index 0, sum at the fixed term); nothing of an earlier walk is kept.

NWORDS = 4, a set accepted and swapped as soon as it can be (commit_start
high in cycle 0, swap_ok high throughout)::

   cycle           0    1    2    3    4    5    6    7    8
   commit_start  ~~~~~________________________________________
   state         |IDLE| CHECK                       |PEND|IDLE|
   select        |    | w0 | w1 | w2 | w3 |    |    |    |    |
   add           |    |    | w0 | w1 | w2 | w3 |    |    |    |
   compare       |    |    |    |    |    |    | S  |    |    |
   busy          _____~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~_____
   swap          ___________________________________~~~~~_____

A rejected set leaves CHECK for IDLE at edge 7 instead: busy low and
rejected high in cycle 7.

Users: the FIR core sets NWORDS = N, WORD_W = BCOEFF, BOUND_LOG2 = BACC - BIN
(S = sum abs(b_i)); the half-band decimator NWORDS = K, WORD_W = BCOEFF,
WEIGHT_LOG2 = 1, FIXED_EN = 1, FIXED_LOG2 = BCOEFF - 2, BOUND_LOG2 = BACC - BIN
(each unique tap counts twice, the centre tap 1/2 is the fixed term).

dsp_coeff_bank
==============

``dsp_coeff_bank #(NTAPS = 32, BCOEFF = 12, QW = 5, QOUT_RST = 7, L = 4)``

The active coefficient set of a folded filter and its per-pass read ports.
The defaults are the FIR core's set.

=========  =======  ==========================================================
parameter  default  meaning
=========  =======  ==========================================================
NTAPS      32       taps in the bank
BCOEFF     12       tap width, signed
QW         5        Qout width
QOUT_RST   7        Qout after reset; 0 .. 2^QW - 1
L          4        read ports (lanes); 1 .. NTAPS
=========  =======  ==========================================================

P = ceil(NTAPS/L) passes read the bank; PW = ceil(log2 P), 1 when P = 1. An
illegal value stops elaboration with the missing module
``dsp_illegal_l_out_of_range`` or ``dsp_illegal_qout_rst_out_of_range``.

=============  ====  ============  ================================================
port           dir   width         notes
=============  ====  ============  ================================================
clk            in    1
rst_n          in    1
shadow_taps    in    NTAPS*BCOEFF  tap i at bits [i*BCOEFF +: BCOEFF]
shadow_qout    in    QW
swap           in    1             the commit check's swap
pass_idx_s1    in    PW            the pass whose taps are fetched, from a
                                   register of the block
taps_s1        out   L*BCOEFF      lane j: tap pass_idx_s1*L + j, zero where
                                   that is NTAPS or more
qout           out   QW            from flops: the active Qout
=============  ====  ============  ================================================

* Reset clears the active taps to zero and sets qout to QOUT_RST. An edge
  with swap high copies all NTAPS shadow taps and the shadow Qout at once;
  otherwise the bank holds, so it toggles once per accepted commit.
* The read is combinational: each lane's multiplexer over its 2^PW candidate
  taps (p*L + j, a constant per input, or zero where that is NTAPS or more)
  takes its select from pass_idx_s1. Lanes past the last tap in the last pass
  and pass indices of P and above read zero.

NTAPS = 5, L = 3 (P = 2)::

   pass_idx_s1   0    1
   lane 0        t0   t3
   lane 1        t1   t4
   lane 2        t2   0

Users: the FIR core sets NTAPS = N, QW = ceil(log2 BACC), QOUT_RST = its Qout
reset value and its L; the half-band decimator NTAPS = K (the unique taps).

dsp_final_add
=============

``dsp_final_add #(NIN = 4, BACC = 24, BOUT = 12)``

The adder tree over the lane sums of a folded filter, the rounding shift by
the output's Qout and the saturation to the output width. The defaults are
the FIR core's set.

=========  =======  ==========================================================
parameter  default  meaning
=========  =======  ==========================================================
NIN        4        sums added; 1 .. 64
BACC       24       sum width, signed
BOUT       12       output width, signed; 2 .. BACC
=========  =======  ==========================================================

T = ceil(log4 NIN) tree stages (0 for NIN = 1), QW = ceil(log2 BACC),
MW = 8*ceil(BOUT/8). An illegal value stops elaboration with the missing
module ``dsp_illegal_nin_out_of_range`` or ``dsp_illegal_bout_out_of_range``.

=======  ===  ====  =====  ======
NIN      1    2..4  5..16  17..64
T        0    1     2      3
=======  ===  ====  =====  ======

==========  ====  ========  ===============================================
port        dir   width     notes
==========  ====  ========  ===============================================
clk         in    1
rst_n       in    1
advance     in    1         every stage moves on an edge with advance high
                            and holds otherwise
sum_valid   in    1         the sums hold a complete output
sum_qout    in    QW        Qout of that output
sums        in    NIN*BACC  sum i at bits [i*BACC +: BACC]
res_valid   out   1         from a flop
res_data    out   MW        from flops: the rounded, saturated result,
                            sign-extended from BOUT bits
res_sat     out   1         from a flop: the result was clamped
==========  ====  ========  ===============================================

* Tree stage t (t = 1..T) takes the ceil(NIN/4^(t-1)) values of the stage
  before (the NIN sums for t = 1) in consecutive groups of four, values
  4g..4g+3, and adds each group as (v_4g + v_4g+1) + (v_4g+2 + v_4g+3): two
  BACC-wide adder levels per stage. A short last group adds what it has
  ((a + b) + c, a + b, or passes a single value on). The last stage holds the
  complete sum. NIN = 6: stage 1 gives (s0 + s1) + (s2 + s3) and s4 + s5,
  stage 2 their sum; NIN = 17: stage 1 four groups of four and s16 alone,
  stage 2 (p0 + p1) + (p2 + p3) and p4, stage 3 their sum.
* The adds carry no extension: the block guarantees that every partial sum
  (a sum over a subset of its taps) fits in BACC bits, which its commit check
  does.
* Round stage: (sum + 2^(Qout-1)) >>> Qout in BACC+1 bits, which is round
  half up and cannot wrap, the plain sum for Qout = 0; then saturation to
  [-2^(BOUT-1), 2^(BOUT-1)-1]. res_sat is 1 when the rounded value lay
  outside that range. Qout at most BACC-1 is the block's range check.
* Each stage's valid bit resets and loads on advance; its sum and Qout load
  on advance with its input valid, so with no valid sum no data register
  toggles. Sums valid after edge e reach res_valid after edge e+T+1 with
  advance high throughout; a low advance delays every stage by one edge.

NIN = 4 (T = 1), advance high; token A valid after edge 1, B after edge 2::

   cycle          0    1    2    3    4
   sum_valid    _____~~~~~~~~~~_________
   sums         |    | A  | B  |    |
   stage 1      |    |    | A  | B  |
   res_valid    _______________~~~~~~~~~~
   res_data     |    |    |    | yA | yB |

Users: the FIR core sets NIN = L (its L lane sums); the half-band decimator
NIN = L+1 (the lane sums and the centre term).

Checkers
========

Every checker is a SystemVerilog module in ``rtl/common/checkers/``, never
in a synthesis file list; ``common_checkers.f`` lists them all. A block's
``BLK_checkers.f`` names the ones it needs: the three generic modules always,
and the bound checkers of the cells it instantiates.

Generic, instantiated from the blocks' checkers:

====================  ===========================================================
module                checks
====================  ===========================================================
dsp_axis_chk          one AXI4-Stream channel (clk, rst_n, valid, ready,
                      data): VALID held until the handshake, DATA stable while
                      VALID and not READY, VALID and READY never unknown
dsp_axil_chk          an AXI4-Lite slave port (parameters ADDR_W, DATA_W,
                      OUTSTANDING = 2): per channel VALID held and payload
                      stable until READY; B only after AW and W, R only after
                      AR; at most OUTSTANDING writes and reads in flight; RESP
                      only OKAY or SLVERR; known control values; idle at the
                      release of reset
dsp_skid_ref          reference model of the two-entry buffer rebuilt from its
                      handshakes (occupancy and entries), shared by
                      dsp_skid_buf_chk and the formal harness
====================  ===========================================================

Bound to the cells (``bind`` in the checker file):

====================  ===========================================================
checker               properties
====================  ===========================================================
dsp_reset_sync_chk    internal reset low whenever arst_n is low (at both clock
                      phases); released only on a rising edge, on the second
                      after arst_n rises, never earlier
dsp_skid_buf_chk      occupancy 0..2; in_ready == fewer than two entries (from
                      the edge after the release); out_valid == at least one;
                      out_data the oldest entry; output stable while stalled;
                      head loads only on a push or a pop; empty at release
dsp_axil_slave_chk    dsp_axil_chk on the AXI port with the cell's OUTSTANDING;
                      readies equal the free holding registers (and, with
                      OUTSTANDING = 1, no write or read in flight); one strobe per
                      request, in order, with the request's word address, data
                      and strobes; a strobe on the first edge at which its
                      request is complete and the response slot free, never
                      while a response is pending, never two in a row; BVALID
                      (RVALID) rises only on the edge after a strobe, with
                      BRESP (RRESP) from the error flag and RDATA from the read
                      data; idle at release
dsp_commit_check_chk  busy from the commit start to the swap or the rejection;
                      CHECK exactly NWORDS+2 cycles; the verdict equals
                      S < 2^BOUND_LOG2 recomputed from the words; swap only in
                      SWAP_PENDING with swap_ok, idle after it; rejected changes
                      only when busy falls, set by a rejection, cleared by a
                      swap; a commit start while busy ignored; the usage rule
                      (words held while busy or on a commit start); the walk
                      registers (index, done, word valid, operand, partial sum)
                      against prefix values of S, as the formal lemmas
dsp_coeff_bank_chk    lane taps equal a reference active bank (reset to zero
                      taps and QOUT_RST, loaded only on a swap) at the pass
                      index, zero from NTAPS on; qout the active Qout; both hold
                      without a swap
dsp_final_add_chk     res_valid is sum_valid T+1 advancing edges earlier;
                      res_data the rounded, saturated, sign-extended sum and
                      res_sat the clamp of the same token; everything holds
                      while advance is low; the result registers load only for
                      a valid tree output; no result valid at release
====================  ===========================================================

Formal proofs
=============

``formal/common/`` holds one SymbiYosys file and one harness per proved cell,
written like the FIR core's (immediate assertions in ``always @(*)``,
registered copies for ``$past``, a property over two cycles checked only when
reset was released in both, reset assumed in the first cycle and free
afterwards, no assumption on the AXI master, the register file's answers or
the stream sides). Each proved property ``f_x`` is also the concurrent
assertion ``a_x`` of the cell's bound checker (or of ``dsp_axil_chk`` inside
it). ``make formal`` runs every task; a task that does not end PASS (an
unreached cover point included) fails the target.

=================  ==============================================  ================
harness            tasks                                           engine, frames
=================  ==============================================  ================
dsp_skid_buf       WIDTH = 8 (w8_pdr), 16 (w16_pdr)                abc pdr, 3
dsp_skid_buf       WIDTH = 8 (w8_kind)                             k-induction, 4
dsp_axil_slave     OUTSTANDING = 2 (o2_pdr), 1 (o1_pdr), ADDR_W    abc pdr, 6
                   = 12
=================  ==============================================  ================

``dsp_commit_check`` is proved at the FIR core's mapping by the core's
harness (``formal/fir/fir_commit_check.sby``, "dovetail-fir: formal proofs"),
by k-induction at N = 4, 5, 8 and 32 with cover tasks; its properties are the
assertions of ``dsp_commit_check_chk``, which checks every mapping in
simulation.

The cover tasks (``w8_cover``; ``o2_cover``, ``o1_cover``, smtbmc, bounded)
reach a full buffer, a push and pop with one entry, a pop when full and a
blocked push; B and R held, AW before W and W before AW, both strobes in one
cycle, error answers, and with OUTSTANDING = 2 a write and a read held behind
the pending one and strobes every two cycles (every three with 1).

dsp_skid_buf: ``f_count_range``, ``f_no_push_when_full``, ``f_in_ready``,
``f_out_valid``, ``f_out_data`` (order kept), ``f_out_stable``,
``f_head_gated``, ``f_empty_at_release``, as listed for
``dsp_skid_buf_chk``; the lemma ``f_second_data`` (second register equals the
reference's second entry when full) makes k-induction inductive and has no
checker twin.

dsp_axil_slave, against two-entry reference queues of the accepted requests:

==========================  ================================================
formal (checker ``a_x``)    property
==========================  ================================================
f_b_after_aw_w,             B only after AW and W, R only after AR
f_r_after_ar
f_aw_limit, f_w_limit,      no request beyond OUTSTANDING in flight
f_ar_limit, f_open_range
f_b_valid_held, f_b_stable  BVALID and BRESP held until BREADY
f_r_valid_held, f_r_stable  RVALID, RDATA and RRESP held until RREADY
f_bresp_legal,              responses only OKAY or SLVERR
f_rresp_legal
f_wr_held_max,              at most one request held behind the pending one
f_rd_held_max
f_wr_strobe_timing,         a strobe exactly on the first edge its request is
f_rd_strobe_timing          complete and the response register free
f_wr_strobe_request,        each strobe is the oldest accepted request, with
f_wr_strobe_payload,        its word address, data and strobes
f_rd_strobe_request,
f_rd_strobe_payload
f_wr_strobe_no_pending,     no strobe while its response is pending, none in
f_rd_strobe_no_pending,     two consecutive cycles
f_wr_strobe_pulse,
f_rd_strobe_pulse
f_bvalid, f_rvalid          VALID rises only on the edge after a strobe and
                            falls only on its handshake (one response per
                            request)
f_bresp, f_rdata            the response from the strobe cycle's answer
f_awready, f_wready,        readies: holding register free (and, with
f_arready                   OUTSTANDING = 1, nothing strobed or answered)
f_idle_at_release           strobes, VALIDs and readies low at the release
==========================  ================================================
