[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top pcr_egress_miter_formal +incdir+rtl rtl/pcr_pkg.sv rtl/pcr_egress.sv formal/pcr_egress_miter_formal.sv
prep -top pcr_egress_miter_formal
async2sync

[files]
rtl rtl
formal dv/formal
