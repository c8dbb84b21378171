dv/formal/pcr_regs_fifo_check.sv
dv/formal/pcr_regs_check.sv
dv/formal/pcr_cfo_check.sv
dv/formal/pcr_cfo_tracker_check.sv
dv/formal/pcr_cfo_loop_check.sv
dv/formal/pcr_latency_check.sv
dv/formal/pcr_egress_check.sv
dv/formal/pcr_msdd_check.sv
dv/formal/pcr_bind_regs.sv
dv/formal/pcr_bind_cfo.sv
dv/formal/pcr_bind_top.sv
