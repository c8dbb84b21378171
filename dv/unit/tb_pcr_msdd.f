+incdir+rtl
-y rtl
+libext+.sv
rtl/pcr_pkg.sv
rtl/pcr_msdd.sv
dv/unit/tb_pcr_msdd.sv
