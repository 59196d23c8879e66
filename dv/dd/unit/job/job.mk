# unit tests of rsy_dd_job

DD_JOB_DIR := dv/dd/unit/job

.PHONY: test-dd-job

test-dd-job: tool-check
	mkdir -p $(BUILD_DIR)/test
	$(PYTHON) dv/scripts/run_tests.py --tests $(DD_JOB_DIR)/tests.list \
	  --known $(DD_JOB_DIR)/known_failures.list --out $(BUILD_DIR)/dd/job/unit \
	  --jobs $(JOBS) --json $(BUILD_DIR)/test/unit_dd_job.json --timeout $(TEST_TIMEOUT) --top rsy_dd_job_tb \
	  --run '$(SIM_RUN)' --random-init '$(subst rsy_top,rsy_dd_job,$(SIM_RANDOM_INIT))' \
	  --files-large "-f $(DD_JOB_DIR)/large.f" \
	  --files-small "-f $(DD_JOB_DIR)/small.f"
