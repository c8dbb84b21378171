# synthesis, through the Tcl script beside this file
# $(1) output folder, $(2) further words for the script (stage=read stops after reading the design)
# SYN_EXTRA holds words for every run, such as stages=DIR for the equivalence checker
synth_run = gatesyn tools/synth.tcl top=$(TOP) files=$(RTL_F) sdc=$(SYN_SDC) out=$(1) \
  threads=$(SYN_THREADS) effort=$(SYN_EFFORT) reset=$(SYN_RESET) $(addprefix param=,$(SYN_PARAMS)) $(addprefix lib=,$(SYN_LIBS)) \
  $(foreach pattern,$(SYN_DONT_USE),'dont_use=$(pattern)') $(SYN_EXTRA) $(2)

# log messages read by the report script
SYN_REPORT_OPTIONS := --fail-code SDC-002 --fail-code SDC-006 --estimate-code FLOW-040 --relaxed-code FLOW-042 \
  --no-failing-line 'no path is found'
