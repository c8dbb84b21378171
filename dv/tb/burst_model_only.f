--timescale 1ns/1ps
+define+PCR_TB_MODEL_ONLY
rtl/pcr_pkg.sv
dv/tb/pcr_tb_if.sv
dv/tb/pcr_tb_pkg.sv
dv/tb/pcr_tb_burst_pkg.sv
dv/tb/pcr_tb_burst_standin.sv
dv/tb/pcr_tb_burst.sv
