# unit tests of rsy_pref and rsy_rtn, included by the Makefile

PREF_DIR := dv/unit/pref

.PHONY: test-pref

test-pref: tool-check
	mkdir -p $(BUILD_DIR)/test
	$(PYTHON) dv/scripts/run_tests.py --tests $(PREF_DIR)/tests.list \
	  --known $(PREF_DIR)/known_failures.list --out $(BUILD_DIR)/pref/unit \
	  --jobs $(JOBS) --json $(BUILD_DIR)/test/unit_pref.json --timeout $(TEST_TIMEOUT) --top rsy_pref_tb \
	  --run '$(SIM_RUN)' --random-init '$(subst rsy_top,rsy_pref,$(SIM_RANDOM_INIT))' \
	  --files-large "-f $(PREF_DIR)/large.f" \
	  --files-small "-f $(PREF_DIR)/small.f"
