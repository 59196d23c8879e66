FLOW_HOME ?= /opt/orfs/flow
BUILD ?= small
LAYOUT_CORES ?= 4
LAYOUT_TIMEOUT ?= 3600
LAYOUT_SYNTH ?= 1

# BLOCK=dd takes the dedispersion engine, in its own work folder
LAYOUT_TOP = $(if $(filter dd,$(BLOCK)),rsy_dd_top,rsy_top)
LAYOUT_WORK = $(BUILD_DIR)/pnr/$(if $(filter dd,$(BLOCK)),dd-)$(BUILD)
LAYOUT_RESULTS = $(LAYOUT_WORK)/results/asap7/$(LAYOUT_TOP)/base
LAYOUT_REPORTS = $(LAYOUT_WORK)/reports/asap7/$(LAYOUT_TOP)/base
LAYOUT_SYNTH_TARGET = $(if $(filter large,$(BUILD)),synth,synth-small)
LAYOUT_FINAL = v sdc def spef gds odb

.PHONY: pnr pnr-report

# every stage is redone, so the work folder starts empty
pnr: tool-check
	@command -v $(PNR_TOOL) >/dev/null || { echo "missing tool: $(PNR_TOOL)" >&2; exit 1; }
	@test -f $(FLOW_HOME)/Makefile || { echo "missing flow: $(FLOW_HOME)" >&2; exit 1; }
	@case "$(BUILD)" in large|small) ;; *) echo "BUILD must be large or small" >&2; exit 1;; esac
	@case "$(BLOCK)" in dd|"") ;; *) echo "BLOCK must be dd or empty" >&2; exit 1;; esac
	if [ "$(LAYOUT_SYNTH)" = 1 ]; then $(MAKE) --no-print-directory $(LAYOUT_SYNTH_TARGET) BLOCK=$(BLOCK); fi
	rm -rf $(LAYOUT_WORK)
	mkdir -p $(LAYOUT_WORK)
	@echo "pnr $(LAYOUT_TOP) $(BUILD): flow log in $(LAYOUT_WORK)/flow.log"
	status=0; \
	timeout $(LAYOUT_TIMEOUT) $(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	  WORK_HOME=$(CURDIR)/$(LAYOUT_WORK) BUILD=$(BUILD) BLOCK=$(BLOCK) NUM_CORES=$(LAYOUT_CORES) \
	  >$(LAYOUT_WORK)/flow.log 2>&1 || status=$$?; \
	if [ $$status -eq 124 ]; then echo "pnr $(BUILD): no layout within $(LAYOUT_TIMEOUT) s" >&2; fi; \
	if [ $$status -ne 0 ]; then tail -20 $(LAYOUT_WORK)/flow.log >&2; exit 1; fi
	for kind in $(LAYOUT_FINAL); do cp $(LAYOUT_RESULTS)/6_final.$$kind $(LAYOUT_WORK)/$(LAYOUT_TOP).$$kind; done
	LAYOUT_DB=$(LAYOUT_WORK)/$(LAYOUT_TOP).odb LAYOUT_WIRING_REPORT=$(LAYOUT_REPORTS)/6_wiring.rpt \
	  $(PNR_WIRING) >$(LAYOUT_WORK)/wiring.log 2>&1 || { tail -5 $(LAYOUT_WORK)/wiring.log >&2; exit 1; }
	$(MAKE) --no-print-directory pnr-report BUILD=$(BUILD) BLOCK=$(BLOCK)

pnr-report:
	$(PYTHON) syn/pnr/report.py $(LAYOUT_WORK) $(BUILD) $(LAYOUT_TOP)
