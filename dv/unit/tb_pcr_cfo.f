+incdir+rtl
-y rtl
+libext+.sv
rtl/pcr_pkg.sv
rtl/pcr_cfo.sv
-f dv/formal/pcr_checks_cfo.f
dv/unit/tb_pcr_cfo.sv
