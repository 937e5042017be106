# Felting-NPU build and checks

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

BUILD ?= build
PYTHON ?= python3
NPROC := $(shell nproc)
TEST_TIMEOUT ?= 1200
MODEL_TIMEOUT ?= 300
UNITS ?=

include tools/tools.mk

# Layout platform
# Synthesis, layout, equivalence and gate-level runs read the flow's ASAP7 platform. Without
# FLOW_HOME in the environment (a bare shell, as in CI) we take the flow's install path on our
# machines, but only where the platform is really there.
FLOW_INSTALL := /opt/orfs/flow
ifeq ($(strip $(FLOW_HOME)),)
FLOW_HOME := $(if $(wildcard $(FLOW_INSTALL)/platforms/asap7),$(FLOW_INSTALL))
endif
export FLOW_HOME
PLATFORM_FILES = $(FLOW_HOME)/Makefile $(SYN_SLOW_LIBS) $(SYN_MACRO_LIBS) $(GATESIM_CELL_DIR)

# File lists
COMMON_LIST := rtl/fn_common.f
MACRO_LIST := rtl/fn_macros_sim.f
LIBRARY_LISTS := $(COMMON_LIST) $(MACRO_LIST)
BUILDS := $(sort $(basename $(notdir $(filter-out $(LIBRARY_LISTS),$(wildcard rtl/fn_*.f)))))
MAIN_BUILD := fn_npu
FLIST := $(PYTHON) scripts/flist.py
LIB_ARGS := $(addprefix --lib ,$(wildcard $(MACRO_LIST)))
PREFIX_ARGS := $(wildcard $(COMMON_LIST))

# Open tools
VERILATOR ?= verilator
VERILATOR_JOBS ?= 4
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
RUMUR ?= rumur
LINT_WAIVERS := $(sort $(wildcard lint/*.vlt rtl/*/*.vlt))
VERILATOR_LINT = $(VERILATOR) --lint-only -Wall $(LINT_WAIVERS)
SLANG_LINT = $(SLANG) -Wextra -Werror --error-limit 0 -f lint/slang.args

# Simulator choice
# Verilator writes the C++ and exits before the compile, so that its memory (about 2 GB for a
# top-level testbench) is free again while the compile jobs run. $(1) adds Verilator options and
# $(2) settings of the compile.
verilator_build = $(VERILATOR) --cc --exe --main --timing --assert -Wno-fatal --x-assign unique \
  --x-initial unique -Mdir {dir}/obj -o sim --top-module {top} -f {flist} {sources} $(1) \
  && make -C {dir}/obj -f V{top}.mk -j $(VERILATOR_JOBS) $(2)
VERILATOR_BUILD = $(call verilator_build)
VERILATOR_RUN = {build}/obj/sim +verilator+seed+{seed} +verilator+rand+reset+2
ifeq ($(SIM),verilator)
TEST_BUILD = $(VERILATOR_BUILD)
TEST_RUN = $(VERILATOR_RUN) {plusargs}
TEST_RANDOM_INIT =
TEST_OUT = $(BUILD)/test-verilator
else
TEST_BUILD = $(SIM_BUILD)
TEST_RUN = $(SIM_RUN)
TEST_RANDOM_INIT = $(SIM_RANDOM_INIT)
TEST_OUT = $(BUILD)/test
endif
RUN_TESTS = $(PYTHON) scripts/run_tests.py --jobs $(NPROC) --timeout $(TEST_TIMEOUT) \
  $(addprefix --prefix ,$(COMMON_LIST)) $(addprefix --lib ,$(MACRO_LIST)) \
  --build '$(TEST_BUILD)' --run '$(TEST_RUN)' --random-init '$(TEST_RANDOM_INIT)'

.PHONY: all ci lint model-test sample-scan test test-one test-long coverage coverage-ci formal elab elab-all synth pnr eq gatesim gatesim-top model \
  format-check mutants mutants-ci noise-bias platform-check clean help

all: lint test elab

help:
	@echo "make lint | test [SIM=verilator] | test-one T=name | test-long | coverage | coverage-ci | formal | elab"
	@echo "make synth | synth-UNIT | pnr | pnr-UNIT | eq | eq-UNIT | eq-routed-UNIT | eq-parts-UNIT | gatesim | gatesim-top | model"
	@echo "make format-check | mutants UNITS=\"unit ...\" [IDS=M036-M085] | noise-bias | platform-check | ci | clean"
	@echo "builds: $(BUILDS)"

