# unit tests of rsy_lookup, rsy_hsum and rsy_peak, included by the Makefile

DATAPATH_DIR := dv/unit/datapath

.PHONY: test-datapath

# a random start state is given to the unit under test of each bench
test-datapath: tool-check
	@mkdir -p $(BUILD_DIR)/test; status=0; \
	$(PYTHON) dv/scripts/run_tests.py --tests $(DATAPATH_DIR)/sum.list \
	  --known $(DATAPATH_DIR)/known_failures.list --out $(BUILD_DIR)/datapath/sum \
	  --jobs $(JOBS) --json $(BUILD_DIR)/test/unit_sum.json --timeout $(TEST_TIMEOUT) --top rsy_datapath_sum_tb \
	  --run '$(SIM_RUN)' --random-init '$(subst rsy_top,rsy_peak,$(SIM_RANDOM_INIT))' \
	  --files-large "+define+RSY_LARGE -f $(DATAPATH_DIR)/files_sum.f" \
	  --files-small "+define+RSY_SMALL -f $(DATAPATH_DIR)/files_sum.f" || status=1; \
	$(PYTHON) dv/scripts/run_tests.py --tests $(DATAPATH_DIR)/lookup.list \
	  --known $(DATAPATH_DIR)/known_failures.list --out $(BUILD_DIR)/datapath/lookup \
	  --jobs $(JOBS) --json $(BUILD_DIR)/test/unit_lookup.json --timeout $(TEST_TIMEOUT) --top rsy_datapath_lookup_tb \
	  --run '$(SIM_RUN)' --random-init '$(subst rsy_top,rsy_lookup,$(SIM_RANDOM_INIT))' \
	  --files-large "+define+RSY_LARGE -f $(DATAPATH_DIR)/files_lookup.f" \
	  --files-small "+define+RSY_SMALL -f $(DATAPATH_DIR)/files_lookup.f" || status=1; \
	exit $$status
