--timescale 1ns/1ps
-f rtl/pcr_burst.f
-f dv/formal/pcr_checks.f
-f dv/formal/pcr_checks_burst.f
dv/tb/pcr_tb_if.sv
dv/tb/pcr_tb_pkg.sv
dv/tb/pcr_tb_burst_pkg.sv
dv/tb/pcr_tb_burst_cov.sv
dv/tb/pcr_tb_burst.sv
