# Commands of the team's synthesis, layout, simulation and equivalence tools.
# The Makefile calls only the variables below.

TOOLS := gatesyn laypnr poppy eqcheck

# Simulator run of one bench: file list, top, seed, module started from random
# two-state values (optional). Runs go in parallel under make -j, so each
# simulation keeps to one thread.
SIM_THREADS ?= 1
SIM_RUN = poppy sim -f $(1) --top $(2) --seed $(3) +seed=$(3) --threads $(SIM_THREADS) \
	$(if $(strip $(4)),--two-state=random:$(3) --two-state-module $(strip $(4)))

# Compile and elaborate a bench without running it
SIM_CHECK = poppy sim --lint-only -f $(1) --top $(2)

# Synthesis lint: file lists, top, macro simulation models (kept as black boxes).
# Latches, combinational loops, undriven and multiply driven nets are refused.
ELAB_RUN = gatesyn lint --top $(2) --rules chip --no-latches --blackbox czn_clock_gate \
	--ours syn/asap7_cells.sv --empty-blackboxes \
	$(foreach m,$(3),--ours $(m) --blackbox $(basename $(notdir $(m)))) \
	$(addprefix -f ,$(1))

# Synthesis of one top: top, output folder, constraints, file list, Liberty files
# (macro libraries last, because the first file sets the time unit). SYNTH_PARAMS holds
# name=value overrides of the top's parameters.
SYNTH_RUN = SYNTH_PARAMS='$(SYNTH_PARAMS)' gatesyn tools/synth.tcl $(1) $(2) $(3) $(4) $(SYNTH_THREADS) $(5)

# Timing of a build linked from netlists: top, output folder, constraints, top netlist, file
# naming the unit netlists, Liberty files
SYNTH_LINK_RUN = gatesyn tools/synth_link.tcl $(1) $(2) $(3) $(4) $(5) $(SYNTH_THREADS) $(6)

# One line per tool with the version it reports
TOOL_VERSIONS = gatesyn --version | head -n 1; laypnr -version | head -n 1; \
	poppy --version | head -n 1; eqcheck --version | head -n 1

# Stock layout flow with the router in place of OpenROAD: run folder, layout
# config, further make arguments
LAYOUT_EXE := $(shell command -v laypnr)
LAYOUT_RUN = $(MAKE) --no-print-directory -C $(1) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(2) OPENROAD_EXE=$(LAYOUT_EXE) $(3)

# Equivalence of a netlist with its RTL: top, run folder, file list, netlist,
# stages folder of its synthesis, time budget in seconds, Liberty files
EQUIV_RUN = tools/eqcheck.sh $(1) $(2) $(3) $(4) $(5) $(6) $(7)

# Run of a bench with several tops: file list, tops, seed, further options
SIM_RUN_TOPS = poppy sim -f $(1) $(addprefix --top ,$(2)) --seed $(3) +seed=$(3) --threads $(SIM_THREADS) $(4)

# A netlist with the cell models: specify blocks off, so no timing
SIM_NETLIST_OPTS = -nospecify

# A macro definition, and the switching activity (SAIF) of one instance from a time in
# picoseconds to the end of the run
SIM_DEFINE = -D$(1)
SIM_ACTIVITY = --activity $(1) --activity-scope $(2) --activity-from $(3)

# Power of a netlist with activity, by the router running an OpenROAD script (OpenSTA's
# own binary ran out of memory on the whole small build)
POWER_RUN = laypnr -exit $(1)
