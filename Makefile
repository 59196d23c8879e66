include tools/tools.mk
include syn/asap7.mk
include tools/pnr.mk
include syn/pnr/pnr.mk
include dv/unit/sched/sched.mk
include dv/unit/datapath/datapath.mk
include dv/unit/cand/cand.mk
include dv/unit/pref/pref.mk
include dv/regress/regress.mk
include dv/gate/gate.mk
include dv/dd/dd.mk
include dv/dd/regress.mk
include dv/dd/unit/job/job.mk
include dv/dd/unit/fetch/fetch.mk
include dv/dd/unit/rtn/rtn.mk
include dv/dd/unit/tree/tree.mk
include dv/dd/unit/out/out.mk
include dv/dd/unit/regs/regs.mk

UNIT_SUITES := sched datapath cand pref
DD_UNIT_SUITES := dd-job dd-fetch dd-rtn dd-tree dd-out dd-regs

SHELL := bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := help

BUILD_DIR := build
BUILDS := large small
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 1200
SYNTH_THREADS ?= 4
PYTHON ?= python3
CC ?= gcc

DESIGN_LIST = rtl/rsy_$(1).f
MACRO_LIST = rtl/macros.f
TB_LISTS = -f rtl/rsy_$(1).f -f rtl/macros.f $(REGS_SV) -f dv/tb.f

REGS_SV := $(BUILD_DIR)/regs/rsy_regs_h_pkg.sv
TEST_LIST := dv/tests/tests.list dv/tests/queue_tests.list dv/tests/mutant_tests.list \
  dv/tests/random_tests.list
KNOWN_LIST := dv/tests/known_failures.list

VERILATOR_LINT := verilator --lint-only --quiet -Wall --default-language 1364-2005 dv/lint/verilator.vlt
SLANG_LINT := slang -f dv/lint/slang.f

COVERAGE_JOBS ?= 4
# the tests are inlined into one coroutine of over 10 MB of C++, which the C++ compiler did not
# finish in 45 minutes at -Os or 25 minutes at -O1, so the model is built without optimization
COVERAGE_COMPILE := verilator --binary --timing --assert --coverage-line --coverage-user \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -j $(COVERAGE_JOBS) \
  -MAKEFLAGS OPT_FAST=-O0 {files} --top-module {top} -Mdir {build_dir} -o Vtb
# the error limit matches the simulator's, so that a listed failure runs to its summary line
COVERAGE_RUN := {build_dir}/Vtb +verilator+seed+{seed} +verilator+error+limit+1000 \
  +verilator+coverage+file+{run_dir}/coverage.dat {options} {plusargs}
COVERAGE_RANDOM_INIT := +verilator+rand+reset+2
COVERAGE_TARGET := 90
COVERAGE_LISTS := $(TEST_LIST)
COVERAGE_PLAN := doc/verification.rst
COVERAGE_DD_PLAN := doc/dd_verification.rst
COVERAGE_DD_WAIVERS :=
# tests of the engine's list that the coverage run leaves out (make test-dd runs them)
COVERAGE_DD_SKIP := largest_job throughput_pitch stop_table tail_wrap
# long runs of Rousay-HSU's lists that the coverage run leaves out (make test runs them)
COVERAGE_SKIP := throughput throughput_b2b isolation isolation_review
FORMAL_TIMEOUT ?= 1800
FORMAL_JOBS ?= $(JOBS)

.PHONY: help lint test test-top elab synth synth-small coverage formal mutants regs-sv tool-check clean

