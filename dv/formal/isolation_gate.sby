[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top pcr_isolation_gate_formal -f rtl/pcr_burst.f formal/pcr_formal_reset.sv formal/pcr_isolation_gate_check.sv formal/pcr_bind_isolation_gate.sv formal/pcr_isolation_gate_formal.sv
prep -top pcr_isolation_gate_formal
async2sync

[files]
rtl rtl
formal dv/formal
