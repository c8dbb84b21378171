+incdir+rtl
rtl/pcr_pkg.sv
rtl/pcr_mem.sv
rtl/pcr_regs_fifo.sv
rtl/pcr_regs.sv
rtl/pcr_ingress_compress.sv
rtl/pcr_ingress_scale.sv
rtl/pcr_substitute.sv
rtl/pcr_ingress_sample.sv
rtl/pcr_ingress_envelope.sv
rtl/pcr_ingress_gate.sv
rtl/pcr_ingress.sv
rtl/pcr_cordic_lane.sv
rtl/pcr_cordic.sv
rtl/pcr_pream_compress.sv
rtl/pcr_pream_detect.sv
rtl/pcr_pream_seed.sv
rtl/pcr_pream_sync.sv
rtl/pcr_pream_fit_tree.sv
rtl/pcr_pream_fit.sv
rtl/pcr_pream.sv
rtl/pcr_delay.sv
rtl/pcr_cfo_csa.sv
rtl/pcr_cfo_detector.sv
rtl/pcr_cfo_loop.sv
rtl/pcr_cfo_tracker.sv
rtl/pcr_cfo.sv
rtl/pcr_msdd_norm.sv
rtl/pcr_msdd_thresholds.sv
rtl/pcr_msdd_decide.sv
rtl/pcr_msdd_refine.sv
rtl/pcr_msdd_anchor.sv
rtl/pcr_msdd.sv
rtl/pcr_slice.sv
rtl/pcr_amp.sv
rtl/pcr_egress.sv
rtl/pcr_top.sv
