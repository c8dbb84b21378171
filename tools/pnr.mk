# layout of both builds at PNR_LANES, equivalence of each routed netlist and the gate-level
# test of each synthesized netlist, outside CI

PNR_DIR := $(BUILD)/pnr
PNR_LANES := 4
PNR_CORES ?= 3
PNR_CONFIG := syn/pnr/config.mk
PNR_SDC := syn/pnr/pcr_top.sdc
PNR_ROUTER := $(shell command -v laypnr)
PNR_CELL_MODELS := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v))
PNR_EQ_WALL_S ?= 3600

# one top-level test each, started from X
cont_GATE_F := dv/tb/top_gate.f
cont_GATE_TOP := tb
cont_GATE_TEST := smoke
cont_GATE_SEED := 11
burst_GATE_F := dv/tb/burst_gate.f
burst_GATE_TOP := tb_burst
burst_GATE_TEST := burst_basic
burst_GATE_SEED := 41

pnr_synth_dir = $(PNR_DIR)/$(1)/synth
pnr_flow_dir = $(abspath $(PNR_DIR))/$(1)/flow
pnr_results = $(call pnr_flow_dir,$(1))/results/asap7/pcr_$(1)/base
pnr_reports = $(call pnr_flow_dir,$(1))/reports/asap7/pcr_$(1)/base

.PHONY: $(foreach build,$(SHIPPED),pnr-synth-$(build) pnr-layout-$(build) eqcheck-$(build) gate-$(build))

# every step of both builds runs, and any failure fails the target at the end
pnr: tools
	@failed=0; for build in $(SHIPPED); do \
	  $(MAKE) --no-print-directory pnr-synth-$$build || { failed=1; echo "pnr-synth-$$build failed"; continue; }; \
	  for step in pnr-layout eqcheck gate; do \
	    $(MAKE) --no-print-directory $$step-$$build || { failed=1; echo "$$step-$$build failed"; }; \
	  done; \
	done; exit $$failed

eqcheck: tools
	@failed=0; for build in $(SHIPPED); do $(MAKE) --no-print-directory eqcheck-$$build || failed=1; done; exit $$failed

gate: tools
	@failed=0; for build in $(SHIPPED); do $(MAKE) --no-print-directory gate-$$build || failed=1; done; exit $$failed

$(addprefix pnr-synth-,$(SHIPPED)): pnr-synth-%:
	@$(MAKE) --no-print-directory synth-one RTL_F=$($*_F) SYN_SDC=$(PNR_SDC) SYN_THREADS=$(PNR_CORES) \
	  'SYN_PARAMS=LANES=$(PNR_LANES) BURST=$($*_BURST)' SYN_DIR=$(call pnr_synth_dir,$*) \
	  SYN_EXTRA=stages=$(call pnr_synth_dir,$*)/stages

# the flow starts from the synthesized netlist, so make is told not to rebuild it
$(addprefix pnr-layout-,$(SHIPPED)): pnr-layout-%:
	@test -x "$(PNR_ROUTER)" || { echo "error: laypnr is not on PATH" >&2; exit 1; }
	@test -s $(call pnr_synth_dir,$*)/pcr_top.v || { echo "error: no netlist, run make pnr-synth-$*" >&2; exit 1; }
	@rm -rf $(call pnr_flow_dir,$*)
	@mkdir -p $(call pnr_results,$*)
	@cp $(call pnr_synth_dir,$*)/pcr_top.v $(call pnr_results,$*)/1_2_yosys.v
	@cp $(PNR_SDC) $(call pnr_results,$*)/1_2_yosys.sdc
	@echo "layout of pcr_top LANES=$(PNR_LANES) BURST=$($*_BURST), log in $(call pnr_flow_dir,$*)/flow.log"
	@start=$$(date +%s); \
	cd $(call pnr_flow_dir,$*) && MAKEFLAGS= make -f $(FLOW_HOME)/Makefile \
	  -o $(call pnr_results,$*)/1_2_yosys.v -o $(call pnr_results,$*)/1_2_yosys.sdc \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NICKNAME=pcr_$* \
	  PCR_NETLIST=$(call pnr_results,$*)/1_2_yosys.v WORK_HOME=$(call pnr_flow_dir,$*) \
	  OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_CORES) finish > flow.log 2>&1; \
	status=$$?; echo $$(( $$(date +%s) - start )) > runtime_s; \
	if [ $$status -ne 0 ]; then tail -30 flow.log; echo "error: the flow exited with $$status" >&2; fi; \
	cd $(CURDIR) && python3 -B scripts/pnr_check.py --runtime $(call pnr_flow_dir,$*)/runtime_s \
	  $(call pnr_reports,$*) && test $$status -eq 0