# Continuous integration: every step runs, also after a failure
CI_STEPS := lint model-test test elab formal mutants-ci noise-bias coverage-ci
ci:
	@rm -f $(BUILD)/test/summary.txt; \
	status=0; report=""; \
	for step in $(CI_STEPS); do \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory -j$(NPROC) --output-sync=target $$step; then result=ok; \
	  else result=FAILED; status=1; fi; \
	  report+="$$(printf '%-12s %-7s %5d s' $$step $$result $$(( $$(date +%s) - start )))"$$'\n'; \
	done; \
	echo; printf '%s' "$$report"; \
	if [ -f $(BUILD)/test/summary.txt ]; then cat $(BUILD)/test/summary.txt; fi; \
	exit $$status

# Lint: every list with a top, and the common library with all its modules as tops
LINT_BUILDS := $(if $(wildcard $(COMMON_LIST)),fn_common) $(BUILDS)
lint: $(addprefix lint-,$(LINT_BUILDS))
	@test -n "$(LINT_BUILDS)" || { echo "lint: no file lists in rtl/"; exit 1; }
	@test -f rtl/$(MAIN_BUILD).f || echo "lint: rtl/$(MAIN_BUILD).f not present yet"
	@echo "lint: $(words $(LINT_BUILDS)) builds clean"

lint-fn_common:
	@mkdir -p $(BUILD)/lint
	$(FLIST) $(LIB_ARGS) $(COMMON_LIST) -o $(BUILD)/lint/fn_common.f
	$(VERILATOR_LINT) -Wno-MULTITOP -f $(BUILD)/lint/fn_common.f
	$(SLANG_LINT) -Wno-missing-top -f $(BUILD)/lint/fn_common.f

lint-%:
	@mkdir -p $(BUILD)/lint
	$(FLIST) $(LIB_ARGS) $(PREFIX_ARGS) rtl/$*.f -o $(BUILD)/lint/$*.f
	$(VERILATOR_LINT) --top-module $* -f $(BUILD)/lint/$*.f
	$(SLANG_LINT) --top $* -f $(BUILD)/lint/$*.f

# Reference model checks
model-test:
	$(PYTHON) -m pytest -q dv/model/tests

# Error of the sampling noise against float64 over every 32-bit word (about seven minutes)
CC ?= gcc
sample-scan:
	@mkdir -p $(BUILD)/sample
	$(CC) -O2 -DSAMPLE_REF_SCAN -o $(BUILD)/sample/scan dv/spec/sample_ref.c -lm
	$(BUILD)/sample/scan

# Simulation
test:
	$(RUN_TESTS) --out $(TEST_OUT)

test-one:
	@test -n "$(T)" || { echo "test-one: give T=name"; exit 1; }
	$(RUN_TESTS) --out $(TEST_OUT) --only $(T)

# Runs too long for CI, such as decoding 40 tokens
LONG_LIST := dv/tests_long.list
LONG_TIMEOUT ?= 7200
test-long:
	$(RUN_TESTS) --list $(LONG_LIST) --timeout $(LONG_TIMEOUT) --out $(TEST_OUT)-long

# Line and branch coverage of the RTL over the test list, in Verilator, with every unit and the
# test plan's cover points checked. CI measures the tests and seeds of COVERAGE_CI_PICK alone.
COVERAGE_OUT := $(BUILD)/coverage
COVERAGE_MIN ?= 90
COVERAGE_JOBS ?= $(NPROC)
# An instrumented top-level build holds about 2 GB in Verilator and up to 2 GB per compile job,
# so two builds at a time at most, whatever NPROC is
COVERAGE_BUILD_JOBS ?= 2
COVERAGE_TIMEOUT ?= 3600
# Optimization of the instrumented C++: -O0 compiles in half the time of Verilator's -Os and a
# third of the CPU time of -O1, and an instrumented top-level testbench is about 220 MB of C++.
# The coverage runs are short beside the builds, so the faster compile wins.
COVERAGE_OPT ?= -O0
COVERAGE_OPT_ARGS = $(if $(COVERAGE_OPT),OPT_FAST=$(COVERAGE_OPT) OPT_SLOW=$(COVERAGE_OPT))
COVERAGE_PICK ?=
COVERAGE_OUTSIDE ?=
COVERAGE_CI_PICK := dv/coverage_ci.list
# Reached only by long runs of the speculative testbench, which CI leaves to make coverage
COVERAGE_CI_OUTSIDE := cp_all_accept_ring_wrap cp_reject_pos0_inflight
VERILATOR_COVERAGE ?= verilator_coverage
coverage-ci:
	@$(MAKE) --no-print-directory coverage COVERAGE_PICK=$(COVERAGE_CI_PICK) \
	  COVERAGE_OUTSIDE="$(COVERAGE_CI_OUTSIDE)"

