[tasks]
prove burst
cover burst
prove_cont prove cont
cover_cont cover cont

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
burst: read_slang -D FORMAL --top pcr_regs_formal -G BURST=1 +incdir+rtl rtl/pcr_pkg.sv rtl/pcr_mem.sv rtl/pcr_regs_fifo.sv formal/pcr_formal_reset.sv formal/pcr_apb_assume.sv formal/pcr_regs_check.sv rtl/pcr_regs.sv formal/pcr_regs_formal.sv
cont: read_slang -D FORMAL --top pcr_regs_formal -G BURST=0 +incdir+rtl rtl/pcr_pkg.sv rtl/pcr_mem.sv rtl/pcr_regs_fifo.sv formal/pcr_formal_reset.sv formal/pcr_apb_assume.sv formal/pcr_regs_check.sv rtl/pcr_regs.sv formal/pcr_regs_formal.sv
prep -top pcr_regs_formal
async2sync

[files]
rtl rtl
formal dv/formal
