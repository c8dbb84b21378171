[tasks]
lane0
lane1
lane2
lane3
step
cover

[options]
lane0: mode prove
lane0: depth 4
lane1: mode prove
lane1: depth 4
lane2: mode prove
lane2: depth 4
lane3: mode prove
lane3: depth 4
step: mode prove
step: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top pcr_cfo_formal --blackboxed-module pcr_cfo_detector +incdir+rtl rtl/pcr_pkg.sv rtl/pcr_mem.sv rtl/pcr_delay.sv rtl/pcr_cfo_csa.sv rtl/pcr_cfo_detector.sv rtl/pcr_cfo_loop.sv rtl/pcr_cfo_tracker.sv rtl/pcr_cfo.sv formal/pcr_formal_reset.sv formal/pcr_cfo_check.sv formal/pcr_cfo_tracker_check.sv formal/pcr_cfo_loop_check.sv formal/pcr_bind_cfo.sv formal/pcr_cfo_formal.sv
cutpoint -blackbox
prep -top pcr_cfo_formal
# each task keeps the assertions it proves
lane0: chformal -assert -remove t:$check c:*g_lane?0?.derotation_wraps c:*_lemma %u %d
lane1: chformal -assert -remove t:$check c:*g_lane?1?.derotation_wraps c:*_lemma %u %d
lane2: chformal -assert -remove t:$check c:*g_lane?2?.derotation_wraps c:*_lemma %u %d
lane3: chformal -assert -remove t:$check c:*g_lane?3?.derotation_wraps c:*_lemma %u %d
step: chformal -assert -remove t:$check c:*.output_in_step c:*_lemma %u %d
cover: chformal -assert -remove t:$check

async2sync

[files]
rtl rtl
formal dv/formal