help:
	@echo "make lint         Verilator -Wall and slang on both builds of both blocks"
	@echo "make test         unit benches and every line of $(TEST_LIST) in the simulator (JOBS=$(JOBS)),"
	@echo "                  then the dedispersion engine's unit benches and $(DD_TEST_LIST)"
	@echo "make elab         synthesis read of both builds: no latch, loop, undriven or multiply driven net"
	@echo "make synth        large build through synthesis at 2222 ps on ASAP7"
	@echo "make synth-small  small build through synthesis"
	@echo "                  BLOCK=dd on either takes the dedispersion engine instead"
	@echo "make pnr          one build laid out at both corners (BUILD=small or large), then pnr-report"
	@echo "make pnr-report   routed nets, DRC, setup and hold WNS and TNS per corner, area and cells of a layout"
	@echo "                  BLOCK=dd on either lays out the dedispersion engine in $(BUILD_DIR)/pnr/dd-BUILD"
	@echo "make coverage     both blocks' test lists in Verilator: line and branch coverage ($(COVERAGE_TARGET)% target)"
	@echo "                  of rtl/ and of rtl/dd/, and every cover point of $(COVERAGE_PLAN) and"
	@echo "                  $(COVERAGE_DD_PLAN) hit in each build it lists (coverage-top, coverage-dd for one)"
	@echo "make formal       every dv/formal/*/*.sby"
	@echo "make mutants      every row of dv/mutants/mutants.tsv (MUTANT_IDS=m03 for one)"
	@echo "                  the table is drawn once by $(PYTHON) dv/mutants/draw.py, which only adds rows"
	@echo "make regress      SEEDS seeds per build of the random multi-queue test (SEEDS=$(SEEDS), JOBS=$(JOBS))"
	@echo "make regress-dd   SEEDS seeds per build of the engine's random and random_start tests"
	@echo "                  (SEEDS=$(DD_REGRESS_SEEDS), JOBS=$(JOBS)), not in CI"
	@echo "make throughput-dd SEEDS seeds per build of each engine performance test, then the"
	@echo "                  lowest, mean and highest figure against its target (SEEDS=$(DD_THROUGHPUT_SEEDS)), not in CI"
	@echo "make equiv        equivalence of a netlist with the RTL (BUILD=large or small, NETLIST=...)"
	@echo "make gate-test    all_sums and random_spectra on a netlist with the cell models"
	@echo "make gate-reset   a netlist from X: every control output known through reset"
	@echo "                  BLOCK=dd on these three checks the dedispersion engine (gate-test runs shapes and random)"
	@echo "make regs-sv      sw/rsy_regs.h as the package rsy_regs_h_pkg in $(REGS_SV)"
	@echo "make clean        remove $(BUILD_DIR)/"
	@echo "CI runs: make -k lint test elab formal mutants coverage"

tool-check:
	@for tool in verilator slang $(CC) $(PYTHON) $(SIM_TOOL) $(SYNTH_TOOL); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool" >&2; exit 1; }; \
	done

lint: tool-check
	@failed=0; \
	for build in $(BUILDS); do \
	  echo "lint $$build: Verilator"; \
	  $(VERILATOR_LINT) -f rtl/rsy_$$build.f -f $(MACRO_LIST) --top-module rsy_top || failed=1; \
	  echo "lint $$build: slang"; \
	  $(SLANG_LINT) -f rtl/rsy_$$build.f -f $(MACRO_LIST) --top rsy_top -q || failed=1; \
	  echo "lint $$build: sw/rsy_regs.h"; \
	  $(CC) -std=c11 -Wall -Wextra -pedantic -Werror -fsyntax-only \
	    -DRSY_$$(echo $$build | tr a-z A-Z) -x c sw/rsy_regs.h || failed=1; \
	  echo "lint dedispersion $$build: Verilator"; \
	  $(VERILATOR_LINT) -f rtl/rsy_dd_$$build.f -f $(MACRO_LIST) --top-module rsy_dd_top || failed=1; \
	  echo "lint dedispersion $$build: slang"; \
	  $(SLANG_LINT) -f rtl/rsy_dd_$$build.f -f $(MACRO_LIST) --top rsy_dd_top -q || failed=1; \
	  echo "lint dedispersion $$build: sw/rsy_dd_regs.h"; \
	  $(CC) -std=c11 -Wall -Wextra -pedantic -Werror -fsyntax-only \
	    -DRSY_DD_$$(echo $$build | tr a-z A-Z) -x c sw/rsy_dd_regs.h || failed=1; \
	done; \
	echo "lint dedispersion: sw/rsy_dd_regs.h against the register map"; \
	$(PYTHON) dv/dd/scripts/check_regs_h.py --cc $(CC) sw/rsy_dd_regs.h || failed=1; \
	if [ $$failed -ne 0 ]; then echo "lint: findings above" >&2; exit 1; fi; \
	echo "lint: clean"

