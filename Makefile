BUILD ?= build
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 600
export JOBS TEST_TIMEOUT

TOP := pcr_top
RTL_F := rtl/pcr_cont.f
LINT_LANES := 48 4

# shipped builds, each a file list and a BURST value
SHIPPED := cont burst
cont_F := rtl/pcr_cont.f
cont_BURST := 0
burst_F := rtl/pcr_burst.f
burst_BURST := 1
SHIPPED_F := $(foreach build,$(SHIPPED),$($(build)_F))
RTL_SRC := $(wildcard rtl/*.sv rtl/*.svh rtl/*.f)

MODEL_C := $(filter-out %_selftest.c,$(wildcard dv/model/*.c))
DV_SRC := $(wildcard dv/model/*.[ch] dv/tb/* dv/unit/* dv/formal/*.sv dv/formal/*.f)
RANDOM_INIT_SEED := 7

include tools/tools.mk

OPEN_TOOLS := verilator slang yosys sby eqy gcc g++ python3 timeout shuf flock

# test suites: top level, then the unit testbenches
SUITES := top cfo msdd pream burst
top_TOP := tb
top_VL_F := dv/tb/top_verilator.f
top_LIST := dv/tb/tests.txt
top_MODE := each
top_RANDOM_INIT_MODULE := pcr_top
cfo_TOP := tb_pcr_cfo
cfo_SIM_F := dv/unit/tb_pcr_cfo.f
cfo_VL_F := dv/unit/tb_pcr_cfo.f
cfo_LIST := dv/unit/tests_cfo.txt
cfo_MODE := all
cfo_RANDOM_INIT_MODULE := pcr_cfo
msdd_TOP := tb_pcr_msdd
msdd_SIM_F := dv/unit/tb_pcr_msdd.f
msdd_VL_F := dv/unit/tb_pcr_msdd.f
msdd_LIST := dv/unit/tests_msdd.txt
msdd_MODE := all
msdd_RANDOM_INIT_MODULE := pcr_msdd
pream_TOP := tb_pcr_pream
pream_SIM_F := dv/unit/tb_pcr_pream.f
pream_VL_F := dv/unit/tb_pcr_pream.f
pream_LIST := dv/unit/tests_pream.txt
pream_MODE := all
pream_RANDOM_INIT_MODULE := pcr_pream
burst_TOP := tb_burst
burst_VL_F := dv/tb/burst_verilator.f
burst_LIST := dv/tb/tests_burst.txt
burst_MODE := each
burst_RANDOM_INIT_MODULE := pcr_top

# every Verilator build of the test suites counts lines and branches and samples the cover points,
# so make coverage only merges what make test leaves in $(BUILD)/test/coverage
COV_SOURCES := dv/tb/pcr_tb_cov.sv
# the counters that coverage puts into functions make their calls inside assertions look
# like side effects
COV_FLAGS := --coverage-line --coverage-user -Wno-SIDEEFFECT

# a sub-make joins the job slots of a parallel make that runs several CI steps side by side, and
# takes JOBS slots of its own otherwise. The scripts of the steps take slots the same way.
sub_jobs = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j$(JOBS))
vl_jobs = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j$(VL_BUILD_JOBS))

# Verilation and the C++ compile are separate steps, and the compile is a sub-make that takes its
# compilers from the job slots. Verilator packs the generated code into VL_GROUPS files of each
# kind, because its default of one file per compiler made each compiler of a 48-lane testbench
# take up to 3 GB. A verilation of the top-level or burst testbench takes up to 5 GB, so these two
# take one lock in turn.
VL_GROUPS ?= 32
# Verilator leaves the 70 to 100 files of a unit testbench unpacked at 32 groups, which cost
# about a quarter more compile time in the pream unit than 8 groups
VL_UNIT_GROUPS ?= 8
# compilers of a build outside a parallel make
VL_BUILD_JOBS ?= 3
VL_LOCKED := top burst
VL_LOCK = flock $(BUILD)/verilator.lock
VERILATE := verilator --cc --exe --main --timing --assert --x-initial unique --x-assign unique \
  -CFLAGS -O0 $(COV_FLAGS)

.DELETE_ON_ERROR:
.PHONY: all tools lint elab nomul test plan mutants-draw mutants clean coverage

all: lint test elab

tools:
	@for tool in $(OPEN_TOOLS) $(TEAM_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "error: $$tool is not on PATH" >&2; exit 1; }; \
	done

# lint

LINT_RUNS := $(foreach build,$(SHIPPED),$(foreach lanes,$(LINT_LANES),lint-$(build)-$(lanes)))

.PHONY: lint-waivers $(LINT_RUNS)

lint: lint-waivers $(LINT_RUNS)

lint-waivers:
	@if grep -n 'lint_off' $(filter-out %.f,$(RTL_SRC)); then \
	  echo "error: lint waivers belong in lint/" >&2; exit 1; fi

# $(1) build, $(2) lanes
define lint_run
lint-$(1)-$(2): tools $$($(1)_F)
	@echo "lint $$($(1)_F) LANES=$(2) BURST=$$($(1)_BURST)"
	@verilator --lint-only -Wall lint/verilator.vlt -f $$($(1)_F) --top-module $$(TOP) \
	  -GLANES=$(2) -GBURST=$$($(1)_BURST)
	@slang -f lint/slang.f -f $$($(1)_F) --top $$(TOP) -G LANES=$(2) -G BURST=$$($(1)_BURST) -q
endef
$(foreach build,$(SHIPPED),$(foreach lanes,$(LINT_LANES),$(eval $(call lint_run,$(build),$(lanes)))))

# elaboration checks

# the synthesis lint takes no parameter, so the burst build is read through a wrapper top
cont_ELAB_TOP := $(TOP)
cont_ELAB_EXTRA :=
burst_ELAB_TOP := pcr_top_burst
burst_ELAB_EXTRA := syn/pcr_top_burst.sv

ELAB_RUNS := $(addprefix elab-,$(SHIPPED))
NOMUL_RUNS := $(foreach build,$(SHIPPED),$(foreach lanes,$(LINT_LANES),nomul-$(build)-$(lanes)))

.PHONY: $(ELAB_RUNS) $(NOMUL_RUNS)

elab: nomul $(ELAB_RUNS)

$(ELAB_RUNS): elab-%: tools $(SHIPPED_F) syn/pcr_top_burst.sv
	@mkdir -p $(BUILD)/elab/$*
	@echo "synthesis lint $($*_F) top $($*_ELAB_TOP)"
	@$(call elab_lint,$($*_ELAB_TOP),$(BUILD)/elab/$*/,$($*_F),$($*_ELAB_EXTRA))

