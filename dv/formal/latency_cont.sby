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
read_slang -D FORMAL --top pcr_top_formal -G BURST=0 -f rtl/pcr_cont.f formal/pcr_formal_reset.sv formal/pcr_apb_assume.sv formal/pcr_latency_check.sv formal/pcr_egress_check.sv formal/pcr_msdd_check.sv formal/pcr_bind_top.sv formal/pcr_top_formal.sv
prep -top pcr_top_formal
chformal -remove c:*u_egress_check.*
async2sync

[files]
rtl rtl
formal dv/formal
