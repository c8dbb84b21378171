dv/formal/pcr_regs_fifo_check.sv
dv/formal/pcr_regs_check.sv
dv/formal/pcr_bind_regs.sv