coverage:
	@rm -rf $(COVERAGE_OUT)
	@mkdir -p $(COVERAGE_OUT)
	@status=0; \
	$(PYTHON) scripts/run_tests.py --jobs $(COVERAGE_JOBS) --build-jobs $(COVERAGE_BUILD_JOBS) \
	  --timeout $(COVERAGE_TIMEOUT) \
	  $(addprefix --pick ,$(COVERAGE_PICK)) \
	  $(addprefix --prefix ,$(COMMON_LIST)) $(addprefix --lib ,$(MACRO_LIST)) \
	  --build '$(call verilator_build,--coverage-line --coverage-user,$(COVERAGE_OPT_ARGS))' \
	  --run '$(VERILATOR_RUN) +verilator+coverage+file+{dir}/coverage.s{seed}.dat {plusargs}' \
	  --out $(COVERAGE_OUT) || status=1; \
	files=$$(find $(COVERAGE_OUT) -name 'coverage.s*.dat' | sort); \
	test -n "$$files" || { echo "coverage: no coverage data written"; exit 1; }; \
	$(VERILATOR_COVERAGE) --write $(COVERAGE_OUT)/merged.dat $$files; \
	$(PYTHON) scripts/coverage_report.py --min $(COVERAGE_MIN) --waivers dv/coverage_waivers \
	  --plan dv/cover_points.list --report $(COVERAGE_OUT)/report.txt \
	  --runs $(COVERAGE_OUT)/results.tsv $(addprefix --outside ,$(COVERAGE_OUTSIDE)) \
	  $$(find rtl -name '*.sv' -not -path 'rtl/macros/*' | sort | sed 's/^/--source /') \
	  $(COVERAGE_OUT)/merged.dat || status=1; \
	if [ $$status != 0 ]; then echo "coverage: FAILED"; fi; \
	exit $$status

