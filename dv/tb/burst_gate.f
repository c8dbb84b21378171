--timescale 1ns/1ps
+define+PCR_TB_LANES=4
+define+PCR_GATE_BURST=1
+incdir+rtl
rtl/pcr_pkg.sv
dv/tb/pcr_top_gate.sv
dv/tb/pcr_tb_if.sv
dv/tb/pcr_tb_pkg.sv
dv/tb/pcr_tb_burst_pkg.sv
dv/tb/pcr_tb_burst_cov.sv
dv/tb/pcr_tb_burst.sv
