+incdir+rtl
-y rtl
+libext+.sv
rtl/pcr_pkg.sv
rtl/pcr_cfo.sv
dv/unit/tb_pcr_cfo.sv