# the coarse steps take minutes at full size, so LANES=48 stops after proc
NOMUL_STEPS_48 := :coarse
NOMUL_STEPS_4 :=

nomul: $(NOMUL_RUNS)

# $(1) build, $(2) lanes
define nomul_run
nomul-$(1)-$(2): tools $$($(1)_F)
	@mkdir -p $$(BUILD)/nomul
	@echo "multiplier check $$($(1)_F) LANES=$(2) BURST=$$($(1)_BURST)"
	@yosys -q -l $$(BUILD)/nomul/$(1)_lanes$(2).log -p "read_slang --no-proc --keep-hierarchy \
	  --unroll-limit 1000000 -f $$($(1)_F) --top $$(TOP) -G LANES=$(2) -G BURST=$$($(1)_BURST); \
	  script syn/nomul.ys $$(NOMUL_STEPS_$(2))" >/dev/null
endef
$(foreach build,$(SHIPPED),$(foreach lanes,$(LINT_LANES),$(eval $(call nomul_run,$(build),$(lanes)))))

# tests

$(BUILD)/model/selftest: $(wildcard dv/model/*.[ch])
	@mkdir -p $(@D)
	rm -f $@
	gcc -std=c99 -O2 -Wall -Werror -DPCR_MODEL_NO_SVDPI -Idv/model -o $@ \
	  dv/model/pcr_model_selftest.c $(MODEL_C) -lm

# the model is compiled as C, since Verilator would compile it as C++
$(BUILD)/vl/libmodel.a: $(wildcard dv/model/*.[ch])
	@mkdir -p $(@D)/model
	rm -f $@
	set -e; for source in $(MODEL_C); do \
	  gcc -std=c99 -O2 -Wall -I$$(verilator --getenv VERILATOR_ROOT)/include/vltstd -Idv/model \
	    -c $$source -o $(@D)/model/$$(basename $$source .c).o; \
	done
	ar rcs $@ $(@D)/model/*.o

define verilator_build
$(BUILD)/vl/$(1)/V$$($(1)_TOP): $$(RTL_SRC) $$(DV_SRC) $$(COV_SOURCES) $(BUILD)/vl/libmodel.a
	@mkdir -p $$(@D)
	rm -f $$@
	@echo "verilate $(1) started $$$$(date +%T)"
	@$(if $(filter $(1),$(VL_LOCKED)),$(VL_LOCK)) $$(VERILATE) \
	  --output-groups $(if $(filter $(1),$(VL_LOCKED)),$$(VL_GROUPS),$$(VL_UNIT_GROUPS)) \
	  -f $$($(1)_VL_F) $$(COV_SOURCES) $(abspath $(BUILD))/vl/libmodel.a \
	  -LDFLAGS -lm --top-module $$($(1)_TOP) -Mdir $$(@D) -o V$$($(1)_TOP) > $$(@D)/build.log 2>&1 \
	  || { tail -40 $$(@D)/build.log; exit 1; }
	@echo "compile $(1) started $$$$(date +%T)"
	@$$(MAKE) --no-print-directory $$(vl_jobs) -C $$(@D) -f V$$($(1)_TOP).mk >> $$(@D)/build.log 2>&1 \
	  || { tail -40 $$(@D)/build.log; exit 1; }
	@echo "build $(1) done $$$$(date +%T)"
endef
$(foreach suite,$(SUITES),$(eval $(call verilator_build,$(suite))))

VL_BINARIES := $(foreach suite,$(SUITES),$(BUILD)/vl/$(suite)/V$($(suite)_TOP))

# one plan line per run: name, tests it must report (- for a closing count), command
# test lists hold "name seed" per line, and the first entry also runs from a random start state
plan_line = printf '%s\t%s\t%s\n' '$(1)' '$(2)' '$(3)' >> $@;
test_list = $(shell sed -e 's/\#.*//' -e '/^[[:space:]]*$$/d' -e 's/[[:space:]][[:space:]]*/:/g' $(1))
entry_name = $(word 1,$(subst :, ,$(1)))
entry_seed = $(or $(word 2,$(subst :, ,$(1))),1)
sim_command = $(call sim_run,$($(1)_SIM_F),$($(1)_TOP),$(3),$(2) +SEED=$(3))
vl_command = $(BUILD)/vl/$(1)/V$($(1)_TOP) $(2) +SEED=$(3) +verilator+seed+$(3) \
  +verilator+coverage+file+$(abspath $(BUILD))/test/coverage/$(4).dat
random_init_sim = $(call sim_random_init,$(RANDOM_INIT_SEED),$($(1)_RANDOM_INIT_MODULE))
random_init_vl = +verilator+rand+reset+2

# a suite in "each" mode runs every test alone, selected by +TEST, and names the run by test and seed
each_runs = \
  $(foreach entry,$(call test_list,$($(1)_LIST)), \
    $(call plan_line,$(1).sim.$(call entry_name,$(entry)).$(call entry_seed,$(entry)),$(call entry_name,$(entry)),$(call sim_command,$(1),+TEST=$(call entry_name,$(entry)),$(call entry_seed,$(entry)))) \
    $(call plan_line,$(1).verilator.$(call entry_name,$(entry)).$(call entry_seed,$(entry)),$(call entry_name,$(entry)),$(call vl_command,$(1),+TEST=$(call entry_name,$(entry)),$(call entry_seed,$(entry)),$(1).verilator.$(call entry_name,$(entry)).$(call entry_seed,$(entry))))) \
  $(foreach entry,$(firstword $(call test_list,$($(1)_LIST))), \
    $(call plan_line,$(1).sim.random_init.$(call entry_name,$(entry)).$(call entry_seed,$(entry)),$(call entry_name,$(entry)),$(call sim_command,$(1),+TEST=$(call entry_name,$(entry)) $(call random_init_sim,$(1)),$(call entry_seed,$(entry)))) \
    $(call plan_line,$(1).verilator.random_init.$(call entry_name,$(entry)).$(call entry_seed,$(entry)),$(call entry_name,$(entry)),$(call vl_command,$(1),+TEST=$(call entry_name,$(entry)) $(random_init_vl),$(call entry_seed,$(entry)),$(1).verilator.random_init.$(call entry_name,$(entry)).$(call entry_seed,$(entry)))))

# a suite in "all" mode runs its whole list in one simulation
all_runs = \
  $(call plan_line,$(1).sim,$(foreach entry,$(call test_list,$($(1)_LIST)),$(call entry_name,$(entry))),$(call sim_command,$(1),,1)) \
  $(call plan_line,$(1).verilator,$(foreach entry,$(call test_list,$($(1)_LIST)),$(call entry_name,$(entry))),$(call vl_command,$(1),,1,$(1).verilator)) \
  $(call plan_line,$(1).sim.random_init,$(foreach entry,$(call test_list,$($(1)_LIST)),$(call entry_name,$(entry))),$(call sim_command,$(1),$(call random_init_sim,$(1)),1)) \
  $(call plan_line,$(1).verilator.random_init,$(foreach entry,$(call test_list,$($(1)_LIST)),$(call entry_name,$(entry))),$(call vl_command,$(1),$(random_init_vl),1,$(1).verilator.random_init))

$(BUILD)/test/plan.tsv: Makefile tools/tools.mk $(foreach suite,$(SUITES),$($(suite)_LIST))
	@mkdir -p $(@D)
	@rm -f $@
	@$(call plan_line,model.selftest,-,$(BUILD)/model/selftest)
	@$(foreach target,$(PERF_TESTS),$(call plan_line,perf.$(target),$(target),python3 -B dv/perf/pcr_targets.py $(target) --driver $(BUILD)/perf/pcr_perf --jobs $${JOBS:-1}))
	@$(foreach suite,$(SUITES),$(call $($(suite)_MODE)_runs,$(suite)))

plan: $(BUILD)/test/plan.tsv

# The runs go in groups of one make job each. The group of a suite builds its Verilator binary and
# runs on it, and the group "other" holds the model self-test, the performance targets and the
# simulator runs, which need no long build. A failed build fails only the runs of its group, and
# test reports every run of the plan at the end.
TEST_GROUPS := burst top other cfo msdd pream
TEST_LOGS := $(BUILD)/test/logs
group_builds = $(if $(filter other,$(1)),$(BUILD)/model/selftest $(PERF_DRIVER),$(BUILD)/vl/$(1)/V$($(1)_TOP))

$(BUILD)/test/groups/%.tsv: $(BUILD)/test/plan.tsv
	@mkdir -p $(@D)
	@awk -F'\t' -v group=$* '{ split($$1, name, "."); \
	  if ((name[2] == "verilator" ? name[1] : "other") == group) print }' $< > $@

.PHONY: test-start $(addprefix test-,$(TEST_GROUPS))

test-start:
	@rm -rf $(TEST_LOGS) $(BUILD)/test/coverage
	@mkdir -p $(TEST_LOGS) $(BUILD)/test/coverage

$(addprefix test-,$(filter-out other,$(TEST_GROUPS))): $(BUILD)/vl/libmodel.a

$(addprefix test-,$(TEST_GROUPS)): test-%: tools $(BUILD)/test/groups/%.tsv | test-start
	-@$(MAKE) --no-print-directory $(sub_jobs) $(call group_builds,$*)
	@scripts/run_tests.sh --runs-only $(BUILD)/test/groups/$*.tsv dv/known_failures.txt $(TEST_LOGS)

test: tools $(BUILD)/test/plan.tsv $(addprefix test-,$(TEST_GROUPS))
	@scripts/run_tests.sh --report-only $(BUILD)/test/plan.tsv dv/known_failures.txt $(TEST_LOGS)

# formal proofs at LANES = 4, one .sby file each, any result but a pass fails

FORMAL_DIR := $(BUILD)/formal
FORMAL_PROOFS := $(basename $(notdir $(wildcard dv/formal/*.sby)))

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

formal: tools
	@test -n "$(FORMAL_PROOFS)" || { echo "error: no proofs in dv/formal" >&2; exit 1; }
	@rm -rf $(FORMAL_DIR)
	@mkdir -p $(FORMAL_DIR)
	@$(MAKE) --no-print-directory -k $(sub_jobs) $(addprefix formal-,$(FORMAL_PROOFS))

# abc hangs under a long TMPDIR
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@echo "formal $*"
	@start=$$(date +%s); \
	TMPDIR=/tmp sby -f --prefix $(abspath $(FORMAL_DIR))/$* dv/formal/$*.sby > $(FORMAL_DIR)/$*.log 2>&1; \
	status=$$?; \
	grep -E 'DONE|failed assertion|unreached cover|summary: +(reached|engine)' $(FORMAL_DIR)/$*.log; \
	if grep -q 'is used but has no driver' $(FORMAL_DIR)/$*.log; then \
	  grep -o 'Wire .* is used but has no driver' $(FORMAL_DIR)/$*.log | sort -u; \
	  echo "error: formal $* reads a wire that the proof front end left undriven" >&2; status=1; fi; \
	echo "formal $* exit $$status in $$(( $$(date +%s) - start )) s"; \
	exit $$status

# mutants

sim-compile-%: tools
	$(call sim_compile,$($*_SIM_F),$($*_TOP))

mutants-draw: $(BUILD)/test/plan.tsv
	python3 scripts/mutant_draw.py dv/mutants/table.rst $(BUILD)/test/plan.tsv

# MUTANTS selects rows by id or unit name, all rows without it
mutants:
	python3 scripts/mutant_run.py dv/mutants/table.rst $(BUILD)/mutants $(MUTANTS)

# coverage of the RTL under the unit and top-level tests, and the test plan's cover points

COV_DIR := $(BUILD)/coverage
# the specification's target, in percent of the lines and of the branches
COV_TARGET := 90

# Runs whose data is missing, older than their binary or from a run that did not pass are
# repeated here, and the known failures stay out of the figures.
# coverage reads what the test runs leave, so it waits for them when both are goals
coverage: tools $(BUILD)/test/plan.tsv | $(filter test,$(MAKECMDGOALS))
	-@$(MAKE) --no-print-directory -k $(sub_jobs) $(BUILD)/vl/libmodel.a $(VL_BINARIES)
	@rm -rf $(COV_DIR)
	@mkdir -p $(COV_DIR) $(BUILD)/test/coverage
	@python3 -B scripts/coverage_runs.py $(BUILD)/test/plan.tsv dv/known_failures.txt $(BUILD)/test/logs \
	  $(COV_DIR)
	@tests=0; if [ -s $(COV_DIR)/plan.tsv ]; then \
	  echo "$$(wc -l < $(COV_DIR)/plan.tsv) runs without current coverage data"; \
	  scripts/run_tests.sh $(COV_DIR)/plan.tsv $(COV_DIR)/known.txt $(COV_DIR)/logs; tests=$$?; \
	fi; \
	python3 -B scripts/coverage_report.py --plan doc/verification/plan.rst \
	  --line-target $(COV_TARGET) --branch-target $(COV_TARGET) --holes $(COV_DIR)/holes.txt \
	  $$(cat $(COV_DIR)/data.txt) > $(COV_DIR)/report.txt 2>&1; \
	report=$$?; cat $(COV_DIR)/report.txt; \
	test $$tests -eq 0 -a $$report -eq 0

clean:
	rm -rf $(BUILD)

# synthesis of both builds for ASAP7 at the slow corner, one run each through synth-one

SYN_DIR := $(BUILD)/synth
SYN_SDC := syn/pcr_top.sdc
SYN_PARAMS := LANES=48 BURST=0
SYN_RESET := rst_ni
SYN_THREADS ?= 2
SYN_EFFORT ?= medium
FLOW_HOME ?= /opt/orfs/flow
SYN_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIBS := $(addprefix $(SYN_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

include tools/synth.mk

.PHONY: synth synth-one
# the shipped builds fail on negative slack, a run of synth-one alone only reports it
synth: tools
	@set -e; $(foreach build,$(SHIPPED),$(MAKE) --no-print-directory synth-one RTL_F=$($(build)_F) \
	  'SYN_PARAMS=LANES=48 BURST=$($(build)_BURST)' SYN_DIR=$(BUILD)/synth/$(build) SYN_REQUIRE_MET=1;)

synth-one: tools $(RTL_F) $(SYN_SDC)
	@rm -rf $(SYN_DIR)
	@mkdir -p $(SYN_DIR)
	@echo "synthesis of $(TOP) $(SYN_PARAMS), log in $(SYN_DIR)/synth.log"
	@$(call synth_run,$(SYN_DIR),stage=read) > $(SYN_DIR)/read.log 2>&1 || { cat $(SYN_DIR)/read.log; exit 1; }
	@start=$$(date +%s); \
	$(call synth_run,$(SYN_DIR)) > $(SYN_DIR)/synth.out 2> $(SYN_DIR)/synth.log; status=$$?; \
	echo $$(( $$(date +%s) - start )) > $(SYN_DIR)/runtime_s; \
	if [ $$status -ne 0 ]; then tail -20 $(SYN_DIR)/synth.log; echo "error: synthesis exited with $$status" >&2; exit 1; fi
	python3 scripts/synth_report.py $(SYN_DIR) $(SYN_REPORT_OPTIONS) $(if $(SYN_REQUIRE_MET),--require-met)

# performance figures of the bit-exact model, one target per figure

PERF_DIR := $(BUILD)/perf
PERF_DRIVER := $(PERF_DIR)/pcr_perf
PERF_TARGETS := theory penalty capture chirp lookahead review genie acquisition burst_capture \
  burst_chirp
# targets with a stated limit also run in make test
# PERF_OPTIONS=--rate-seed runs the burst targets with CTRL.RATE_SEED set
PERF_OPTIONS ?=
PERF_TESTS := theory penalty capture chirp review acquisition burst_capture burst_chirp

.PHONY: perf $(PERF_TARGETS)

$(PERF_DRIVER): dv/perf/pcr_perf.c $(wildcard dv/model/*.[ch])
	@mkdir -p $(@D)
	rm -f $@
	gcc -std=c99 -O2 -Wall -Werror -DPCR_MODEL_NO_SVDPI -DPCR_CHANNEL_NO_SVDPI -Idv/model -o $@ \
	  dv/perf/pcr_perf.c $(MODEL_C) -lm

$(PERF_TARGETS): $(PERF_DRIVER)
	python3 -B dv/perf/pcr_targets.py $@ --driver $(PERF_DRIVER) --jobs $(JOBS) $(PERF_OPTIONS)

perf: $(PERF_TARGETS)

# layout, equivalence of the routed netlists and the gate-level test at 4 lanes, outside CI

.PHONY: pnr eqcheck gate
include tools/pnr.mk
