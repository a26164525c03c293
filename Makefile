SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := ci

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
VENV_PYTHON := $(ROOT)/.venv/bin/python
PYTHON ?= $(if $(wildcard $(VENV_PYTHON)),$(VENV_PYTHON),python3)
FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
export TMPDIR := /tmp
CORES ?= $(shell nproc)

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
RUMUR ?= rumur

WAIVERS := rtl/verilator_waivers.vlt
SRAM_LIBS := $(sort $(wildcard $(ASAP7_LIB)/fakeram7_*.lib) $(wildcard $(ASAP7_LIB)/fakeregfile_*.lib))
RTL_SOURCES = $(shell find rtl -name '*.sv' | sort)

# lint builds, each top:sources:parameters, with sources as file lists (.f) or
# files joined by + and parameters as NAME=VALUE,NAME=VALUE
COMMON_TOPS := \
	alq_fifo:: \
	alq_fifo::DEPTH=3,WIDTH=1,FALL_THROUGH=1 \
	alq_fifo::DEPTH=1 \
	alq_fifo_head::DEPTH=6,WIDTH=5 \
	alq_fifo_head::DEPTH=2,WIDTH=1 \
	alq_sram_sp::DEPTH=256,WIDTH=496 \
	alq_sram_sp::DEPTH=2048,WIDTH=288 \
	alq_rf_1r1w::DEPTH=256,WIDTH=239,WRITE_MASK=1 \
	alq_rf_1r1w::DEPTH=48,WIDTH=20 \
	alq_credit_tx:: \
	alq_credit_rx::CREDITS=8,FREE_PORTS=2 \
	alq_arb_age::N=10,GRANTS=2 \
	alq_arb_age::N=3 \
	alq_arb_rr::N=10 \
	alq_reset_sync:: \
	alq_secded_enc:: \
	alq_secded_dec:: \
	alq_plru::WAYS=16 \
	alq_plru::WAYS=2 \
	alq_delay_line:: \
	alq_delay_line::STAGES=1,WIDTH=1

# the synthesis views of the RAM wrappers are linted over behavioural macro models
MACRO_MODELS := dv/tests/common/asap7_macro_models.sv
SRAM_SYN := rtl/common/syn/alq_sram_macro.sv+rtl/common/syn/alq_sram_sp.sv+$(MACRO_MODELS)
RF_SYN := rtl/common/syn/alq_rf_macro.sv+rtl/common/syn/alq_rf_1r1w.sv+$(MACRO_MODELS)

PREFETCH_SOURCES := rtl/alq_pkg.sv+rtl/common.f+rtl/top/alq_prefetch.sv+rtl/top/check/alq_prefetch_chk.sv
IO_PORT_SOURCES := rtl/alq_pkg.sv+rtl/common.f+rtl/top/alq_io_pkg.sv+rtl/top/alq_io_line_buffer.sv+rtl/top/alq_io_id_chain.sv+rtl/top/alq_io_out_reg.sv+rtl/top/alq_io_write.sv+rtl/top/alq_io_read.sv+rtl/top/alq_io_port.sv+rtl/top/check/alq_io_id_chain_chk.sv+rtl/top/check/alq_io_write_chk.sv+rtl/top/check/alq_io_read_chk.sv+rtl/top/check/alq_io_port_chk.sv

LINT_TOPS := $(subst ::,:rtl/alq_pkg.sv+rtl/common.f:,$(COMMON_TOPS)) \
	alq_sram_sp:$(SRAM_SYN):DEPTH=256,WIDTH=496 \
	alq_sram_sp:$(SRAM_SYN):DEPTH=2048,WIDTH=288 \
	alq_sram_sp:$(SRAM_SYN):DEPTH=100,WIDTH=8 \
	alq_rf_1r1w:$(RF_SYN):DEPTH=256,WIDTH=239,WRITE_MASK=1 \
	alq_rf_1r1w:$(RF_SYN):DEPTH=48,WIDTH=20 \
	alq_atomic:rtl/alq_pkg.sv+rtl/common.f+rtl/bank/alq_data_pkg.sv+rtl/bank/alq_atomic.sv: \
	alq_bank:rtl/alq.f: \
	alq_bank:rtl/alq.f:Ports=2,Sets=4,Ways=2,Trackers=4,Victims=2 \
	alq_io_port:$(IO_PORT_SOURCES): \
	alq_maint:rtl/alq_pkg.sv+rtl/common.f+rtl/top/alq_maint.sv+rtl/top/check/alq_maint_chk.sv: \
	alq_maint:rtl/alq_pkg.sv+rtl/common.f+rtl/top/alq_maint.sv+rtl/top/check/alq_maint_chk.sv:Banks=1,Sets=4,Ways=2 \
	alq_top:rtl/alq.f: \
	alq_prefetch:$(PREFETCH_SOURCES): \
	alq_prefetch:$(PREFETCH_SOURCES):Ports=2,Trackers=4,Streams=4

