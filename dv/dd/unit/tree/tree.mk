# unit tests of rsy_dd_tree, included by the Makefile

DD_TREE_DIR := dv/dd/unit/tree

.PHONY: test-dd-tree

test-dd-tree: tool-check
	mkdir -p $(BUILD_DIR)/test
	$(PYTHON) dv/scripts/run_tests.py --tests $(DD_TREE_DIR)/tests.list \
	  --known $(DD_TREE_DIR)/known_failures.list --out $(BUILD_DIR)/dd-tree/unit \
	  --jobs $(JOBS) --json $(BUILD_DIR)/test/unit_dd_tree.json --timeout $(TEST_TIMEOUT) \
	  --top rsy_dd_tree_tb --run '$(SIM_RUN)' \
	  --random-init '$(subst rsy_top,rsy_dd_tree,$(SIM_RANDOM_INIT))' \
	  --files-large "-f $(DD_TREE_DIR)/large.f" \
	  --files-small "-f $(DD_TREE_DIR)/small.f"
