[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top pcr_regs_fifo_formal +incdir+rtl rtl/pcr_pkg.sv rtl/pcr_mem.sv rtl/pcr_regs_fifo.sv formal/pcr_formal_reset.sv formal/pcr_regs_fifo_check.sv formal/pcr_regs_fifo_formal.sv
prep -top pcr_regs_fifo_formal
async2sync

[files]
rtl rtl
formal dv/formal
