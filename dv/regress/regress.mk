# seeded regression of the random multi-queue test, included by the Makefile

REGRESS_DIR := dv/regress
REGRESS_OUT = $(BUILD_DIR)/regress
REGRESS_TESTS ?= random_queues
SEEDS ?= 200
SEED_BASE ?= 1000

.PHONY: regress

regress: tool-check regs-sv
	rm -rf $(REGRESS_OUT)
	mkdir -p $(REGRESS_OUT)
	$(PYTHON) $(REGRESS_DIR)/seeds.py --tests $(REGRESS_TESTS) --builds $(BUILDS) \
	  --seeds $(SEEDS) --base $(SEED_BASE) --out $(REGRESS_OUT)/regress.list
	status=0; \
	$(PYTHON) dv/scripts/run_tests.py --tests $(REGRESS_OUT)/regress.list --known $(KNOWN_LIST) \
	  --out $(REGRESS_OUT) --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  --json $(REGRESS_OUT)/regress.json \
	  --run '$(SIM_RUN)' --random-init '$(SIM_RANDOM_INIT)' \
	  --files-large '$(call TB_LISTS,large)' --files-small '$(call TB_LISTS,small)' \
	  | tee $(REGRESS_OUT)/runs.log || status=1; \
	$(PYTHON) $(REGRESS_DIR)/seeds.py --summary $(REGRESS_OUT)/regress.json || status=1; \
	exit $$status
