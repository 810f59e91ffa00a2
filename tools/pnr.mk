# LAYOUT
# Placement and routing of the whole block at 4,096 ILM entries, under the
# stock flow with laypnr as its OpenROAD. Outside the per-landing CI.
ROUTER ?= laypnr
FLOW_YOSYS ?= yosys
PNR_SIZE := 4096
PNR_CONFIG := syn/config.mk
PNR_OUT := $(BUILD)/pnr
PNR_NETLIST := $(SYNTH_OUT)/top_$(PNR_SIZE)/netlist.v
PNR_REPORT := $(PYTHON) syn/pnr_report.py

# Half the machine, because it is shared
PNR_CORES ?= $(shell n=$$(nproc 2>/dev/null || echo 2); echo $$(( n > 1 ? n / 2 : 1 )))

PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
  WORK_HOME=$(abspath $(PNR_OUT)) \
  SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) \
  OPENROAD_EXE=$(shell command -v $(ROUTER)) \
  YOSYS_EXE=$(shell command -v $(FLOW_YOSYS)) \
  NUM_CORES=$(PNR_CORES) \
  PRE_CTS_TCL=$(abspath tools/pnr_clocks.tcl)

.PHONY: pnr pnr-layout pnr-report

pnr: synth-top-$(PNR_SIZE)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory pnr-layout; status=$$?; \
	echo "pnr: layout took $$(( $$(date +%s) - start )) s"; \
	test $$status -eq 0 || exit $$status
	@$(PNR_REPORT) --require-met $(PNR_OUT)

# Every run starts from the netlist, so no stage of an earlier run is reused
pnr-layout:
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "pnr: no flow in FLOW_HOME='$(FLOW_HOME)'"; exit 1; }
	@command -v $(ROUTER) >/dev/null || { echo "pnr: $(ROUTER) is not on PATH"; exit 1; }
	@test -f $(PNR_NETLIST) || { echo "pnr: no netlist $(PNR_NETLIST)"; exit 1; }
	@rm -rf $(PNR_OUT)
	@mkdir -p $(PNR_OUT)
	@echo "pnr: $(ROUTER) on $(PNR_NETLIST) with $(PNR_CORES) threads, log in $(PNR_OUT)/flow.log"
	@$(PNR_FLOW) finish >$(PNR_OUT)/flow.log 2>&1 \
	  || { tail -n 40 $(PNR_OUT)/flow.log; echo "pnr: flow failed (see $(PNR_OUT)/flow.log)"; exit 1; }

# Summary of the last run, without running it again
pnr-report:
	@$(PNR_REPORT) $(PNR_OUT)
