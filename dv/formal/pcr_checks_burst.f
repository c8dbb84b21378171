dv/formal/pcr_isolation_ingress_check.sv
dv/formal/pcr_isolation_gate_check.sv
dv/formal/pcr_isolation_pream_check.sv
dv/formal/pcr_isolation_sync_check.sv
dv/formal/pcr_isolation_egress_check.sv
dv/formal/pcr_isolation_cut_check.sv
dv/formal/pcr_isolation_envelope_check.sv
dv/formal/pcr_isolation_delay_check.sv
dv/formal/pcr_isolation_tracker_check.sv
dv/formal/pcr_isolation_detector_check.sv
dv/formal/pcr_isolation_loop_check.sv
dv/formal/pcr_isolation_cfo_check.sv
dv/formal/pcr_isolation_anchor_check.sv
dv/formal/pcr_isolation_refine_check.sv
dv/formal/pcr_isolation_msdd_check.sv
dv/formal/pcr_isolation_seed_check.sv
dv/formal/pcr_isolation_fit_check.sv
dv/formal/pcr_isolation_seed_event_check.sv
dv/formal/pcr_bind_isolation_ingress.sv
dv/formal/pcr_bind_isolation_gate.sv
dv/formal/pcr_bind_isolation_pream.sv
dv/formal/pcr_bind_isolation_egress.sv
dv/formal/pcr_bind_isolation_cut.sv
dv/formal/pcr_bind_isolation_envelope.sv
dv/formal/pcr_bind_isolation_delay.sv
dv/formal/pcr_bind_isolation_cfo.sv
dv/formal/pcr_bind_isolation_msdd.sv
dv/formal/pcr_bind_isolation_seed.sv
dv/formal/pcr_bind_isolation_seed_event.sv
