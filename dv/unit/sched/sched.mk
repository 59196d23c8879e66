# unit tests of rsy_sched, included by the Makefile

SCHED_DIR := dv/unit/sched

.PHONY: test-sched

test-sched: tool-check
	mkdir -p $(BUILD_DIR)/test
	$(PYTHON) dv/scripts/run_tests.py --tests $(SCHED_DIR)/sched.list \
	  --known $(SCHED_DIR)/known_failures.list --out $(BUILD_DIR)/sched/unit \
	  --jobs $(JOBS) --json $(BUILD_DIR)/test/unit_sched.json --timeout $(TEST_TIMEOUT) --top rsy_sched_tb \
	  --run '$(SIM_RUN)' --random-init '$(subst rsy_top,rsy_sched,$(SIM_RANDOM_INIT))' \
	  --files-large "+define+RSY_LARGE -f $(SCHED_DIR)/files.f" \
	  --files-small "+define+RSY_SMALL -f $(SCHED_DIR)/files.f"
