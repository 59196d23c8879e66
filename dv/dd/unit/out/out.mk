# unit tests of rsy_dd_out, included by the Makefile

DD_OUT_DIR := dv/dd/unit/out

.PHONY: test-dd-out test-dd-out-fault

test-dd-out: tool-check
	mkdir -p $(BUILD_DIR)/test
	status=0; \
	$(PYTHON) dv/scripts/run_tests.py --tests $(DD_OUT_DIR)/tests.list \
	  --known $(DD_OUT_DIR)/known_failures.list --out $(BUILD_DIR)/dd_out/unit \
	  --jobs $(JOBS) --json $(BUILD_DIR)/test/unit_dd_out.json --timeout $(TEST_TIMEOUT) \
	  --top rsy_dd_out_tb --run '$(SIM_RUN)' \
	  --random-init '$(subst rsy_top,rsy_dd_out,$(SIM_RANDOM_INIT))' \
	  --files-large "-f $(DD_OUT_DIR)/large.f" \
	  --files-small "-f $(DD_OUT_DIR)/small.f" || status=1; \
	$(MAKE) --no-print-directory test-dd-out-fault || status=1; \
	exit $$status

# the start race planted again in a copy of the unit, which start_race must report
test-dd-out-fault: tool-check
	$(PYTHON) $(DD_OUT_DIR)/planted_fault.py --run '$(SIM_RUN)' --out $(BUILD_DIR)/dd_out/start_race_fault \
	  --patch $(DD_OUT_DIR)/start_race_fault.patch --test start_race --seed 12 \
	  --assertion a_run_after_setup
