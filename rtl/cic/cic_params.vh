// Derived values of the CIC decimator, included in the body of every unit that takes the six
// block parameters (ORDER, D, RMAX, BIN, BOUT, NCH). See doc/cic/spec.rst, "Parameters".

// Bit length of a non-negative integer below 2^16.
function integer cic_bitlen;
  input integer value;
  integer rest;
  begin
    cic_bitlen = 0;
    rest = value;
    while (rest > 0) begin
      cic_bitlen = cic_bitlen + 1;
      rest = rest >> 1;
    end
  end
endfunction

// Word growth ceil(order * log2(base)): the least g with 2^g >= base^order, exactly. The power
// reaches 2^78, beyond a 32-bit integer, so it is formed in six 16-bit limbs (base at most 2^15:
// a limb times the base plus the carry stays below 2^31); then P - 1 and its bit length.
function integer cic_growth;
  input integer base;
  input integer order;
  integer limb0, limb1, limb2, limb3, limb4, limb5;
  integer carry;
  integer step;
  begin
    limb0 = 1;
    limb1 = 0;
    limb2 = 0;
    limb3 = 0;
    limb4 = 0;
    limb5 = 0;
    for (step = 0; step < order; step = step + 1) begin
      limb0 = limb0 * base;
      carry = limb0 >> 16;
      limb0 = limb0 & 65535;
      limb1 = limb1 * base + carry;
      carry = limb1 >> 16;
      limb1 = limb1 & 65535;
      limb2 = limb2 * base + carry;
      carry = limb2 >> 16;
      limb2 = limb2 & 65535;
      limb3 = limb3 * base + carry;
      carry = limb3 >> 16;
      limb3 = limb3 & 65535;
      limb4 = limb4 * base + carry;
      carry = limb4 >> 16;
      limb4 = limb4 & 65535;
      limb5 = (limb5 * base + carry) & 65535;
    end
    // P - 1 with a borrow chain (P >= 1).
    limb0 = limb0 - 1;
    carry = (limb0 < 0) ? 1 : 0;
    limb0 = limb0 + carry * 65536;
    limb1 = limb1 - carry;
    carry = (limb1 < 0) ? 1 : 0;
    limb1 = limb1 + carry * 65536;
    limb2 = limb2 - carry;
    carry = (limb2 < 0) ? 1 : 0;
    limb2 = limb2 + carry * 65536;
    limb3 = limb3 - carry;
    carry = (limb3 < 0) ? 1 : 0;
    limb3 = limb3 + carry * 65536;
    limb4 = limb4 - carry;
    carry = (limb4 < 0) ? 1 : 0;
    limb4 = limb4 + carry * 65536;
    limb5 = limb5 - carry;
    if (limb5 != 0) begin
      cic_growth = 80 + cic_bitlen(limb5);
    end else if (limb4 != 0) begin
      cic_growth = 64 + cic_bitlen(limb4);
    end else if (limb3 != 0) begin
      cic_growth = 48 + cic_bitlen(limb3);
    end else if (limb2 != 0) begin
      cic_growth = 32 + cic_bitlen(limb2);
    end else if (limb1 != 0) begin
      cic_growth = 16 + cic_bitlen(limb1);
    end else begin
      cic_growth = cic_bitlen(limb0);
    end
  end
endfunction

// Function arguments clamped to the function's domain, so that an illegal set still elaborates
// far enough to reach its named check.
localparam CIC_BASE = (RMAX * D < 1) ? 1 : ((RMAX * D > 32767) ? 32767 : RMAX * D);
localparam CIC_ORDER_ARG = (ORDER < 0) ? 0 : ((ORDER > 6) ? 6 : ORDER);

localparam CIC_BINP = (BIN == 1) ? 2 : BIN;  // BIN': a one-bit stream is the word -1 or +1
localparam CIC_GROWTH = cic_growth(CIC_BASE, CIC_ORDER_ARG);  // ceil(ORDER*log2(RMAX*D))
localparam CIC_BREG = CIC_BINP + CIC_GROWTH;  // integrator and comb width
localparam CIC_SW = 8 * ((BIN + 7) / 8);  // s_axis_tdata width
localparam CIC_MW = 8 * ((BOUT + 7) / 8);  // m_axis_tdata width
localparam CIC_CW = (NCH > 1) ? $clog2(NCH) : 1;  // channel index width
localparam CIC_RW = $clog2(RMAX + 1);  // RATE field width
localparam CIC_SHW = (CIC_BREG > 2) ? $clog2(CIC_BREG) : 1;  // SHIFT field width
localparam CIC_SHIFT_RST = (CIC_BREG > BOUT) ? (CIC_BREG - BOUT) : 0;
localparam CIC_SUM_W = CIC_BREG + 1;  // round add, one bit wider: cannot wrap
localparam CIC_LATENCY = 2 * ORDER + 6;  // last sample of a decimating frame to m_axis_tvalid
localparam CIC_DRAIN = 2 * ORDER + NCH + 4;  // last admission to the last output buffer push
localparam CIC_DRAIN_W = $clog2(CIC_DRAIN + 1);
localparam CIC_HOLD_W = (NCH > 1) ? $clog2(NCH) : 1;  // snapshot hold-off counter width
localparam CIC_ARRAY_BITS = D * NCH * CIC_BREG;  // the largest state array, a comb's delays
localparam CIC_ARRAY_MAX = 4096;
localparam CIC_CHAN_LAST = NCH - 1;  // channel index that carries TLAST
localparam CIC_RATE_LAST = RMAX - 1;  // R - 1 at the reset value of RATE
