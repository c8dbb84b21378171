[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 90

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top pcr_top_formal -G BURST=1 -f rtl/pcr_burst.f formal/pcr_formal_reset.sv formal/pcr_apb_assume.sv formal/pcr_isolation_cut_check.sv formal/pcr_bind_isolation_cut.sv formal/pcr_top_formal.sv
prep -top pcr_top_formal
async2sync

[files]
rtl rtl
formal dv/formal
