dv/formal/pcr_isolation_seed_check.sv
dv/formal/pcr_isolation_fit_check.sv
dv/formal/pcr_isolation_seed_event_check.sv
dv/formal/pcr_bind_isolation_seed.sv
dv/formal/pcr_bind_isolation_seed_event.sv
