# Team tool settings, included by the Makefile

SIM ?= poppy

# Simulator
# Fields in braces are filled per test: {top} {flist} {seed} {dir} {extra} {sources} {plusargs}
SIM_BUILD = poppy elab --top {top} -f {flist} {sources}
SIM_RUN = poppy sim --threads 1 --top {top} --seed {seed} -f {flist} {extra}
# Ends a run at its first error, for mutant runs, where any error kills
SIM_STOP_ON_ERROR = --stop-after-errors 1
# Random start state of one module: {module} and {seed} are filled per run
SIM_RANDOM_INIT = --two-state=random:{seed} --two-state-module {module}

# Logic checks: latches, loops, undriven and multiply driven nets
# $(1) top, $(2) flat file list, $(3) file that names trusted models, one a line
ELAB_BLACKBOX ?=
elab_check = gatesyn lint --top $(1) --rules chip --no-latches \
  $(addprefix --blackbox ,$(ELAB_BLACKBOX)) $(if $(3),$$(sed 's/^/--ours /' $(3))) -f $(2)

# Synthesis
# $(1) top, $(2) flat file list, $(3) SDC, $(4) output folder, $(5) Liberty files
# SYN_AIM is the share of the period that the layout estimate is built for (tools/README.rst)
SYN_AIM ?= 0.9
SYN_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_SLOW_LIBS = $(addprefix $(SYN_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_SCRIPT := tools/synth.tcl
syn_run = SYN_THREADS=$(NPROC) SYN_UNITS="$(SYN_UNITS)" SYN_AIM=$(SYN_AIM) gatesyn $(SYN_SCRIPT) $(1) $(2) $(3) $(4) $(5)

# A constraint that does not apply is only a warning, so it fails the run here.
syn_check = ! grep 'SDC-002' $(1)/synth.log && \
  awk '/^worst slack/ { found = 1; bad = ($$3 < 0) } END { exit !found || bad }' $(1)/results.rpt

# Equivalence check of a netlist against the RTL of its top
# $(1) top, $(2) flat file list, $(3) netlist, $(4) synthesis stages folder, $(5) run folder,
# $(6) models of the RAM macros, which become boxes
EQ_BUDGET ?= 1800
eq_run = tools/eq_check.sh $(1) $(2) $(3) $(4) $(5) $(EQ_BUDGET) $(SYN_SLOW_LIBS) -- $(6)

# Router, in the stock layout flow in place of OpenROAD
ROUTER_EXE = $(shell command -v laypnr)

# Gate-level simulation of a netlist with the cell models: timing paths and checks off
GATESIM_BUILD = $(SIM_BUILD) -nospecify
GATESIM_RUN = $(SIM_RUN) -nospecify