# elaboration tops from the synthesis view, same format; read_slang turns a
# latch inferred in always_comb into a feedback mux, which scc then reports
ELAB_TOPS := $(subst ::,:rtl/alq_syn.f:,$(COMMON_TOPS)) \
	alq_top:rtl/alq_syn.f:

# one step per build, so that make -j runs them side by side
LINT_STEPS := $(addprefix lint-,$(shell seq $(words $(LINT_TOPS))))
ELAB_STEPS := $(addprefix elab-,$(shell seq $(words $(ELAB_TOPS))))

PYTEST_ARGS ?= -n auto
MUTANT_JOBS ?= $(shell echo $$(( ($(CORES) + 1) / 2 )))
MODEL_DIR := build/model
MODEL_THREADS ?= 2
# model runs as MODEL or MODEL:NAME=VALUE,NAME=VALUE, which overrides constants
# of dv/model/MODEL.m; each make model run stays under five minutes
MODEL_RUNS ?= alq_msg:ATOMICS=false,REQUESTS=1 alq_msg:ATOMICS=false,IO_REQUESTS=0 \
	alq_msg:IO_REQUESTS=0,REQUESTS=1 alq_msg:LINES=1 \
	alq_msg:PORTS=1,IO_REQUESTS=0,VICTIM_IN_FLIGHT=true,VICTIMS=2 \
	alq_msg:PORTS=1,ATOMICS=false,IO_READS=false,VICTIM_IN_FLIGHT=true \
	alq_msg:PORTS=1,ATOMICS=false,REQUESTS=1,IO_READS=false,IO_ERRORS=false,IO_IDS=2 alq_pipe
# three L1s on one line, three L1s with atomics and one request open, and the whole
# message model at two and three L1s; the last two have not been run to the end
MODEL_FULL_RUNS ?= alq_msg:PORTS=3,LINES=1 alq_msg:PORTS=3,IO_REQUESTS=0,REQUESTS=1 alq_msg alq_msg:PORTS=3

# make ci runs its parts side by side, each with its own log under build/ci, and prints the
# result of every part; a new part is added to CI_PARTS with its share of the cores below
CI_PARTS ?= lint elab coverage formal mutants-ci
CI_SIDE_JOBS := $(shell echo $$(( ($(CORES) + 3) / 4 )))
CI_ARGS_lint := -j$(CI_SIDE_JOBS) -O
CI_ARGS_elab := -j$(CI_SIDE_JOBS) -O
CI_ARGS_test := PYTEST_ARGS="-n $(CORES)"
CI_ARGS_coverage := PYTEST_ARGS="-n $(CORES)"
CI_ARGS_mutants-ci := MUTANT_JOBS=$(CI_SIDE_JOBS)
CI_STEPS := $(addprefix ci-,$(CI_PARTS))

.PHONY: ci lint elab test profile model model-full mutants mutants-ci format format-check tools clean \
	$(CI_STEPS) $(LINT_STEPS) $(ELAB_STEPS)

ci:
	@rm -rf build/ci
	@mkdir -p build/ci
	@$(MAKE) --no-print-directory -k -j$(words $(CI_PARTS)) $(CI_STEPS) || true
	@status=0; \
	for part in $(CI_PARTS); do \
	  if ! grep -q " passed " build/ci/$$part.result 2>/dev/null; then \
	    status=1; \
	    echo "---- end of build/ci/$$part.log"; \
	    tail -n 40 build/ci/$$part.log; \
	  fi; \
	done; \
	echo "---- ci results"; \
	for part in $(CI_PARTS); do cat build/ci/$$part.result 2>/dev/null || echo "$$part did not finish"; done; \
	exit $$status

$(CI_STEPS): ci-%:
	@start=$$SECONDS; \
	if $(MAKE) --no-print-directory $* $(CI_ARGS_$*) > build/ci/$*.log 2>&1; then result=passed; else result=failed; fi; \
	echo "$* $$result in $$((SECONDS - start)) s" | tee build/ci/$*.result

tools:
	@for tool in $(VERILATOR) $(SLANG) $(YOSYS) $(VERIBLE_FORMAT); do \
	  command -v $$tool >/dev/null || { echo "error: $$tool not found on PATH" >&2; exit 1; }; \
	done

lint: $(LINT_STEPS)
	@echo "lint passed: $(words $(LINT_TOPS)) builds"

