# run from a planted copy of the tree, with the unchanged tree beside it as ../base

[gold]
read_slang -D SYNTHESIS -G LANES=4 --top pcr_msdd_harness +incdir+../base/rtl ../base/rtl/pcr_pkg.sv ../base/rtl/pcr_cfo_csa.sv ../base/rtl/pcr_msdd_norm.sv ../base/rtl/pcr_msdd_thresholds.sv ../base/rtl/pcr_msdd_decide.sv ../base/rtl/pcr_msdd_refine.sv ../base/rtl/pcr_msdd.sv ../base/dv/mutants/pcr_msdd_harness.sv
prep -flatten -top pcr_msdd_harness
splitnets w:u_msdd.valid_q w:u_msdd.sb_q
# start from the state that one clock of reset leaves
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

[gate]
read_slang -D SYNTHESIS -G LANES=4 --top pcr_msdd_harness +incdir+rtl rtl/pcr_pkg.sv rtl/pcr_cfo_csa.sv rtl/pcr_msdd_norm.sv rtl/pcr_msdd_thresholds.sv rtl/pcr_msdd_decide.sv rtl/pcr_msdd_refine.sv rtl/pcr_msdd.sv dv/mutants/pcr_msdd_harness.sv
prep -flatten -top pcr_msdd_harness
splitnets w:u_msdd.valid_q w:u_msdd.sb_q
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

# the anchor, the stage 1 valid and first bits and the harness flag stay inside the partitions that
# read them, so that the proof sees the first beat reach stage 1 before the anchor is read
# (bit 258 of sb_q is sb_q[1].first while sideband_t is 259 bits wide)
[match *]
nodefault
gold-nomatch started_q
gold-nomatch u_msdd.anchor_q
gold-nomatch u_msdd.valid_q[1]
gold-nomatch u_msdd.sb_q[258]
gold-match *_q
gold-match /.*_q\[[0-9]+\]/

[partition *]
merge /u_msdd\.sb_q\[[0-9]+\]/

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
