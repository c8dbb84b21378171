+incdir+rtl
rtl/pcr_pkg.sv
rtl/pcr_mem.sv
rtl/pcr_ingress_compress.sv
rtl/pcr_ingress_scale.sv
rtl/pcr_substitute.sv
rtl/pcr_ingress_sample.sv
rtl/pcr_ingress_envelope.sv
