# unit tests of rsy_dd_regs, for inclusion by the Makefile

DD_REGS_DIR := dv/dd/unit/regs

.PHONY: test-dd-regs

test-dd-regs: tool-check
	mkdir -p $(BUILD_DIR)/test
	$(PYTHON) dv/scripts/run_tests.py --tests $(DD_REGS_DIR)/tests.list \
	  --known $(DD_REGS_DIR)/known_failures.list --out $(BUILD_DIR)/dd/regs/unit \
	  --jobs $(JOBS) --json $(BUILD_DIR)/test/unit_dd_regs.json --timeout $(TEST_TIMEOUT) \
	  --top rsy_dd_regs_tb --run '$(SIM_RUN)' --random-init '' \
	  --files-large "-f $(DD_REGS_DIR)/large.f" \
	  --files-small "-f $(DD_REGS_DIR)/small.f"
