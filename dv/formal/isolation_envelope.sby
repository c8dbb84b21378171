[tasks]
start
queue
cover

[options]
start: mode prove
queue: mode prove
queue: depth 2
cover: mode cover
cover: depth 80

[engines]
start: abc pdr
queue: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top pcr_isolation_envelope_formal -f rtl/pcr_ingress_envelope.f formal/pcr_formal_reset.sv formal/pcr_isolation_envelope_check.sv formal/pcr_bind_isolation_envelope.sv formal/pcr_isolation_envelope_formal.sv
prep -top pcr_isolation_envelope_formal
# each task keeps the assertions it proves
start: chformal -assert -remove t:$check c:*.envelope_start_clear %d
queue: chformal -assert -remove t:$check c:*.envelope_head_current c:*.envelope_queue_lemma %u %d
cover: chformal -assert -remove t:$check
async2sync

[files]
rtl rtl
formal dv/formal
