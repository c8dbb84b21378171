dv/formal/pcr_cfo_check.sv
dv/formal/pcr_cfo_tracker_check.sv
dv/formal/pcr_cfo_loop_check.sv
dv/formal/pcr_bind_cfo.sv
