[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top pcr_slice_miter_formal +incdir+rtl rtl/pcr_pkg.sv rtl/pcr_cfo_csa.sv rtl/pcr_slice.sv formal/pcr_slice_miter_formal.sv
prep -top pcr_slice_miter_formal
async2sync

[files]
rtl rtl
formal dv/formal
