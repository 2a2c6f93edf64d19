PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
BUILD     ?= build
JOBS      ?= $(shell nproc)

TOP       := rfa_top
LEAVES    := rfa_ram_sp rfa_ram_1r1w rfa_secded_enc rfa_secded_dec rfa_parity_gen \
             rfa_parity_chk rfa_credit_cnt rfa_fifo rfa_link_tx rfa_link_rx
MIN_PARAMS := -GENABLE_FP=0 -GENABLE_CAS128=0 -GENABLE_SYNC=0
VLT       := rtl/lint/verilator.vlt

VERILATOR_LINT := $(VERILATOR) --lint-only -Wall --assert $(VLT)
SLANG_LINT     := $(SLANG) -q -Wextra -Werror

FORMAT_FLAGS := rtl/lint/verible.format
FORMAT_FILES := $(wildcard rtl/*.v rtl/*.vh rtl/sva/*.sv)

# TEST_RUN= on the command line makes test and coverage read the run already in TEST_BUILD.
TEST_BUILD ?= $(BUILD)/tests
TEST_JOBS  ?= $(JOBS)
TEST_RUN   ?= sim

export TMPDIR := /tmp

# Synthesis and layout on ASAP7, outside CI.
include syn/syn.mk

# Code and functional coverage.
include dv/coverage/coverage.mk

# SymbiYosys proofs.
include formal/formal.mk

.PHONY: all ci sim lint lint-verilator lint-slang lint-format lint-defs format elab test \
        model mutants clean

all: ci

# CONTINUOUS INTEGRATION
# All checks share one make of JOBS jobs. The bench runner, the mutant runner and the proof
# sub-make take one of make's job tokens for each task past their first, so the long proofs
# and the mutants overlap the benches, and no more tasks run at once than JOBS. That keeps
# the wall-clock limits of proofs and benches safe on two cores. sim is named first because
# make's first job holds no token, so the test run can later take every token. The second
# round judges the test run for make test and make coverage. It runs even when the first
# failed, and ci fails at the end.
ci:
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(JOBS) --output-sync=target \
	  sim mutants formal lint elab || status=1; \
	$(MAKE) --no-print-directory -k test coverage TEST_RUN= || status=1; \
	if [ $$status -ne 0 ]; then echo "make ci: FAIL"; else echo "make ci: PASS"; fi; \
	exit $$status

lint: lint-verilator lint-slang lint-format lint-defs

# The leaves are also linted as tops with their own checkers.
lint-verilator:
	$(VERILATOR_LINT) --top-module $(TOP) -f rtl/rfa.f
	$(VERILATOR_LINT) --top-module $(TOP) -f rtl/rfa.f -f rtl/rfa_sva.f
	$(VERILATOR_LINT) --top-module $(TOP) $(MIN_PARAMS) -f rtl/rfa_min.f
	$(VERILATOR_LINT) --top-module $(TOP) $(MIN_PARAMS) -f rtl/rfa_min.f -f rtl/rfa_sva.f
	set -e; for leaf in $(LEAVES); do \
	  echo "verilator lint $$leaf"; \
	  $(VERILATOR_LINT) --top-module $$leaf -f rtl/rfa.f -f rtl/rfa_sva.f; \
	done

lint-slang:
	$(SLANG_LINT) --top $(TOP) -f rtl/rfa.f
	$(SLANG_LINT) --top $(TOP) -f rtl/rfa.f -f rtl/rfa_sva.f
	$(SLANG_LINT) --top $(TOP) $(MIN_PARAMS) -f rtl/rfa_min.f
	$(SLANG_LINT) --top $(TOP) $(MIN_PARAMS) -f rtl/rfa_min.f -f rtl/rfa_sva.f
	set -e; for leaf in $(LEAVES); do \
	  echo "slang lint $$leaf"; \
	  $(SLANG_LINT) --top $$leaf -f rtl/rfa.f -f rtl/rfa_sva.f; \
	done

# The testbench keeps its own encodings, typed from the interface specification. This
# fails when the RTL headers disagree with them or declare a name the check cannot map.
lint-defs:
	$(PYTHON) dv/check_defs.py

# FORMAT
# lint-format prints what Verible would change in every shipped RTL and checker file and
# fails on any difference. format rewrites the files in place.
lint-format:
	mkdir -p $(BUILD)/format
	@set -e; status=0; for file in $(FORMAT_FILES); do \
	  $(VERIBLE_FORMAT) --flagfile=$(FORMAT_FLAGS) $$file > $(BUILD)/format/formatted; \
	  diff -u $$file $(BUILD)/format/formatted || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "lint-format: run make format"; fi; \
	exit $$status

format:
	$(VERIBLE_FORMAT) --flagfile=$(FORMAT_FLAGS) --inplace $(FORMAT_FILES)

# ELABORATION
# Each run reads one build under SYNTHESIS, flattens it and fails on a latch, a logic
# loop, or an undriven or multiply driven net.
ELAB_CHECKS := hierarchy -check; proc; flatten; \
               select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr t:\$$_DLATCH_* t:\$$_SR_*; \
               check -assert

elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/default.log \
	  -p "read_slang -D SYNTHESIS --top $(TOP) -f rtl/rfa.f -f syn/macros.f; $(ELAB_CHECKS)"
	$(YOSYS) -q -l $(BUILD)/elab/minimal.log \
	  -p "read_slang -D SYNTHESIS --top $(TOP) $(MIN_PARAMS) -f rtl/rfa_min.f -f syn/macros.f; $(ELAB_CHECKS)"
	set -e; for leaf in $(LEAVES); do \
	  echo "yosys elab $$leaf"; \
	  $(YOSYS) -q -l $(BUILD)/elab/$$leaf.log \
	    -p "read_slang -D SYNTHESIS --top $$leaf -f rtl/rfa.f -f syn/macros.f; $(ELAB_CHECKS)"; \
	done

# TESTS
# One run of every bench, built with line and user coverage, serves both make test and make
# coverage. The run itself passes whenever it finished, and each target judges its results.
sim:
	env -u RFA_COVERAGE_DIR $(PYTHON) dv/run_tests.py --coverage --no-report -j $(TEST_JOBS) \
	  --build $(TEST_BUILD)

test: $(TEST_RUN)
	$(PYTHON) dv/run_tests.py --report --build $(TEST_BUILD)

# PERFORMANCE TARGETS
# Each runs one test of the top_targets bench, which prints its figure against the target.
# A missed target fails here even when the test is listed as a known failure.
.PHONY: perf-hit-latency perf-contended-add perf-distinct-miss
PERF_LOG := $(BUILD)/perf/top_targets/run.log
PERF_RUN = $(PYTHON) dv/run_tests.py --filter top_targets --test '$(1)$$' --build $(BUILD)/perf; \
  status=$$?; grep -h -E '^(HIT|distinct misses|TARGET)' $(PERF_LOG); \
  grep -q -E '^TARGET .* PASS$$' $(PERF_LOG) || status=1; exit $$status

perf-hit-latency:
	$(call PERF_RUN,test_target_hit_latency)
perf-contended-add:
	$(call PERF_RUN,test_target_contended_add)
perf-distinct-miss:
	$(call PERF_RUN,test_target_distinct_miss)

# Murphi models of the retransmission protocol and the Unique handoff, outside CI.
model:
	BUILD_DIR=$(abspath $(BUILD))/murphi bash dv/murphi/run_models.sh

# One-line RTL faults of the units listed in dv/mutants/units_in_ci.txt. Each row runs only
# its own test, on a model built from the unchanged one.
MUTANT_JOBS ?= $(JOBS)

mutants:
	$(PYTHON) dv/mutants/run_mutants.py -j $(MUTANT_JOBS) --build $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
