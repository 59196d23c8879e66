# top-level tests of the dedispersion engine, included by the Makefile

DD_DIR := dv/dd
DD_TEST_LIST := $(DD_DIR)/tests/tests.list
DD_KNOWN_LIST := $(DD_DIR)/tests/known_failures.list
DD_TB_LISTS = -f rtl/rsy_dd_$(1).f -f rtl/macros.f -f $(DD_DIR)/tb.f

.PHONY: test-dd

test-dd: tool-check
	mkdir -p $(BUILD_DIR)/test
	$(PYTHON) dv/scripts/run_tests.py --tests $(DD_TEST_LIST) --known $(DD_KNOWN_LIST) \
	  --out $(BUILD_DIR)/dd --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --top rsy_dd_tb \
	  --json $(BUILD_DIR)/test/dd.json $(if $(ONLY),--only $(ONLY)) \
	  --run '$(SIM_RUN)' --random-init '$(subst rsy_top,rsy_dd_top,$(SIM_RANDOM_INIT))' \
	  --files-large '$(call DD_TB_LISTS,large)' --files-small '$(call DD_TB_LISTS,small)'

.PHONY: test-dd-checkers

# one planted fault per top-level checker assertion, each of which must be reported
test-dd-checkers: tool-check
	$(PYTHON) dv/dd/checkers/selftest/run_selftest.py --run '$(SIM_RUN)' \
	  --out $(BUILD_DIR)/dd-checkers --jobs $(JOBS)
