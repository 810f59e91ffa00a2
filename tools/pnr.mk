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

# $(call pnr_flow,WORK_HOME,NETLIST[,CONFIG]) runs the stock flow of a config,
# by default the engine's
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(or $(3),$(PNR_CONFIG))) \
  WORK_HOME=$(abspath $(1)) \
  SYNTH_NETLIST_FILES=$(abspath $(2)) \
  OPENROAD_EXE=$(shell command -v $(ROUTER)) \
  YOSYS_EXE=$(shell command -v $(FLOW_YOSYS)) \
  NUM_CORES=$(PNR_CORES) \
  PRE_CTS_TCL=$(abspath tools/pnr_clocks.tcl)

# Both blocks repair timing once more after detailed routing, before the
# config's own step there counts the nets
PNR_REPAIR_VARIABLES := POST_DETAIL_ROUTE_TCL=$(abspath tools/pnr_routed_repair.tcl) \
  ROUTED_REPAIR_NEXT_TCL=$(abspath syn/pnr_unrouted.tcl)

# $(call pnr_layout,NAME,WORK_HOME,NETLIST,CONFIG,VARIABLES)
# Every run starts from the netlist, so no stage of an earlier run is reused
define pnr_layout
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "$(1): no flow in FLOW_HOME='$(FLOW_HOME)'"; exit 1; }
	@command -v $(ROUTER) >/dev/null || { echo "$(1): $(ROUTER) is not on PATH"; exit 1; }
	@test -f $(3) || { echo "$(1): no netlist $(3)"; exit 1; }
	@rm -rf $(2)
	@mkdir -p $(2)
	@echo "$(1): $(ROUTER) on $(3) with $(PNR_CORES) threads, log in $(2)/flow.log"
	@$(call pnr_flow,$(2),$(3),$(4)) $(5) finish >$(2)/flow.log 2>&1 \
	  || { tail -n 40 $(2)/flow.log; echo "$(1): flow failed (see $(2)/flow.log)"; exit 1; }
endef

# $(call pnr_checked,NAME,LAYOUT_TARGET,WORK_HOME,DESIGN)
# The summary runs also after a failed flow, to give the figures it reached
define pnr_checked
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory $(2); status=$$?; \
	echo "$(1): layout took $$(( $$(date +%s) - start )) s"; \
	$(PNR_REPORT) --design $(4) --require-met $(3) || status=1; \
	exit $$status
endef

.PHONY: pnr pnr-layout pnr-report pnr-units

pnr: synth-top-$(PNR_SIZE)
	$(call pnr_checked,pnr,pnr-layout,$(PNR_OUT),cal_top)

pnr-layout:
	$(call pnr_layout,pnr,$(PNR_OUT),$(PNR_NETLIST),$(PNR_CONFIG),$(PNR_REPAIR_VARIABLES))

# Summary of the last run, without running it again
pnr-report:
	@$(PNR_REPORT) $(PNR_OUT)

# RESOLVER
# The whole resolver at its layout size, from its own config and SDC
PNR_NHR_CONFIG := syn/nhr_config.mk
PNR_NHR_OUT := $(BUILD)/pnr-nhr
PNR_NHR_NETLIST := $(SYNTH_OUT)/nhr_small/netlist.v

.PHONY: pnr-nhr pnr-nhr-layout pnr-nhr-report

pnr-nhr: synth-nhr-top-small
	$(call pnr_checked,pnr-nhr,pnr-nhr-layout,$(PNR_NHR_OUT),cal_nhr_top)

pnr-nhr-layout:
	$(call pnr_layout,pnr-nhr,$(PNR_NHR_OUT),$(PNR_NHR_NETLIST),$(PNR_NHR_CONFIG),$(PNR_REPAIR_VARIABLES))

pnr-nhr-report:
	@$(PNR_REPORT) --design cal_nhr_top $(PNR_NHR_OUT)

# UNIT BY UNIT
# The same config and SDC on each unit's own netlist at 4,096 entries, for
# when the whole block does not close. Each unit has a folder of its own.
PNR_UNITS := ingress lookup update editor exception regs
PNR_UNIT_TOPS := cal_ingress cal_dbuf cal_lookup_sched cal_ilm_replica cal_update_engine \
  cal_editor cal_exception cal_regs
PNR_UNIT_OUT := $(BUILD)/pnr-units
PNR_UNIT_RUNS := $(addprefix pnr-unit-,$(PNR_UNIT_TOPS))
.PHONY: pnr-units-synth $(PNR_UNIT_RUNS)

pnr_unit_netlist = $(firstword $(wildcard $(SYNTH_OUT)/$(1)_$(PNR_SIZE)/netlist.v) $(SYNTH_OUT)/$(1)/netlist.v)

pnr-units-synth:
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory synth-unit UNIT=$$unit SYNTH_UNIT_SIZE=$(PNR_SIZE) || exit 1; \
	done

pnr-units: pnr-units-synth
	@status=0; \
	for top in $(PNR_UNIT_TOPS); do \
	  $(MAKE) --no-print-directory pnr-unit-$$top || status=1; \
	done; \
	exit $$status

$(PNR_UNIT_RUNS): pnr-unit-%:
	@test -f $(call pnr_unit_netlist,$*) || { echo "pnr: no netlist for $*"; exit 1; }
	@rm -rf $(PNR_UNIT_OUT)/$*
	@mkdir -p $(PNR_UNIT_OUT)/$*
	@echo "pnr: $(ROUTER) on $*, log in $(PNR_UNIT_OUT)/$*/flow.log"
	@$(call pnr_flow,$(PNR_UNIT_OUT)/$*,$(call pnr_unit_netlist,$*)) DESIGN_NAME=$* DESIGN_NICKNAME=$* \
	  finish >$(PNR_UNIT_OUT)/$*/flow.log 2>&1 \
	  || { tail -n 5 $(PNR_UNIT_OUT)/$*/flow.log; echo "pnr: flow failed on $*"; }
	@$(PNR_REPORT) --design $* --require-met $(PNR_UNIT_OUT)/$*
