# run from a planted copy of the tree, with the unchanged tree beside it as ../base

[gold]
read_slang -D SYNTHESIS -G LANES=4 --top pcr_pream_detect +incdir+../base/rtl ../base/rtl/pcr_pkg.sv ../base/rtl/pcr_cfo_csa.sv ../base/rtl/pcr_pream_compress.sv ../base/rtl/pcr_pream_detect.sv
prep -flatten -top pcr_pream_detect
# start from the state that one clock of reset leaves
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

[gate]
read_slang -D SYNTHESIS -G LANES=4 --top pcr_pream_detect +incdir+rtl rtl/pcr_pkg.sv rtl/pcr_cfo_csa.sv rtl/pcr_pream_compress.sv rtl/pcr_pream_detect.sv
prep -flatten -top pcr_pream_detect
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

# the last step and the flags of the last symbol and pair stay inside one partition, so that the proof
# sees them load together
[match *]
nodefault
gold-nomatch last_dphi_q
gold-nomatch last_kept_q
gold-nomatch last_clean_q
gold-nomatch last_pair_kept_q
gold-nomatch last_pair_clean_q
gold-match *_q

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
