+incdir+rtl
-y rtl
+libext+.sv
rtl/pcr_pkg.sv
rtl/pcr_pream.sv
-f dv/formal/pcr_checks_pream.f
dv/unit/tb_pcr_pream.sv
