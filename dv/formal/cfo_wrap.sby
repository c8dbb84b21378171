[tasks]
v
r
step
ref
seed
ramp
cover

[options]
v: mode prove
v: depth 2
r: mode prove
r: depth 2
step: mode prove
step: depth 2
ref: mode prove
ref: depth 2
seed: mode prove
seed: depth 2
ramp: mode prove
ramp: depth 2
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top pcr_cfo_formal --blackboxed-module pcr_cfo_detector +incdir+rtl rtl/pcr_pkg.sv rtl/pcr_mem.sv rtl/pcr_delay.sv rtl/pcr_cfo_csa.sv rtl/pcr_cfo_detector.sv rtl/pcr_cfo_loop.sv rtl/pcr_cfo_tracker.sv rtl/pcr_cfo.sv formal/pcr_formal_reset.sv formal/pcr_cfo_check.sv formal/pcr_cfo_tracker_check.sv formal/pcr_cfo_loop_check.sv formal/pcr_bind_cfo.sv formal/pcr_cfo_formal.sv
cutpoint -blackbox
prep -top pcr_cfo_formal
# each task keeps the assertions it proves
v: chformal -assert -remove t:$check c:*.v_wraps %d
r: chformal -assert -remove t:$check c:*.r_wraps %d
step: chformal -assert -remove t:$check c:*.step_wraps %d
ref: chformal -assert -remove t:$check c:*.ref_wraps c:*.history_wraps %u %d
seed: chformal -assert -remove t:$check c:*.seed_wraps %d
ramp: chformal -assert -remove t:$check c:*.ramp_wraps c:*_lemma %u %d
cover: chformal -assert -remove t:$check

async2sync

[files]
rtl rtl
formal dv/formal