# Proofs of small blocks, one job file each, every task to its end.
# The proof engine can hang on a long TMPDIR when TERM is unset, as in CI, so TMPDIR is /tmp.
SBY ?= sby
FORMAL_TIMEOUT ?= 600
FORMAL_JOBS := $(basename $(notdir $(wildcard formal/sby/*.sby)))
formal:
	@test -n "$(FORMAL_JOBS)" || { echo "formal: no job files in formal/sby/"; exit 1; }
	@rm -rf $(BUILD)/formal
	@mkdir -p $(BUILD)/formal
	@status=0; \
	for job in $(FORMAL_JOBS); do \
	  start=$$(date +%s); \
	  (cd formal/sby && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f --prefix $(abspath $(BUILD))/formal/$$job \
	    $$job.sby) > $(BUILD)/formal/$$job.log 2>&1 || status=1; \
	  tasks=$$(sed -n '/^\[tasks\]/,/^\[/{/^[a-z0-9_]/p}' formal/sby/$$job.sby); \
	  kind=$$(awk '$$1 == "mode" { mode = $$2 } $$1 == "depth" { depth = $$2 } \
	    END { print (mode == "prove") ? "unbounded" : "bounded, depth " depth }' formal/sby/$$job.sby); \
	  for task in $${tasks:--}; do \
	    if [ "$$task" = - ]; then folder=$(BUILD)/formal/$$job; else folder=$(BUILD)/formal/$${job}_$$task; fi; \
	    result=$$(cut -d' ' -f1 $$folder/status 2>/dev/null || echo "NO RESULT"); \
	    [ "$$result" = PASS ] || status=1; \
	    printf '%-24s %-7s %-9s %-20s %4d s\n' $$job $$task "$$result" "$$kind" $$(( $$(date +%s) - start )); \
	  done; \
	done; \
	if [ $$status != 0 ]; then echo "formal: FAILED, logs in $(BUILD)/formal"; else echo "formal: every proof passed"; fi; \
	exit $$status

# Logic checks: the whole design, each unit, and each common module alone
ELAB_BUILDS := $(if $(wildcard $(COMMON_LIST)),fn_common) $(BUILDS)
elab:
	@rm -rf $(BUILD)/elab
	@$(MAKE) --no-print-directory elab-all
	@checked=$$(ls $(BUILD)/elab/*.log 2>/dev/null | wc -l); \
	test $$checked -gt 0 || { echo "elab: nothing to check"; exit 1; }; \
	echo "elab: $$checked tops clean"

elab-all: $(addprefix elab-,$(ELAB_BUILDS))
	@:

elab-fn_common:
	@mkdir -p $(BUILD)/elab
	@$(FLIST) $(COMMON_LIST) -o $(BUILD)/elab/fn_common.f
	@$(if $(wildcard $(MACRO_LIST)),$(FLIST) --files $(MACRO_LIST),true) > $(BUILD)/elab/fn_common.models
	@files=$$($(FLIST) --files $(COMMON_LIST)); \
	tops=$$(sed -n 's/^[[:space:]]*module[[:space:]]\+\([A-Za-z_0-9]\+\).*/\1/p' $$files); \
	test -n "$$tops" || echo "elab: no modules in $(COMMON_LIST) yet"; \
	status=0; \
	for top in $$tops; do \
	  if $(call elab_check,$$top,$(BUILD)/elab/fn_common.f,$(BUILD)/elab/fn_common.models) > $(BUILD)/elab/$$top.log 2>&1; then \
	    echo "elab: $$top clean"; \
	  else cat $(BUILD)/elab/$$top.log; echo "elab: $$top FAILED"; status=1; fi; \
	done; \
	exit $$status

elab-%:
	@mkdir -p $(BUILD)/elab
	$(FLIST) $(PREFIX_ARGS) rtl/$*.f -o $(BUILD)/elab/$*.f
	$(if $(wildcard $(MACRO_LIST)),$(FLIST) --files $(MACRO_LIST),true) > $(BUILD)/elab/$*.models
	@if $(call elab_check,$*,$(BUILD)/elab/$*.f,$(BUILD)/elab/$*.models) > $(BUILD)/elab/$*.log 2>&1; then \
	  echo "elab: $* clean"; \
	else cat $(BUILD)/elab/$*.log; echo "elab: $* FAILED"; exit 1; fi

# Platform check, taken first by every step that reads the platform
platform-check:
	@test -n "$(FLOW_HOME)" || { echo "platform: FLOW_HOME is not set and $(FLOW_INSTALL) has no platforms/asap7," \
	  "so the ASAP7 platform was not found. Set FLOW_HOME to the layout flow's folder."; exit 1; }
	@missing=$$(for path in $(PLATFORM_FILES); do test -e $$path || echo "  $$path"; done); \
	test -z "$$missing" || { echo "platform: these files of the ASAP7 platform are missing (FLOW_HOME=$(FLOW_HOME)):"; \
	  echo "$$missing"; exit 1; }

# Synthesis of the whole design at the slow corner
SYN_OUT := $(BUILD)/synth
SYN_SDC := syn/fn_npu.sdc
SYN_MACRO_LIBS ?= $(addprefix $(SYN_LIB_DIR)/,fakeram7_256x256.lib fakeram7_64x256.lib fakeregfile_128x64.lib)
SYN_UNITS ?= fn_regs fn_sched fn_dma fn_spad fn_tensor fn_vec fn_rot fn_spec fn_fault fn_vqdec
synth: | platform-check
	@mkdir -p $(SYN_OUT)
	$(FLIST) $(PREFIX_ARGS) rtl/$(MAIN_BUILD).f -o $(SYN_OUT)/files.f
	$(call syn_run,$(MAIN_BUILD),$(SYN_OUT)/files.f,$(SYN_SDC),$(SYN_OUT),$(SYN_SLOW_LIBS) $(SYN_MACRO_LIBS)) \
	  2>&1 | tee $(SYN_OUT)/synth.log
	cat $(SYN_OUT)/results.rpt
	$(call syn_check,$(SYN_OUT))

# Each unit synthesized on its own, for layout, equivalence and gate-level simulation.
# A layout-only top in syn/UNIT brings its own file list there.
UNIT_SYN_OUT := $(BUILD)/synth
unit_list = $(firstword $(wildcard syn/$(1)/files.f) rtl/$(1).f)
synth-%: SYN_UNITS :=
synth-%: | platform-check
	@mkdir -p $(UNIT_SYN_OUT)/$*
	$(FLIST) $(PREFIX_ARGS) $(call unit_list,$*) -o $(UNIT_SYN_OUT)/$*/files.f
	$(call syn_run,$*,$(UNIT_SYN_OUT)/$*/files.f,$(SYN_SDC),$(UNIT_SYN_OUT)/$*,$(SYN_SLOW_LIBS) $(SYN_MACRO_LIBS)) \
	  > $(UNIT_SYN_OUT)/$*/synth.log 2>&1
	cat $(UNIT_SYN_OUT)/$*/results.rpt
	$(call syn_check,$(UNIT_SYN_OUT)/$*)

# A unit's netlist is synthesized again when it is missing or older than any of the unit's
# sources and include files, its file lists, the SDC or the synthesis script. The old netlist is
# removed first, so that a failed run leaves none. A unit that misses timing in synthesis is still
# laid out, since layout repair may close it.
.NOTINTERMEDIATE: netlist-%
netlist-%: | platform-check
	@netlist=$(UNIT_SYN_OUT)/$*/$*.v; \
	sources=$$($(FLIST) --files $(PREFIX_ARGS) $(call unit_list,$*)); \
	newer=$$(for file in $$sources $(PREFIX_ARGS) $(call unit_list,$*) $(wildcard rtl/*/*.svh) $(SYN_SDC) $(SYN_SCRIPT); do \
	  if [ $$file -nt $$netlist ]; then echo $$file; fi; done); \
	if [ -n "$$newer" ]; then \
	  rm -f $$netlist; \
	  $(MAKE) --no-print-directory synth-$* || { test -f $$netlist && echo "netlist: $* missed timing in synthesis"; }; \
	fi

# Layout: the stock flow, one run per unit in its own folder, with the router in place of OpenROAD.
# make pnr synthesizes the units one at a time, lays out PNR_JOBS of them at once with
# PNR_CORES threads each, goes on past a unit that fails, and then fails unless every unit
# passes sign-off. The largest units come first, so that they do not start last. The scratchpad
# is laid out through its reduced top.
PNR_DESIGNS ?= fn_tensor fn_vec fn_rot fn_spad_reduced fn_spec fn_dma fn_sched fn_vqdec fn_regs fn_fault
PNR_OUT := $(BUILD)/pnr
PNR_JOBS ?= 3
PNR_CORES ?= 2
pnr: | platform-check
	@rm -rf $(addprefix $(PNR_OUT)/,$(PNR_DESIGNS))
	@status=0; \
	$(MAKE) --no-print-directory -k $(addprefix netlist-,$(PNR_DESIGNS)) || status=1; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) --output-sync=target $(addprefix pnr-,$(PNR_DESIGNS)) || status=1; \
	$(PYTHON) scripts/layout_report.py --signoff $(addprefix $(PNR_OUT)/,$(PNR_DESIGNS)) || status=1; \
	exit $$status

pnr-%: netlist-% | platform-check
	@test -f syn/$*/config.mk || { echo "pnr: no syn/$*/config.mk"; exit 1; }
	@rm -rf $(PNR_OUT)/$*
	@mkdir -p $(PNR_OUT)/$*
	@echo "pnr: $* in $(PNR_OUT)/$*, log in $(PNR_OUT)/$*/flow.log"
	cd $(PNR_OUT)/$* && MAKEFLAGS= /usr/bin/time -v -o time.txt make -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/$*/config.mk) WORK_HOME=$(abspath $(PNR_OUT)/$*) \
	  OPENROAD_EXE=$(ROUTER_EXE) SYNTH_NETLIST_FILES=$(abspath $(UNIT_SYN_OUT)/$*/$*.v) \
	  NUM_CORES=$(PNR_CORES) finish > flow.log 2>&1
	$(PYTHON) scripts/layout_report.py --signoff $(PNR_OUT)/$*

# Equivalence of each unit's synthesized netlist, and of its routed netlist where
# layout has written one, with the RTL. Only a proof counts: a difference, no
# answer within EQ_BUDGET seconds or a missing netlist fails.
# The rotation, vector and tensor units are proved part by part only.
EQ_UNITS ?= fn_regs fn_spec fn_fault fn_sched fn_vqdec fn_dma fn_spad
EQ_ROUTED_UNITS ?= fn_regs fn_spec fn_fault fn_sched fn_vqdec fn_dma fn_rot
EQ_PARTS_UNITS ?= fn_vqdec fn_dma fn_rot fn_vec fn_tensor
EQ_OUT := $(BUILD)/eq
EQ_MACRO_MODELS = $(shell $(FLIST) --files $(MACRO_LIST))
eq: | platform-check
	@mkdir -p $(EQ_OUT)
	@status=0; report=""; \
	for target in $(addprefix eq-,$(EQ_UNITS)) $(addprefix eq-parts-,$(EQ_PARTS_UNITS)) \
	  $(addprefix eq-routed-,$(EQ_ROUTED_UNITS)); do \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $$target > $(EQ_OUT)/$$target.log 2>&1; then result=proved; \
	  else result=FAILED; status=1; fi; \
	  report+="$$(printf '%-22s %-7s %5d s' $$target $$result $$(( $$(date +%s) - start )))"$$'\n'; \
	done; \
	printf '%s' "$$report" | tee $(EQ_OUT)/summary.txt; \
	exit $$status

eq-routed-%: | platform-check
	@test -f $(PNR_OUT)/$*/results/asap7/$*/base/6_final.v || { echo "eq: no routed netlist of $*, run make pnr-$*"; exit 1; }
	$(call eq_run,$*,$(UNIT_SYN_OUT)/$*/files.f,$(PNR_OUT)/$*/results/asap7/$*/base/6_final.v,$(UNIT_SYN_OUT)/$*/stages,$(EQ_OUT)/routed/$*,$(EQ_MACRO_MODELS))

eq-%: netlist-% | platform-check
	$(call eq_run,$*,$(UNIT_SYN_OUT)/$*/files.f,$(UNIT_SYN_OUT)/$*/$*.v,$(UNIT_SYN_OUT)/$*/stages,$(EQ_OUT)/synth/$*,$(EQ_MACRO_MODELS))

# Equivalence part by part, for a unit that is too large to prove whole. The
# unit is synthesized again with the listed submodules kept, and every module
# of that netlist, copies and top included, is proved against its RTL module
# with the other listed submodules as boxes. This proves the kept-hierarchy
# netlist, not the flat one that layout takes.
# The kept run writes its stages flat, so these proofs have no hints. A part
# named in EQ_HINTS_UNIT is also synthesized alone, and the stages of that run
# guide the proof of its copies (the checker trusts nothing in them). Only
# listed parts get them, because on fn_dma_rd they slowed the search.
EQ_PARTS_fn_vqdec := fn_vqdec_gen fn_vqdec_rd fn_vqdec_books fn_vqdec_stream
EQ_PARTS_fn_dma := fn_dma_hist fn_dma_rd fn_dma_wr
EQ_HINTS_fn_dma := fn_dma_wr
EQ_PARTS_fn_rot := fn_rot_convert fn_rot_fwht fn_rot_mix fn_rot_post fn_rot_track fn_vec_qscale fn_vec_rcp \
  fn_fp32_mul fn_fp16_to_fp32 fn_fp32_to_fp16 fn_fp32_to_int8 fn_int32_to_fp32
EQ_HINTS_fn_rot := fn_vec_rcp
EQ_PARTS_fn_vec := fn_vec_ctrl fn_vec_feed fn_vec_lane fn_vec_token fn_vec_output fn_vec_transpose fn_vec_exp \
  fn_vec_rcp fn_vec_rsqrt fn_vec_qscale fn_fp32_mul fn_fp32_add fn_fp16_to_fp32 fn_fp32_to_fp16 fn_fp32_to_int8
EQ_HINTS_fn_vec := fn_vec_rcp
EQ_PARTS_fn_tensor := fn_tensor_wfetch fn_tensor_afetch fn_tensor_scales fn_tensor_issue fn_tensor_array \
  fn_tensor_mac fn_tensor_drain fn_fp32_mul fn_fp32_add fn_fp16_to_fp32 fn_int32_to_fp32
EQ_HINTS_fn_tensor := fn_tensor_wfetch
EQ_PARTS_fn_spec := fn_spec_noise fn_spec_threefry fn_fp32_mul fn_fp32_add
EQ_HINTS_fn_spec := fn_spec_noise
eq-parts-%: SYN_UNITS = $(EQ_PARTS_$*)
eq-parts-%: | platform-check
	@test -n "$(EQ_PARTS_$*)" || { echo "eq: no parts listed for $*"; exit 1; }
	@rm -rf $(EQ_OUT)/parts/$*
	@mkdir -p $(EQ_OUT)/parts/$*/eq
	$(FLIST) $(PREFIX_ARGS) rtl/$*.f -o $(EQ_OUT)/parts/$*/files.f
	$(call syn_run,$*,$(EQ_OUT)/parts/$*/files.f,$(SYN_SDC),$(EQ_OUT)/parts/$*,$(SYN_SLOW_LIBS) $(SYN_MACRO_LIBS)) \
	  > $(EQ_OUT)/parts/$*/synth.log 2>&1
	@mkdir -p $(EQ_OUT)/parts/$*/alone
	@for part in $(EQ_HINTS_$*); do \
	  $(let SYN_UNITS,,$(call syn_run,$$part,$(EQ_OUT)/parts/$*/files.f,$(SYN_SDC),$(EQ_OUT)/parts/$*/alone/$$part,$(SYN_SLOW_LIBS) $(SYN_MACRO_LIBS))) \
	    > $(EQ_OUT)/parts/$*/alone/$$part.log 2>&1 || echo "eq: $$part alone did not synthesize, proved without hints"; \
	done
	@status=0; report=""; netlist=$(EQ_OUT)/parts/$*/$*.v; \
	for module in $$(sed -n 's/^module \([^(]*\)(.*/\1/p' $$netlist); do \
	  base=$$(echo "$$module" | sed 's/[$$][0-9]*$$//'); \
	  out=$(EQ_OUT)/parts/$*/eq/$$(echo "$$module" | tr '$$' _); \
	  boxes=$$(echo " $(EQ_PARTS_$*) " | sed "s/ $$base / /"); \
	  stages=$(EQ_OUT)/parts/$*/alone/$$base/stages; \
	  test -d $$stages || stages=none; \
	  start=$$(date +%s); \
	  if EQ_NET_TOP=$$module EQ_BOXES="$$boxes" $(call eq_run,$$base,$(EQ_OUT)/parts/$*/files.f,$$netlist,$$stages,$$out,$(EQ_MACRO_MODELS)) \
	    > $$out.log 2>&1; then result=proved; else result=FAILED; status=1; fi; \
	  report+="$$(printf '%-24s %-7s %5d s' $$module $$result $$(( $$(date +%s) - start )))"$$'\n'; \
	done; \
	printf '%s' "$$report" | tee $(EQ_OUT)/parts/$*/summary.txt; \
	exit $$status

# A mutant that synthesis settles: the unit of a mutated copy of the tree (MUTANT_TREE) is
# synthesized in that copy, and its netlist is proved equal to the RTL of this tree
eq-mutant-%: | platform-check
	@test -d "$(MUTANT_TREE)" || { echo "eq-mutant: give MUTANT_TREE=DIR"; exit 1; }
	@rm -rf $(EQ_OUT)/mutant/$*
	@mkdir -p $(EQ_OUT)/mutant/$*
	$(FLIST) $(PREFIX_ARGS) rtl/$*.f -o $(EQ_OUT)/mutant/$*/files.f
	$(MAKE) --no-print-directory -C $(MUTANT_TREE) netlist-$* BUILD=$(abspath $(EQ_OUT))/mutant/$*/gate
	$(call eq_run,$*,$(EQ_OUT)/mutant/$*/files.f,$(EQ_OUT)/mutant/$*/gate/synth/$*/$*.v,$(EQ_OUT)/mutant/$*/gate/synth/$*/stages,$(EQ_OUT)/mutant/$*/eq,$(EQ_MACRO_MODELS))

# Gate-level simulation: each control unit's own testbench on its synthesized
# netlist with the PDK's cell models, from unknown state, one seed each
GATESIM_UNITS ?= fn_sched fn_spec fn_fault fn_regs fn_vqdec
GATESIM_OUT := $(BUILD)/gatesim
GATESIM_TIMEOUT ?= 3600
GATESIM_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATESIM_CELLS = $(sort $(wildcard $(GATESIM_CELL_DIR)/*RVT*.v)) $(GATESIM_CELL_DIR)/empty.v
gatesim: $(addprefix netlist-,$(GATESIM_UNITS)) | platform-check
	@mkdir -p $(GATESIM_OUT)
	$(PYTHON) scripts/gatesim.py --out $(GATESIM_OUT) $(addprefix --cell ,$(GATESIM_CELLS)) \
	  $(foreach unit,$(GATESIM_UNITS),$(unit)=$(UNIT_SYN_OUT)/$(unit)/$(unit).v)
	$(PYTHON) scripts/run_tests.py --list $(GATESIM_OUT)/tests.list --jobs $(NPROC) \
	  --timeout $(GATESIM_TIMEOUT) $(addprefix --prefix ,$(COMMON_LIST)) $(addprefix --lib ,$(MACRO_LIST)) \
	  --build '$(GATESIM_BUILD)' --run '$(GATESIM_RUN)' --out $(GATESIM_OUT)/runs

# One short decode on the whole design's netlist from make synth, from unknown state
GATESIM_TOP_TIMEOUT ?= 14400
gatesim-top: | platform-check
	@test -f $(SYN_OUT)/$(MAIN_BUILD).v || { echo "gatesim-top: no netlist $(SYN_OUT)/$(MAIN_BUILD).v, run make synth"; exit 1; }
	@mkdir -p $(GATESIM_OUT)/top
	$(PYTHON) scripts/gatesim.py --out $(GATESIM_OUT)/top --tests dv/gatesim/tests_top.list \
	  $(addprefix --cell ,$(GATESIM_CELLS)) $(MAIN_BUILD)=$(SYN_OUT)/$(MAIN_BUILD).v
	$(PYTHON) scripts/run_tests.py --list $(GATESIM_OUT)/top/tests.list --jobs 1 \
	  --timeout $(GATESIM_TOP_TIMEOUT) $(addprefix --prefix ,$(COMMON_LIST)) $(addprefix --lib ,$(MACRO_LIST)) \
	  --build '$(GATESIM_BUILD)' --run '$(GATESIM_RUN)' --out $(GATESIM_OUT)/top/runs

# Murphi models, each with its own time limit
MODELS := $(wildcard formal/murphi/*.m)
model: $(patsubst formal/murphi/%.m,model-%,$(MODELS))
	@test -n "$(MODELS)" || { echo "model: no models in formal/murphi/"; exit 1; }
	@echo "model: $(words $(MODELS)) models checked"

model-%: formal/murphi/%.m
	@mkdir -p $(BUILD)/model
	$(RUMUR) --output $(BUILD)/model/$*.c $<
	cc -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	timeout $(MODEL_TIMEOUT) $(BUILD)/model/$* > $(BUILD)/model/$*.log 2>&1 \
	  || { status=$$?; tail -n 40 $(BUILD)/model/$*.log; \
	       if [ $$status = 124 ]; then echo "model: $* ran past $(MODEL_TIMEOUT) s"; fi; exit 1; }
	@tail -n 5 $(BUILD)/model/$*.log

# Formatting
FORMAT_FILES = $(sort $(shell find rtl dv formal -name '*.sv' -o -name '*.svh' 2>/dev/null))
format-check:
	@test -n "$(FORMAT_FILES)" || { echo "format-check: no sources"; exit 1; }
	@status=0; \
	for file in $(FORMAT_FILES); do \
	  $(VERIBLE_FORMAT) --verify $$file > /dev/null 2>&1 || { echo "not formatted: $$file"; status=1; }; \
	done; \
	[ $$status = 0 ] && echo "format-check: $(words $(FORMAT_FILES)) files formatted"; \
	exit $$status

# Mutants: deliberate faults in copies of the RTL
MUTANT_STOP = $(if $(filter verilator,$(SIM)),,$(SIM_STOP_ON_ERROR))
MUTANTS_RUN = TEST_BUILD='$(TEST_BUILD)' TEST_RUN='$(TEST_RUN) $(MUTANT_STOP)' \
  TEST_RANDOM_INIT='$(TEST_RANDOM_INIT)' \
  $(PYTHON) scripts/mutants_run \
  --out $(BUILD)/mutants --jobs $(NPROC) --timeout $(TEST_TIMEOUT)
mutants:
	@test -n "$(UNITS)" || { echo "mutants: give UNITS=\"unit ...\""; exit 1; }
	$(MUTANTS_RUN) $(if $(IDS),--ids $(IDS)) $(UNITS)

mutants-ci:
	@test -f dv/mutants_units.list || { echo "mutants: dv/mutants_units.list not found"; exit 1; }
	@units=$$(sed 's/#.*//' dv/mutants_units.list | xargs); \
	if [ -z "$$units" ]; then echo "mutants: no units listed in dv/mutants_units.list, 0 mutants run"; \
	else $(MUTANTS_RUN) $$units; fi

# Deliberate test bug: the sampling noise biased in a copy of the tree, which every chi-square
# test must catch
noise-bias:
	TEST_BUILD='$(TEST_BUILD)' TEST_RUN='$(TEST_RUN) $(MUTANT_STOP)' \
	  $(PYTHON) scripts/noise_bias_check --out $(BUILD)/noise_bias --timeout $(TEST_TIMEOUT)

clean:
	rm -rf $(BUILD)
