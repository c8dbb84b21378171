[tasks]
tracker
detector
loop
ramp
cover

[options]
tracker: mode prove
tracker: depth 12
detector: mode prove
loop: mode prove
loop: depth 4
ramp: mode prove
cover: mode cover
cover: depth 20

[engines]
tracker: smtbmc bitwuzla
detector: abc pdr
loop: smtbmc bitwuzla
ramp: abc pdr
cover: smtbmc yices

[script]
detector: read_slang -D FORMAL --top pcr_isolation_cfo_formal -f rtl/pcr_burst.f formal/pcr_formal_reset.sv formal/pcr_isolation_cfo_check.sv formal/pcr_isolation_tracker_check.sv formal/pcr_isolation_detector_check.sv formal/pcr_isolation_loop_check.sv formal/pcr_bind_isolation_cfo.sv formal/pcr_isolation_cfo_formal.sv
tracker: read_slang -D FORMAL --top pcr_isolation_cfo_formal -f rtl/pcr_burst.f formal/pcr_formal_reset.sv formal/pcr_isolation_cfo_check.sv formal/pcr_isolation_tracker_check.sv formal/pcr_isolation_detector_check.sv formal/pcr_isolation_loop_check.sv formal/pcr_bind_isolation_cfo.sv formal/pcr_isolation_cfo_formal.sv
cover: read_slang -D FORMAL --top pcr_isolation_cfo_formal -f rtl/pcr_burst.f formal/pcr_formal_reset.sv formal/pcr_isolation_cfo_check.sv formal/pcr_isolation_tracker_check.sv formal/pcr_isolation_detector_check.sv formal/pcr_isolation_loop_check.sv formal/pcr_bind_isolation_cfo.sv formal/pcr_isolation_cfo_formal.sv
# the loops and the ramp take the detector's outputs free in every clock
loop: read_slang -D FORMAL --top pcr_isolation_cfo_formal --blackboxed-module pcr_cfo_detector -f rtl/pcr_burst.f formal/pcr_formal_reset.sv formal/pcr_isolation_cfo_check.sv formal/pcr_isolation_tracker_check.sv formal/pcr_isolation_detector_check.sv formal/pcr_isolation_loop_check.sv formal/pcr_bind_isolation_cfo.sv formal/pcr_isolation_cfo_formal.sv
ramp: read_slang -D FORMAL --top pcr_isolation_cfo_formal --blackboxed-module pcr_cfo_detector -f rtl/pcr_burst.f formal/pcr_formal_reset.sv formal/pcr_isolation_cfo_check.sv formal/pcr_isolation_tracker_check.sv formal/pcr_isolation_detector_check.sv formal/pcr_isolation_loop_check.sv formal/pcr_bind_isolation_cfo.sv formal/pcr_isolation_cfo_formal.sv
loop: cutpoint -blackbox
ramp: cutpoint -blackbox
prep -top pcr_isolation_cfo_formal
# each task keeps the assertions it proves
tracker: chformal -assert -remove t:$check c:*.tracker_* %d
detector: chformal -assert -remove t:$check c:*.detector_* %d
loop: chformal -assert -remove t:$check c:*.loop_* %d
ramp: chformal -assert -remove t:$check c:*.cfo_* %d
cover: chformal -assert -remove t:$check
async2sync

[files]
rtl rtl
formal dv/formal
