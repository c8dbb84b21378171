+incdir+rtl
rtl/pcr_pkg.sv
rtl/pcr_cfo_csa.sv
rtl/pcr_pream_compress.sv
rtl/pcr_pream_detect.sv
rtl/pcr_pream_seed.sv
rtl/pcr_pream_sync.sv
rtl/pcr_pream_fit_tree.sv
rtl/pcr_pream_fit.sv
rtl/pcr_pream.sv
