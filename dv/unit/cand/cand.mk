# unit tests of rsy_cand and rsy_regs, included by the Makefile

CAND_DIR := dv/unit/cand

.PHONY: test-cand

test-cand: tool-check
	mkdir -p $(BUILD_DIR)/test
	$(PYTHON) dv/scripts/run_tests.py --tests $(CAND_DIR)/tests.list \
	  --known $(CAND_DIR)/known_failures.list --out $(BUILD_DIR)/cand/unit \
	  --jobs $(JOBS) --json $(BUILD_DIR)/test/unit_cand.json --timeout $(TEST_TIMEOUT) --top tb_cand \
	  --run '$(SIM_RUN)' --random-init '$(subst rsy_top,rsy_cand,$(SIM_RANDOM_INIT))' \
	  --files-large "+define+RSY_LARGE -f $(CAND_DIR)/files.f" \
	  --files-small "+define+RSY_SMALL -f $(CAND_DIR)/files.f"
