[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top pcr_egress_formal +incdir+rtl rtl/pcr_pkg.sv rtl/pcr_egress.sv formal/pcr_formal_reset.sv formal/pcr_egress_check.sv formal/pcr_egress_formal.sv
prep -top pcr_egress_formal
async2sync

[files]
rtl rtl
formal dv/formal
