TEAM_TOOLS := gatesyn poppy

# file list of the top-level testbench for the simulator
top_SIM_F := dv/tb/top_sim.f
burst_SIM_F := dv/tb/burst_sim.f

# simulator, compile and run in one call
# $(1) file list, $(2) top, $(3) seed, $(4) plusargs and options
SIM_CACHE = $(BUILD)/sim-cache
# One thread a run, because the runs already go side by side on every core. With the default
# thread count a run took twice the CPU time and memory on a loaded machine.
sim_run = poppy sim --threads 1 --build-threads 1 --cache $(SIM_CACHE) -f $(1) $(MODEL_C) --top $(2) --seed $(3) $(4)

# $(1) seed of the start state, $(2) module started from random state
sim_random_init = --two-state=random:$(1) --two-state-module $(2)

# compile only, to tell a build error from a failing test
# $(1) file list, $(2) top, $(3) extra sources
sim_compile = poppy sim --lint-only --build-threads 1 --cache $(SIM_CACHE) -f $(1) $(MODEL_C) $(3) --top $(2)

# synthesis lint of the whole design
# $(1) top, $(2) list prefix, $(3) file list, $(4) further sources
elab_lint = gatesyn lint --top $(1) --rules chip --no-latches --portable --lists $(2) -f $(3) $(4)