# Only exit 0 passes. The checker refuses inputs in its working folder, so they lie one below.
# Where the reference has x, undriven nets or unique and priority cases, the job lets an x of
# the reference take any value, as the tool's notes ask.
$(addprefix eqcheck-,$(SHIPPED)): eqcheck-%:
	@test -s $(call pnr_results,$*)/6_final.v || { echo "error: no routed netlist, run make pnr-layout-$*" >&2; exit 1; }
	@rm -rf $(PNR_DIR)/$*/eq
	@mkdir -p $(PNR_DIR)/$*/eq/in
	@gatesyn ref --top $(TOP) -G LANES=$(PNR_LANES) -G BURST=$($*_BURST) -f $($*_F) \
	  --findings $(PNR_DIR)/$*/eq/in/findings.txt -o $(PNR_DIR)/$*/eq/in/ref.v > $(PNR_DIR)/$*/eq/ref.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/$*/eq/ref.log; exit 1; }
	@cp $(call pnr_results,$*)/6_final.v $(PNR_DIR)/$*/eq/in/net.v
	@cp -r $(call pnr_synth_dir,$*)/stages $(PNR_DIR)/$*/eq/in/stages
	@for library in $(SYN_LIBS); do \
	  case $$library in *.gz) gunzip -c $$library > $(PNR_DIR)/$*/eq/in/$$(basename $$library .gz);; \
	  *) cp $$library $(PNR_DIR)/$*/eq/in/;; esac; \
	done
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(TOP)'"; \
	  echo "verilog_design2_top: '$(TOP)'"; \
	  echo "liberty_files: [$$(cd $(PNR_DIR)/$*/eq && ls in/*.lib | sed "s/.*/'&'/" | paste -sd, -)]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $$(grep -qE '^(x|undriven|full_case|parallel_case) ' $(PNR_DIR)/$*/eq/in/findings.txt && echo dont_care || echo free)"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(PNR_EQ_WALL_S)"; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "report_json: 'report.json'"; \
	} > $(PNR_DIR)/$*/eq/job.yaml
	@echo "equivalence of the routed netlist of $* against its RTL, log in $(PNR_DIR)/$*/eq/eqcheck.log"
	@cd $(PNR_DIR)/$*/eq && start=$$(date +%s); \
	eqcheck --config job.yaml > eqcheck.log 2>&1; status=$$?; \
	echo "equivalence $* exit $$status in $$(( $$(date +%s) - start )) s"; \
	tail -5 eqcheck.log; exit $$status

# the netlist's top is renamed, so that the testbench's pcr_top is the shell holding the X check
$(addprefix gate-,$(SHIPPED)): gate-%:
	@test -s $(call pnr_synth_dir,$*)/pcr_top.v || { echo "error: no netlist, run make pnr-synth-$*" >&2; exit 1; }
	@test -n "$(PNR_CELL_MODELS)" || { echo "error: no cell models in $(FLOW_HOME)" >&2; exit 1; }
	@rm -rf $(PNR_DIR)/$*/gate
	@mkdir -p $(PNR_DIR)/$*/gate
	@sed 's/^module pcr_top\b/module pcr_top_netlist/' $(call pnr_synth_dir,$*)/pcr_top.v > $(PNR_DIR)/$*/gate/pcr_top_netlist.v
	@grep -q '^module pcr_top_netlist\b' $(PNR_DIR)/$*/gate/pcr_top_netlist.v || { echo "error: no module pcr_top in the netlist" >&2; exit 1; }
	@echo "gate-level test $($*_GATE_TEST) of $* from X, log in $(PNR_DIR)/$*/gate/sim.log"
	@start=$$(date +%s); \
	poppy sim --cache $(PNR_DIR)/$*/gate/cache -nospecify -f $($*_GATE_F) $(PNR_DIR)/$*/gate/pcr_top_netlist.v \
	  $(addprefix -v ,$(PNR_CELL_MODELS)) $(MODEL_C) --top $($*_GATE_TOP) --seed $($*_GATE_SEED) \
	  +TEST=$($*_GATE_TEST) +SEED=$($*_GATE_SEED) > $(PNR_DIR)/$*/gate/sim.log 2>&1; status=$$?; \
	echo "gate-level $* exit $$status in $$(( $$(date +%s) - start )) s"; \
	grep -E 'TEST .* (PASSED|FAILED)|control outputs known|no clock edge out of reset|ControlKnown' $(PNR_DIR)/$*/gate/sim.log | head -5; \
	test $$status -eq 0 && grep -q 'TEST $($*_GATE_TEST) PASSED' $(PNR_DIR)/$*/gate/sim.log \
	  && grep -q 'control outputs known on' $(PNR_DIR)/$*/gate/sim.log
