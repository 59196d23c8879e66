# seeded runs of the engine's random and performance tests, outside CI, included by the Makefile

DD_REGRESS_OUT = $(BUILD_DIR)/regress-dd
DD_THROUGHPUT_OUT = $(BUILD_DIR)/throughput-dd
DD_REGRESS_TESTS ?= random random_start random_faults
DD_THROUGHPUT_TESTS ?= throughput_wide throughput_wide_stall throughput_narrow_stall \
  start_gap start_gap_table throughput_table throughput_table_behind throughput_pitch
DD_REGRESS_BASE ?= 3000
DD_THROUGHPUT_BASE ?= 4000
DD_SEED_RUNS = $(PYTHON) $(DD_DIR)/scripts/seed_runs.py

# SEEDS counts only when it is given, because the Rousay-HSU regression sets its own default
DD_SEEDS_GIVEN = $(filter command line environment,$(origin SEEDS))
DD_REGRESS_SEEDS = $(if $(DD_SEEDS_GIVEN),$(SEEDS),50)
DD_THROUGHPUT_SEEDS = $(if $(DD_SEEDS_GIVEN),$(SEEDS),5)

DD_SEED_RUN = $(PYTHON) dv/scripts/run_tests.py --tests $(1)/seeds.list --known $(DD_KNOWN_LIST) \
  --out $(1) --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --top rsy_dd_tb --json $(1)/results.json \
  --run '$(SIM_RUN)' --random-init '$(subst rsy_top,rsy_dd_top,$(SIM_RANDOM_INIT))' \
  --files-large '$(call DD_TB_LISTS,large)' --files-small '$(call DD_TB_LISTS,small)'

.PHONY: regress-dd throughput-dd

regress-dd: tool-check
	rm -rf $(DD_REGRESS_OUT)
	mkdir -p $(DD_REGRESS_OUT)
	$(DD_SEED_RUNS) list --from $(DD_TEST_LIST) --tests $(DD_REGRESS_TESTS) --builds $(BUILDS) \
	  --seeds $(DD_REGRESS_SEEDS) --base $(DD_REGRESS_BASE) --out $(DD_REGRESS_OUT)/seeds.list
	status=0; \
	$(call DD_SEED_RUN,$(DD_REGRESS_OUT)) | tee $(DD_REGRESS_OUT)/runs.log || status=1; \
	$(DD_SEED_RUNS) summary $(DD_REGRESS_OUT)/results.json || status=1; \
	exit $$status

throughput-dd: tool-check
	rm -rf $(DD_THROUGHPUT_OUT)
	mkdir -p $(DD_THROUGHPUT_OUT)
	$(DD_SEED_RUNS) list --from $(DD_TEST_LIST) --tests $(DD_THROUGHPUT_TESTS) --builds $(BUILDS) \
	  --seeds $(DD_THROUGHPUT_SEEDS) --base $(DD_THROUGHPUT_BASE) \
	  --out $(DD_THROUGHPUT_OUT)/seeds.list
	status=0; \
	$(call DD_SEED_RUN,$(DD_THROUGHPUT_OUT)) | tee $(DD_THROUGHPUT_OUT)/runs.log || status=1; \
	$(DD_SEED_RUNS) figures $(DD_THROUGHPUT_OUT)/results.json || status=1; \
	exit $$status
