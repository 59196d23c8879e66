# netlist checks of one build, included by the Makefile

# BLOCK=dd checks the dedispersion engine, in folders of its own
GATE_DD = $(filter dd,$(BLOCK))
GATE_TOP = $(if $(GATE_DD),rsy_dd_top,rsy_top)
GATE_SYNTH_DIR = $(BUILD_DIR)/$(if $(GATE_DD),synth-dd,synth)$(if $(filter small,$(BUILD)),-small)
NETLIST ?= $(GATE_SYNTH_DIR)/$(GATE_TOP).v
EQ_STAGES ?= $(GATE_SYNTH_DIR)/stages
EQ_THREADS ?= 2
EQ_BUDGET ?= 3600
GATE_TESTS ?= $(if $(GATE_DD),shapes random,all_sums random_spectra)
GATE_SEED ?= 1
GATE_OUT = $(BUILD_DIR)/gate/$(if $(GATE_DD),dd-)$(BUILD)
EQ_OUT = $(BUILD_DIR)/equiv/$(if $(GATE_DD),dd-)$(BUILD)

GATE_CELL_DIR = $(PLATFORM_DIR)/verilog/stdcell
GATE_CELL_GROUPS := AO INVBUF OA SEQ SIMPLE
GATE_CELLS = $(foreach group,$(GATE_CELL_GROUPS),$(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_$(group)_$(ASAP7_VT)_*.v)) \
  $(wildcard $(GATE_CELL_DIR)/empty.v)
GATE_FILES = -f dv/gate/$(BUILD).f $(GATE_CELLS) $(NETLIST)

# the testbench without its bound checkers and the tests that read nets inside the block
GATE_TB = $(if $(GATE_DD),rsy_dd_tb,rsy_tb)
GATE_TB_FILES = $(if $(GATE_DD),-f dv/gate/dd_tb.f,$(REGS_SV) -f dv/gate/tb.f)
GATE_RESET_TB = $(if $(GATE_DD),rsy_dd_reset_tb,rsy_reset_tb)

.PHONY: gate-inputs equiv gate-test gate-reset

gate-inputs: tool-check
	@case "$(BUILD)" in large | small) ;; *) echo "BUILD must be large or small" >&2; exit 1 ;; esac
	@case "$(BLOCK)" in dd | "") ;; *) echo "BLOCK must be dd or empty" >&2; exit 1 ;; esac
	@test -f "$(NETLIST)" || { echo "missing netlist $(NETLIST): run make synth or synth-small, or set NETLIST" >&2; exit 1; }
	@test $(words $(GATE_CELLS)) -eq 6 || { echo "cell models missing from $(GATE_CELL_DIR)" >&2; exit 1; }
	@for model in $$(cat $(MACRO_LIST)); do test -f $$model || { echo "missing macro model $$model" >&2; exit 1; }; done

equiv: gate-inputs
	$(if $(GATE_DD),$(EQCHECK_DD),$(EQCHECK)) $(EQ_OUT) \
	  $(if $(GATE_DD),rtl/rsy_dd_$(BUILD).f,$(call DESIGN_LIST,$(BUILD))) $(NETLIST) $(EQ_STAGES) \
	  $(EQ_THREADS) $(EQ_BUDGET) $(SYNTH_LIBS)

gate-test: gate-inputs regs-sv
	@mkdir -p $(GATE_OUT); failed=0; \
	for test in $(GATE_TESTS); do \
	  log=$(GATE_OUT)/$$test.log; status=0; \
	  timeout $(TEST_TIMEOUT) $(call GATE_SIM,$(GATE_TB),$(GATE_SEED)) $(GATE_FILES) $(GATE_TB_FILES) \
	    +TEST=$$test +SEED=$(GATE_SEED) +OUTDIR=$(GATE_OUT)/out >$$log 2>&1 || status=$$?; \
	  if [ $$status -eq 0 ] && grep -q "^TEST $$test PASS" $$log; then \
	    grep -E "^$$test: " $$log || true; echo "gate-test: $$test on $(NETLIST) PASS"; \
	  else \
	    tail -20 $$log >&2; echo "gate-test: $$test on $(NETLIST) FAIL (exit $$status), see $$log" >&2; failed=1; \
	  fi; \
	done; \
	exit $$failed

gate-reset: gate-inputs
	@mkdir -p $(GATE_OUT); log=$(GATE_OUT)/reset.log; status=0; \
	timeout $(TEST_TIMEOUT) $(call GATE_SIM,$(GATE_RESET_TB),1) $(GATE_FILES) dv/gate/$(GATE_RESET_TB).sv >$$log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ] || ! grep -q '^TEST reset_from_x PASS' $$log; then \
	  tail -20 $$log >&2; echo "gate-reset: $(NETLIST) FAIL (exit $$status), see $$log" >&2; exit 1; \
	fi; \
	echo "gate-reset: $(NETLIST) $$(grep -o 'PASS.*' $$log)"
