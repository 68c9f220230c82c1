# Unbounded proof of the control of ogc_cal (ogc_cal_formal.sv) by k-induction, inductive at
# depth 2 with the count bound and the power-of-two target as lemmas, at the defaults (NCH = 4,
# BIN = 16), at NCH = 1, at NCH = 3 with BIN = 4 (a channel code never admitted, the smallest
# accumulators) and at the widest set NCH = 8, BIN = 24, every CAL_LOG2 from 0 to 16; the cover
# task at NCH = 3.
[tasks]
defaults_kind: kind defaults
nch1_kind: kind nch1
nch3_kind: kind nch3
widest_kind: kind widest
nch3_cover: cover nch3

[options]
cover: mode cover
cover: depth 14
kind: mode prove
kind: depth 2

[engines]
smtbmc yices

[script]
defaults: read_slang -I . ogc_cal.v ogc_cal_formal.sv --top ogc_cal_formal
nch1: read_slang -I . -G NCH=1 ogc_cal.v ogc_cal_formal.sv --top ogc_cal_formal
nch3: read_slang -I . -G NCH=3 -G BIN=4 -G BGAIN=4 -G BOUT=4 ogc_cal.v ogc_cal_formal.sv --top ogc_cal_formal
widest: read_slang -I . -G NCH=8 -G BIN=24 -G BGAIN=24 -G BOUT=32 ogc_cal.v ogc_cal_formal.sv --top ogc_cal_formal
prep -top ogc_cal_formal

[files]
../../rtl/ogc/ogc_cal.v
../../rtl/ogc/ogc_params.vh
ogc_cal_formal.sv
