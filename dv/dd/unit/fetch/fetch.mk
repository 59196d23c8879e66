# unit tests of rsy_dd_fetch, for inclusion by the Makefile

DD_FETCH_DIR := dv/dd/unit/fetch

.PHONY: test-dd-fetch

test-dd-fetch: tool-check
	mkdir -p $(BUILD_DIR)/test
	$(PYTHON) dv/scripts/run_tests.py --tests $(DD_FETCH_DIR)/tests.list \
	  --known $(DD_FETCH_DIR)/known_failures.list --out $(BUILD_DIR)/dd/fetch/unit \
	  --jobs $(JOBS) --json $(BUILD_DIR)/test/unit_dd_fetch.json --timeout $(TEST_TIMEOUT) \
	  --top rsy_dd_fetch_tb --run '$(SIM_RUN)' --random-init '' \
	  --files-large "-f $(DD_FETCH_DIR)/large.f" \
	  --files-small "-f $(DD_FETCH_DIR)/small.f"
