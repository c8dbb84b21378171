[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 44

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top pcr_isolation_seed_formal -f rtl/pcr_pream.f formal/pcr_formal_reset.sv formal/pcr_isolation_seed_check.sv formal/pcr_isolation_fit_check.sv formal/pcr_bind_isolation_seed.sv formal/pcr_isolation_seed_formal.sv
prep -top pcr_isolation_seed_formal
async2sync

[files]
rtl rtl
formal dv/formal