$(LINT_STEPS): lint-%: tools
	@IFS=: read -r top filelist params <<< "$(word $*,$(LINT_TOPS))"; \
	overrides=(); \
	for param in $${params//,/ }; do overrides+=("-G$$param"); done; \
	sources=(); \
	for item in $${filelist//+/ }; do \
	  if [[ $$item == *.f ]]; then sources+=(-f "$$item"); else sources+=("$$item"); fi; \
	done; \
	echo "lint $$top $$filelist $$params"; \
	$(VERILATOR) --lint-only -Wall --quiet --top-module $$top "$${overrides[@]}" $(WAIVERS) "$${sources[@]}"; \
	$(SLANG) -q -Werror --top $$top "$${overrides[@]}" "$${sources[@]}"

elab: $(ELAB_STEPS)
	@echo "elab passed: $(words $(ELAB_TOPS)) tops"

$(ELAB_STEPS): elab-%: tools
	@test -n "$(SRAM_LIBS)" || { echo "error: no ASAP7 macro Liberty files under $(ASAP7_LIB)" >&2; exit 1; }
	@mkdir -p build/elab
	@IFS=: read -r top filelist params <<< "$(word $*,$(ELAB_TOPS))"; \
	overrides=""; \
	for param in $${params//,/ }; do overrides+=" -G $$param"; done; \
	log=build/elab/$$top$${params:+_$${params//[=,]/_}}.log; \
	{ \
	  for lib in $(SRAM_LIBS); do echo "read_liberty -lib $$lib"; done; \
	  sources=""; \
	  for item in $${filelist//+/ }; do \
	    if [[ $$item == *.f ]]; then sources+=" -f $$item"; else sources+=" $$item"; fi; \
	  done; \
	  echo "read_slang$$sources --top $$top$$overrides"; \
	  echo "hierarchy -check -top $$top"; \
	  echo "proc"; \
	  echo "flatten"; \
	  echo "opt_clean"; \
	  echo "tee -o $$log.latch select -count t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"; \
	  echo "select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"; \
	  echo "scc -expect 0"; \
	  echo "check -assert"; \
	  echo "tee -o $$log.stat stat"; \
	} > $$log.ys; \
	if ! $(YOSYS) -q -l $$log -s $$log.ys > /dev/null; then \
	  echo "elab $$top $$params failed, see $$log" >&2; grep -iE "error|warning" $$log >&2 || true; exit 1; \
	fi; \
	macros=$$(awk '$$2 ~ /^fake(ram7|regfile)_/ {n += $$1} END {print n + 0}' $$log.stat); \
	echo "elab $$top $$params: no latch cell, no logic loop, no undriven or multiply driven net, $$macros macros"

test:
	$(PYTHON) -m pytest $(PYTEST_ARGS) --durations=20 -o cache_dir=build/.pytest_cache dv/tests

# use cases 1 and 2 on a build that exposes the internal queues, with the latency breakdowns in the log
profile:
	@mkdir -p build
	ALQ_PROFILE=1 $(PYTHON) -m pytest -o cache_dir=build/.pytest_cache dv/tests/top/test_top.py; status=$$?; \
	cat build/top/use_case1_profile/sim.log build/top/use_case2_profile/sim.log > build/profile.log; \
	echo "breakdowns in build/profile.log"; exit $$status

model:
	@command -v $(RUMUR) >/dev/null || { echo "error: rumur not found (apt-get install rumur)" >&2; exit 1; }
	@mkdir -p $(MODEL_DIR)
	@for run in $(MODEL_RUNS); do \
	  model=$${run%%:*}; \
	  settings=$$(echo "$${run#$$model}" | tr ':,' '  '); \
	  name=$$(echo "$$run" | tr ':,=' '__-'); \
	  test -f dv/model/$$model.m || { echo "error: no model dv/model/$$model.m" >&2; exit 1; }; \
	  echo "model $$run"; \
	  cp dv/model/$$model.m $(MODEL_DIR)/$$name.m; \
	  for setting in $$settings; do \
	    grep -q "^  $${setting%%=*}: " $(MODEL_DIR)/$$name.m || { echo "error: no constant $${setting%%=*} in $$model" >&2; exit 1; }; \
	    sed -i "s/^  $${setting%%=*}: .*;/  $${setting%%=*}: $${setting#*=};/" $(MODEL_DIR)/$$name.m; \
	  done; \
	  $(RUMUR) --threads $(MODEL_THREADS) --output $(MODEL_DIR)/$$name.c $(MODEL_DIR)/$$name.m; \
	  cc -O2 -mcx16 -o $(MODEL_DIR)/$$name $(MODEL_DIR)/$$name.c -lpthread; \
	  $(MODEL_DIR)/$$name > $(MODEL_DIR)/$$name.log || true; \
	  grep -v "states explored in" $(MODEL_DIR)/$$name.log | tail -n 5; \
	  grep -q "No error found" $(MODEL_DIR)/$$name.log || { echo "model $$run failed" >&2; exit 1; }; \
	done

model-full:
	$(MAKE) model MODEL_RUNS="$(MODEL_FULL_RUNS)" MODEL_DIR=build/model-full

mutants:
	$(PYTHON) dv/mutants/run.py

mutants-ci:
	$(PYTHON) dv/mutants/run.py --ci --jobs $(MUTANT_JOBS)

format:
	$(VERIBLE_FORMAT) --flagfile=.verible-format --inplace $(RTL_SOURCES)

format-check:
	@status=0; \
	for file in $(RTL_SOURCES); do \
	  $(VERIBLE_FORMAT) --flagfile=.verible-format --verify $$file > /dev/null 2>&1 || { echo "not formatted: $$file"; status=1; }; \
	done; \
	exit $$status

clean:
	rm -rf build

include syn/synth.mk
include dv/coverage/coverage.mk
include dv/formal/formal.mk
