[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 48

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top pcr_isolation_seed_event_formal -f rtl/pcr_pream.f formal/pcr_formal_reset.sv formal/pcr_isolation_seed_event_check.sv formal/pcr_bind_isolation_seed_event.sv formal/pcr_isolation_seed_event_formal.sv
prep -top pcr_isolation_seed_event_formal
cutpoint pcr_isolation_seed_event_formal/u_pream.u_sync.stat_partial7_q
async2sync

[files]
rtl rtl
formal dv/formal
