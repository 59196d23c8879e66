# unit tests of rsy_dd_rtn, for inclusion by the Makefile

DD_RTN_DIR := dv/dd/unit/rtn

.PHONY: test-dd-rtn

test-dd-rtn: tool-check
	mkdir -p $(BUILD_DIR)/test
	$(PYTHON) dv/scripts/run_tests.py --tests $(DD_RTN_DIR)/tests.list \
	  --known $(DD_RTN_DIR)/known_failures.list --out $(BUILD_DIR)/dd/rtn/unit \
	  --jobs $(JOBS) --json $(BUILD_DIR)/test/unit_dd_rtn.json --timeout $(TEST_TIMEOUT) \
	  --top rsy_dd_rtn_tb --run '$(SIM_RUN)' --random-init '' \
	  --files-large "-f $(DD_RTN_DIR)/large.f" \
	  --files-small "-f $(DD_RTN_DIR)/small.f"
