FORMAL_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
FORMAL_WORK := build/formal
SBY ?= sby
EQY ?= eqy

# proofs, each as file or file:task of the .sby files in this folder
FORMAL_TASKS ?= \
	alq_bank_decide \
	alq_tracker:prove \
	alq_tracker:accept_race \
	alq_tracker:cover \
	alq_bank:bmc \
	alq_bank:one_line \
	alq_bank:evict

# equivalence proofs of mutants from dv/mutants/mutants.tsv
FORMAL_MUTANT_SBY ?= dv/tests/io_port/io_write_ready_reset.sby
FORMAL_MUTANT_EQY ?= dv/tests/bank_unit/srsp_idle_data.eqy

.PHONY: formal formal-mutants

formal:
	@command -v $(SBY) > /dev/null || { echo "error: $(SBY) not found on PATH" >&2; exit 1; }
	@mkdir -p $(FORMAL_WORK)
	@status=0; \
	for entry in $(FORMAL_TASKS); do \
	  file=$${entry%%:*}; \
	  task=$$(echo "$$entry" | sed -n 's/^[^:]*://p'); \
	  name=$$file$${task:+_$$task}; \
	  config=$$($(SBY) --dumpcfg $(FORMAL_HOME)/$$file.sby $$task); \
	  mode=$$(echo "$$config" | awk '$$1 == "mode" {print $$2}'); \
	  depth=$$(echo "$$config" | awk '$$1 == "depth" {print $$2}'); \
	  engine=$$(echo "$$config" | awk '/^\[engines\]/ {getline; print; exit}'); \
	  expect=$$(echo "$$config" | awk '$$1 == "expect" {print $$2}'); \
	  start=$$(date +%s); \
	  rc=0; \
	  $(SBY) -f -d $(FORMAL_WORK)/$$name $(FORMAL_HOME)/$$file.sby $$task > /dev/null 2>&1 || rc=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  result=$$(cut -d' ' -f1 $(FORMAL_WORK)/$$name/status 2> /dev/null || echo ERROR); \
	  case "$$mode:$$engine" in \
	    prove:abc*) reach="unbounded";; \
	    prove:*) reach="unbounded by k-induction, depth $$depth";; \
	    cover:*) reach="cover, depth $$depth";; \
	    *) reach="bounded, depth $$depth";; \
	  esac; \
	  if [ $$rc -eq 0 ]; then \
	    echo "formal $$name: $$result$${expect:+ (expected $$expect)}, $$reach, $$engine, $${seconds} s"; \
	  else \
	    echo "formal $$name: $$result, $$reach, $$engine, $${seconds} s, see $(FORMAL_WORK)/$$name/logfile.txt" >&2; \
	    grep -E "asserted in frame|failed assertion|failed cover|ERROR|Error" $(FORMAL_WORK)/$$name/logfile.txt 2> /dev/null \
	      | head -n 10 | sed 's/^/  /' >&2 || true; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

formal-mutants:
	@for tool in $(SBY) $(EQY); do \
	  command -v $$tool > /dev/null || { echo "error: $$tool not found on PATH" >&2; exit 1; }; \
	done
	@mkdir -p $(FORMAL_WORK) build/mutants
	@status=0; \
	for file in $(FORMAL_MUTANT_SBY); do \
	  name=$$(basename $$file .sby); \
	  if $(SBY) -f -d $(FORMAL_WORK)/$$name $$file > /dev/null 2>&1; then \
	    echo "formal-mutants $$name: PASS"; \
	  else \
	    echo "formal-mutants $$name: FAIL, see $(FORMAL_WORK)/$$name/logfile.txt" >&2; status=1; \
	  fi; \
	done; \
	for file in $(FORMAL_MUTANT_EQY); do \
	  name=$$(basename $$file .eqy); \
	  if $(EQY) -f -d build/mutants/$$name/eqy $$file > /dev/null 2>&1; then \
	    echo "formal-mutants $$name: PASS"; \
	  else \
	    echo "formal-mutants $$name: FAIL, see build/mutants/$$name/eqy/logfile.txt" >&2; status=1; \
	  fi; \
	done; \
	exit $$status
