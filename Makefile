# Felting-NPU build and checks

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

BUILD ?= build
PYTHON ?= python3
NPROC := $(shell nproc)
TEST_TIMEOUT ?= 600
MODEL_TIMEOUT ?= 300
UNITS ?=

include tools/tools.mk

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
ifeq ($(SIM),verilator)
TEST_BUILD = $(VERILATOR) --binary --timing --assert -Wno-fatal --x-assign unique \
  --x-initial unique -j $(VERILATOR_JOBS) -Mdir {dir}/obj -o sim --top-module {top} \
  -f {flist} {sources}
TEST_RUN = {build}/obj/sim +verilator+seed+{seed} +verilator+rand+reset+2 {plusargs}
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

.PHONY: all ci lint model-test test test-one test-long elab elab-all synth pnr model format-check mutants mutants-ci clean help

all: lint test elab

help:
	@echo "make lint | test [SIM=verilator] | test-one T=name | test-long | elab | synth | pnr | model"
	@echo "make format-check | mutants UNITS=\"unit ...\" | ci | clean"
	@echo "builds: $(BUILDS)"

# Continuous integration: every step runs, also after a failure
CI_STEPS := lint model-test test elab mutants-ci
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

# Synthesis of the whole design at the slow corner
SYN_OUT := $(BUILD)/synth
SYN_MACRO_LIBS ?= $(addprefix $(SYN_LIB_DIR)/,fakeram7_256x256.lib fakeram7_64x256.lib fakeregfile_128x64.lib)
SYN_UNITS ?= fn_regs fn_sched fn_dma fn_spad fn_tensor fn_vec fn_spec fn_fault fn_vqdec
synth:
	@mkdir -p $(SYN_OUT)
	$(FLIST) $(PREFIX_ARGS) rtl/$(MAIN_BUILD).f -o $(SYN_OUT)/files.f
	$(call syn_run,$(MAIN_BUILD),$(SYN_OUT)/files.f,syn/fn_npu.sdc,$(SYN_OUT),$(SYN_SLOW_LIBS) $(SYN_MACRO_LIBS)) \
	  2>&1 | tee $(SYN_OUT)/synth.log
	cat $(SYN_OUT)/results.rpt
	$(call syn_check,$(SYN_OUT))

pnr:
	@echo "pnr: the layout flow is not set up yet (no layout config in syn/)"
	@exit 1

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
FORMAT_FILES = $(sort $(shell find rtl dv -name '*.sv' -o -name '*.svh' 2>/dev/null))
format-check:
	@test -n "$(FORMAT_FILES)" || { echo "format-check: no sources"; exit 1; }
	@status=0; \
	for file in $(FORMAT_FILES); do \
	  $(VERIBLE_FORMAT) --verify $$file > /dev/null 2>&1 || { echo "not formatted: $$file"; status=1; }; \
	done; \
	[ $$status = 0 ] && echo "format-check: $(words $(FORMAT_FILES)) files formatted"; \
	exit $$status

# Mutants: deliberate faults in copies of the RTL
MUTANTS_RUN = TEST_BUILD='$(TEST_BUILD)' TEST_RUN='$(TEST_RUN)' TEST_RANDOM_INIT='$(TEST_RANDOM_INIT)' \
  $(PYTHON) scripts/mutants_run \
  --out $(BUILD)/mutants --jobs $(NPROC) --timeout $(TEST_TIMEOUT)
mutants:
	@test -n "$(UNITS)" || { echo "mutants: give UNITS=\"unit ...\""; exit 1; }
	$(MUTANTS_RUN) $(UNITS)

mutants-ci:
	@test -f dv/mutants_units.list || { echo "mutants: dv/mutants_units.list not found"; exit 1; }
	@units=$$(sed 's/#.*//' dv/mutants_units.list | xargs); \
	if [ -z "$$units" ]; then echo "mutants: no units listed in dv/mutants_units.list, 0 mutants run"; \
	else $(MUTANTS_RUN) $$units; fi

clean:
	rm -rf $(BUILD)
