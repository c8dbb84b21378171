[tasks]
flops
memory
cover

[options]
flops: mode prove
flops: depth 11
memory: mode prove
memory: depth 11
cover: mode cover
cover: depth 14

[engines]
flops: smtbmc bitwuzla
memory: smtbmc bitwuzla
cover: smtbmc yices

[script]
# the data path of the burst build at four lanes, and the narrowest line that takes the memory
flops: read_slang -D FORMAL --top pcr_isolation_delay_formal -G WIDTH=264 +incdir+rtl rtl/pcr_pkg.sv rtl/pcr_mem.sv rtl/pcr_delay.sv formal/pcr_formal_reset.sv formal/pcr_isolation_delay_check.sv formal/pcr_isolation_delay_formal.sv
memory: read_slang -D FORMAL --top pcr_isolation_delay_formal -G WIDTH=456 +incdir+rtl rtl/pcr_pkg.sv rtl/pcr_mem.sv rtl/pcr_delay.sv formal/pcr_formal_reset.sv formal/pcr_isolation_delay_check.sv formal/pcr_isolation_delay_formal.sv
cover: read_slang -D FORMAL --top pcr_isolation_delay_formal -G WIDTH=456 +incdir+rtl rtl/pcr_pkg.sv rtl/pcr_mem.sv rtl/pcr_delay.sv formal/pcr_formal_reset.sv formal/pcr_isolation_delay_check.sv formal/pcr_isolation_delay_formal.sv
prep -top pcr_isolation_delay_formal
async2sync

[files]
rtl rtl
formal dv/formal
