# unit tests of rsy_dd_out, included by the Makefile

DD_OUT_DIR := dv/dd/unit/out

.PHONY: test-dd-out

test-dd-out: tool-check
	mkdir -p $(BUILD_DIR)/test
	$(PYTHON) dv/scripts/run_tests.py --tests $(DD_OUT_DIR)/tests.list \
	  --known $(DD_OUT_DIR)/known_failures.list --out $(BUILD_DIR)/dd_out/unit \
	  --jobs $(JOBS) --json $(BUILD_DIR)/test/unit_dd_out.json --timeout $(TEST_TIMEOUT) \
	  --top rsy_dd_out_tb --run '$(SIM_RUN)' \
	  --random-init '$(subst rsy_top,rsy_dd_out,$(SIM_RANDOM_INIT))' \
	  --files-large "-f $(DD_OUT_DIR)/large.f" \
	  --files-small "-f $(DD_OUT_DIR)/small.f"
