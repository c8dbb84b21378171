+incdir+rtl
-y rtl
+libext+.sv
rtl/pcr_pkg.sv
rtl/pcr_pream.sv
dv/unit/tb_pcr_pream.sv
