[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 28

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top pcr_isolation_msdd_formal -f rtl/pcr_msdd.f formal/pcr_formal_reset.sv formal/pcr_isolation_msdd_check.sv formal/pcr_isolation_anchor_check.sv formal/pcr_isolation_refine_check.sv formal/pcr_bind_isolation_msdd.sv formal/pcr_isolation_msdd_formal.sv
prep -top pcr_isolation_msdd_formal
async2sync

[files]
rtl rtl
formal dv/formal