# unit benches first, then the top-level suite, then one summary line
test: tool-check regs-sv
	@mkdir -p $(BUILD_DIR)/test; rm -f $(BUILD_DIR)/test/*.json; status=0; \
	for suite in $(UNIT_SUITES); do \
	  $(MAKE) --no-print-directory test-$$suite || status=1; \
	done; \
	$(MAKE) --no-print-directory test-top || status=1; \
	for suite in $(DD_UNIT_SUITES); do \
	  $(MAKE) --no-print-directory test-$$suite || status=1; \
	done; \
	$(MAKE) --no-print-directory test-dd-checkers || status=1; \
	$(MAKE) --no-print-directory test-dd || status=1; \
	$(PYTHON) dv/scripts/test_summary.py $(BUILD_DIR)/test/*.json || status=1; \
	exit $$status

test-top: tool-check regs-sv
	$(PYTHON) dv/scripts/run_tests.py $(addprefix --tests ,$(TEST_LIST)) --known $(KNOWN_LIST) \
	  --out $(BUILD_DIR)/test --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  --json $(BUILD_DIR)/test/top.json $(if $(ONLY),--only $(ONLY)) \
	  --run '$(SIM_RUN)' --random-init '$(SIM_RANDOM_INIT)' \
	  --files-large '$(call TB_LISTS,large)' --files-small '$(call TB_LISTS,small)'

elab: tool-check
	@failed=0; \
	for build in $(BUILDS); do \
	  $(ELAB) $(BUILD_DIR)/elab/$$build.log rtl/rsy_$$build.f $(MACRO_LIST) || failed=1; \
	  $(ELAB_DD) $(BUILD_DIR)/elab/dd_$$build.log rtl/rsy_dd_$$build.f $(MACRO_LIST) || failed=1; \
	done; \
	exit $$failed

# BLOCK=dd takes the dedispersion engine through synthesis instead
ifeq ($(BLOCK),dd)
synth: tool-check
	$(SYNTH_DD) $(BUILD_DIR)/synth-dd rtl/rsy_dd_large.f syn/constraints.sdc $(SYNTH_THREADS) $(SYNTH_LIBS)

synth-small: tool-check
	$(SYNTH_DD) $(BUILD_DIR)/synth-dd-small rtl/rsy_dd_small.f syn/constraints.sdc $(SYNTH_THREADS) $(SYNTH_LIBS)
else
synth: tool-check
	$(SYNTH) $(BUILD_DIR)/synth $(call DESIGN_LIST,large) syn/constraints.sdc $(SYNTH_THREADS) $(SYNTH_LIBS)

synth-small: tool-check
	$(SYNTH) $(BUILD_DIR)/synth-small $(call DESIGN_LIST,small) syn/constraints.sdc $(SYNTH_THREADS) $(SYNTH_LIBS)
endif

.PHONY: coverage-top coverage-dd

# the two blocks' parts run side by side, so that one's compile overlaps the other's runs
coverage: tool-check regs-sv
	@status=0; mkdir -p $(BUILD_DIR); \
	$(MAKE) --no-print-directory coverage-top >$(BUILD_DIR)/coverage-top.log 2>&1 & top=$$!; \
	$(MAKE) --no-print-directory coverage-dd || status=1; \
	wait $$top || status=1; \
	cat $(BUILD_DIR)/coverage-top.log; \
	for part in coverage coverage-dd; do \
	  cat $(BUILD_DIR)/$$part/figure.txt 2>/dev/null || { echo "$$part: no figure" >&2; status=1; }; \
	done; \
	exit $$status

coverage-top: tool-check regs-sv
	rm -rf $(BUILD_DIR)/coverage
	mkdir -p $(BUILD_DIR)/coverage
	for name in $(COVERAGE_SKIP); do \
	  grep -q "^$$name " $(COVERAGE_LISTS) || { echo "$$name is not in $(COVERAGE_LISTS)" >&2; exit 1; }; \
	done
	cat $(COVERAGE_LISTS) | awk -v skip='$(COVERAGE_SKIP)' 'BEGIN { count = split(skip, names); \
	  for (n = 1; n <= count; n++) left[names[n]] = 1 } !($$1 in left)' > $(BUILD_DIR)/coverage/tests.list
	status=0; \
	$(PYTHON) dv/scripts/run_tests.py --tests $(BUILD_DIR)/coverage/tests.list --known $(KNOWN_LIST) \
	  --out $(BUILD_DIR)/coverage --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  --compile '$(COVERAGE_COMPILE)' --run '$(COVERAGE_RUN)' \
	  --random-init '$(COVERAGE_RANDOM_INIT)' \
	  --files-large '$(call TB_LISTS,large)' --files-small '$(call TB_LISTS,small)' || status=1; \
	verilator_coverage --write-info $(BUILD_DIR)/coverage/merged.info \
	  $(BUILD_DIR)/coverage/*/coverage.dat || status=1; \
	$(PYTHON) dv/scripts/coverage_summary.py $(BUILD_DIR)/coverage/merged.info --name Rousay-HSU \
	  --under rtl/ --exclude rtl/macros/ --exclude rtl/dd/ --target $(COVERAGE_TARGET) \
	  --plan $(COVERAGE_PLAN) --figure $(BUILD_DIR)/coverage/figure.txt \
	  --data $(BUILD_DIR)/coverage/*/coverage.dat || status=1; \
	exit $$status

coverage-dd: tool-check
	rm -rf $(BUILD_DIR)/coverage-dd
	mkdir -p $(BUILD_DIR)/coverage-dd
	for name in $(COVERAGE_DD_SKIP); do \
	  grep -q "^$$name " $(DD_TEST_LIST) || { echo "$$name is not in $(DD_TEST_LIST)" >&2; exit 1; }; \
	done
	awk -v skip='$(COVERAGE_DD_SKIP)' 'BEGIN { count = split(skip, names); \
	  for (n = 1; n <= count; n++) left[names[n]] = 1 } !($$1 in left)' \
	  $(DD_TEST_LIST) > $(BUILD_DIR)/coverage-dd/tests.list
	status=0; \
	$(PYTHON) dv/scripts/run_tests.py --tests $(BUILD_DIR)/coverage-dd/tests.list \
	  --known $(DD_KNOWN_LIST) --out $(BUILD_DIR)/coverage-dd --jobs $(JOBS) \
	  --timeout $(TEST_TIMEOUT) --top rsy_dd_tb \
	  --compile '$(COVERAGE_COMPILE)' --run '$(COVERAGE_RUN)' \
	  --random-init '$(COVERAGE_RANDOM_INIT)' \
	  --files-large '$(call DD_TB_LISTS,large)' --files-small '$(call DD_TB_LISTS,small)' || status=1; \
	verilator_coverage --write-info $(BUILD_DIR)/coverage-dd/merged.info \
	  $(BUILD_DIR)/coverage-dd/*/coverage.dat || status=1; \
	$(PYTHON) dv/scripts/coverage_summary.py $(BUILD_DIR)/coverage-dd/merged.info \
	  --name "dedispersion engine" --under rtl/dd/ --target $(COVERAGE_TARGET) \
	  $(if $(COVERAGE_DD_WAIVERS),--waivers $(COVERAGE_DD_WAIVERS)) --plan $(COVERAGE_DD_PLAN) \
	  --figure $(BUILD_DIR)/coverage-dd/figure.txt \
	  --data $(BUILD_DIR)/coverage-dd/*/coverage.dat || status=1; \
	exit $$status

# the proofs are independent, so they run side by side, FORMAL_JOBS at a time
formal: tool-check
	@command -v sby >/dev/null || { echo "missing tool: sby" >&2; exit 1; }
	@shopt -s nullglob; proofs=(dv/formal/*/*.sby); \
	if [ $${#proofs[@]} -eq 0 ]; then echo "formal: no proofs in dv/formal/" >&2; exit 1; fi; \
	mkdir -p $(BUILD_DIR)/formal; summary=$(BUILD_DIR)/formal/summary.txt; rm -f $$summary; \
	prove() { \
	  proof=$$1; name=$$(basename $$(dirname $$proof))_$$(basename $$proof .sby); \
	  work=$(CURDIR)/$(BUILD_DIR)/formal/$$name; rm -rf $$work; start=$$(date +%s); \
	  if (cd $$(dirname $$proof) && timeout $(FORMAL_TIMEOUT) sby -d $$work $$(basename $$proof) >$$work.log 2>&1) \
	     && grep -q '^PASS' $$work/status 2>/dev/null; then \
	    echo "PASS  $$proof ($$(( $$(date +%s) - start )) s)"; \
	  else \
	    echo "FAIL  $$proof ($$(cat $$work/status 2>/dev/null || echo no result within $(FORMAL_TIMEOUT) s), see $$work.log)"; \
	  fi; \
	}; \
	export -f prove; \
	printf '%s\n' "$${proofs[@]}" | xargs -P $(FORMAL_JOBS) -I{} bash -c 'prove {}' | tee $$summary; \
	passed=$$(grep -c '^PASS' $$summary || true); \
	echo "formal: $$passed of $${#proofs[@]} proofs pass"; \
	[ "$$passed" -eq $${#proofs[@]} ]

mutants: tool-check regs-sv
	$(PYTHON) dv/mutants/run.py --out $(BUILD_DIR)/mutants --timeout $(TEST_TIMEOUT) \
	  --run '$(SIM_RUN)' --compile '$(SIM_COMPILE)' --random-init '$(SIM_RANDOM_INIT)' \
	  --files '$(call TB_LISTS,{build})' $(MUTANT_IDS)

regs-sv:
	$(PYTHON) dv/scripts/regs_to_sv.py sw/rsy_regs.h $(REGS_SV)

clean:
	rm -rf $(BUILD_DIR)
