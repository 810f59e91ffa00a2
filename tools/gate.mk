# GATE-LEVEL CHECKS
# Outside the per-landing CI, after synthesis and layout. Each target fails when its netlist, the
# cell models or a tool is missing.

GATE_ENTRIES ?= 4096
GATE_NETLIST ?= $(SYNTH_OUT)/top_$(GATE_ENTRIES)/netlist.v
GATE_OUT := $(BUILD)/gate
GATE_TIMEOUT ?= 1800

# Functional models of the standard cells, with empty modules for the physical-only cells
GATE_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS := asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v \
  asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v
GATE_CELL_FILES = $(addprefix $(GATE_CELL_DIR)/,$(GATE_CELLS))

# $(call GATE_SIM_RUN,SOURCES,TOP,SEED,STATUS_FILE)
# Every register and RAM starts unknown, in four states, and timing is left out.
GATE_SIM_RUN = $(SIM_IN_BUILD) $(SIM) sim -nospecify $(GATE_CELL_FILES) -f $(MODEL_LIST) $(1) --top $(2) \
  --seed $(3) --stop-after-errors 100 --status $(4) --status-ended

GATE_NETLIST_NOTE = @if [ -f $(1) ]; then echo "$(2): netlist $(1), sha256 $$(sha256sum $(1) | cut -c1-16)"; \
  else echo "$(2): no netlist $(1) (make synth-top-$(GATE_ENTRIES) writes it)"; fi

.PHONY: gate-sim gate-reset gate-reset-probe equiv equiv-synth

# ONE TOP-LEVEL TEST
# The bound checkers look into the RTL's hierarchy, so the netlist runs without them. The
# testbench keeps its scoreboard, monitors, interface assertions and reference model.
GATE_TEST ?= commit_traffic
GATE_TB_FILES := dv/tb/tb.f

gate-sim:
	$(call GATE_NETLIST_NOTE,$(GATE_NETLIST),gate-sim)
	@$(RUN_TEST) run --list $(TB_LIST) --name $(GATE_TEST) --out $(GATE_OUT)/sim --build $(BUILD) \
	  --timeout $(GATE_TIMEOUT) --refused $(SIM_REFUSED) \
	  --require $(GATE_NETLIST) $(GATE_CELL_FILES) $(MODEL_LIST) $(GATE_TB_FILES) $(TB_REF) \
	  --command '$(call GATE_SIM_RUN,+define+CAL_TB_NETLIST -G ILM_ENTRIES=$(GATE_ENTRIES) $(GATE_NETLIST) $(addprefix -f ,$(GATE_TB_FILES)) $(TB_REF),$(TB_TOP),{seed},{status})' \
	  --check '$(OUTPUT_CHECK)'
	@$(RUN_TEST) summary $(GATE_OUT)/sim/$(GATE_TEST).result

# RESET FROM X
# Each run of the list must pass. The probe then cuts one control output from its driver in a
# copy of the netlist, and the check must report it.
GATE_RESET_LIST := dv/gate/tests.txt
GATE_RESET_TB := dv/gate/cal_reset_tb.sv
GATE_RESET_TOP := cal_reset_tb
GATE_RESET_TESTS = $(call suite_names,$(GATE_RESET_LIST))
GATE_PROBE_PORT ?= irq
GATE_PROBE_TEST ?= reset_from_x
GATE_PROBE_NETLIST := $(GATE_OUT)/probe/netlist.v

# $(call gate_reset_run,NAME,OUT,NETLIST)
define gate_reset_run
	@$(RUN_TEST) run --list $(GATE_RESET_LIST) --name $(1) --out $(2) --build $(BUILD) \
	  --timeout $(GATE_TIMEOUT) --refused $(SIM_REFUSED) \
	  --require $(3) $(GATE_CELL_FILES) $(MODEL_LIST) $(GATE_RESET_TB) \
	  --command '$(call GATE_SIM_RUN,$(3) $(GATE_RESET_TB),$(GATE_RESET_TOP),{seed},{status})'
endef

$(GATE_OUT)/reset/%.result: FORCE
	$(call gate_reset_run,$*,$(GATE_OUT)/reset,$(GATE_NETLIST))

gate-reset:
	@$(MAKE) --no-print-directory $(GATE_RESET_TESTS:%=$(GATE_OUT)/reset/%.result)
	$(call GATE_NETLIST_NOTE,$(GATE_NETLIST),gate-reset)
	@$(RUN_TEST) summary $(GATE_RESET_TESTS:%=$(GATE_OUT)/reset/%.result)
	@$(MAKE) --no-print-directory gate-reset-probe

gate-reset-probe:
	@test -f $(GATE_NETLIST) || { echo "gate-reset-probe: no netlist $(GATE_NETLIST)"; exit 1; }
	@mkdir -p $(dir $(GATE_PROBE_NETLIST))
	@$(PYTHON) dv/gate/plant_x.py $(GATE_NETLIST) $(GATE_PROBE_NETLIST) --top $(TOP) --port $(GATE_PROBE_PORT)
	$(call gate_reset_run,$(GATE_PROBE_TEST),$(GATE_OUT)/probe,$(GATE_PROBE_NETLIST))
	@result=$(GATE_OUT)/probe/$(GATE_PROBE_TEST).result; log=$(GATE_OUT)/probe/$(GATE_PROBE_TEST).log; \
	if [ "$$(cut -f3 $$result)" = FAIL ] && grep -q "control output $(GATE_PROBE_PORT) is" $$log; then \
	  echo "gate-reset-probe: $(GATE_PROBE_PORT) left unknown is reported"; \
	else \
	  echo "gate-reset-probe: $(GATE_PROBE_PORT) left unknown was not reported ($$(cut -f3,5 $$result))"; exit 1; \
	fi

# EQUIVALENCE
# The routed netlist against the RTL at the same size, macros compared at their pins. The
# synthesized netlist has a target of its own and never stands in for the routed one.
EQUIV_ENTRIES ?= 4096
EQUIV_NETLIST ?= $(BUILD)/pnr/results/asap7/cal_top/base/6_final.v
EQUIV_HINTS ?= $(SYNTH_OUT)/top_$(EQUIV_ENTRIES)/stages
EQUIV_OUT := $(BUILD)/equiv
EQUIV_BUDGET ?= 1800
EQUIV_THREADS ?= 4

# Cells of layout alone, which have no function
EQUIV_IGNORED_CELLS ?= TAPCELL_ASAP7_75t_R

# $(call equiv_run,NETLIST,FOLDER,IGNORED_CELLS)
define equiv_run
	@tools/equiv --top $(TOP) --netlist $(1) --hints $(EQUIV_HINTS) --out $(EQUIV_OUT)/$(2) \
	  --list $(RTL_LIST) --param ILM_ENTRIES=$(EQUIV_ENTRIES) --budget $(EQUIV_BUDGET) \
	  --threads $(EQUIV_THREADS) $(addprefix --lib ,$(SYNTH_LIBS)) $(addprefix --box ,$(SYNTH_MACROS)) \
	  $(addprefix --ignore ,$(3))
endef

equiv:
	$(call equiv_run,$(EQUIV_NETLIST),routed_$(EQUIV_ENTRIES),$(EQUIV_IGNORED_CELLS))

equiv-synth:
	$(call equiv_run,$(SYNTH_OUT)/top_$(EQUIV_ENTRIES)/netlist.v,synth_$(EQUIV_ENTRIES))
