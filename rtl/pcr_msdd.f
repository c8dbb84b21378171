+incdir+rtl
rtl/pcr_pkg.sv
rtl/pcr_cfo_csa.sv
rtl/pcr_msdd_norm.sv
rtl/pcr_msdd_thresholds.sv
rtl/pcr_msdd_decide.sv
rtl/pcr_msdd_refine.sv
rtl/pcr_msdd_anchor.sv
rtl/pcr_msdd.sv
