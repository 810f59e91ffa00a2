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

# $(call GATE_NETLIST_NOTE,NETLIST,NAME[,WRITER])
GATE_NETLIST_NOTE = @if [ -f $(1) ]; then echo "$(2): netlist $(1), sha256 $$(sha256sum $(1) | cut -c1-16)"; \
  else echo "$(2): no netlist $(1) (make $(or $(3),synth-top-$(GATE_ENTRIES)) writes it)"; fi

.PHONY: gate-sim gate-reset gate-reset-probe equiv equiv-synth

# ONE TOP-LEVEL TEST
# The bound checkers look into the RTL's hierarchy, so the netlist runs without them. The
# testbench keeps its scoreboard, monitors, interface assertions and reference model.
GATE_TEST ?= commit_traffic
GATE_TB_FILES := dv/tb/tb.f

# $(call gate_sim,NAME,NETLIST,LIST,TEST,OUT,TB_FILES,TB_REF,TB_TOP,PARAMETERS,CHECK,WRITER)
define gate_sim
	$(call GATE_NETLIST_NOTE,$(2),$(1),$(11))
	@$(RUN_TEST) run --list $(3) --name $(4) --out $(5) --build $(BUILD) \
	  --timeout $(GATE_TIMEOUT) --refused $(SIM_REFUSED) \
	  --require $(2) $(GATE_CELL_FILES) $(MODEL_LIST) $(6) $(7) \
	  --command '$(call GATE_SIM_RUN,+define+CAL_TB_NETLIST $(addprefix -G ,$(9)) $(2) $(addprefix -f ,$(6)) $(7),$(8),{seed},{status})' \
	  --check '$(10)'
	@$(RUN_TEST) summary $(5)/$(4).result
endef

gate-sim:
	$(call gate_sim,gate-sim,$(GATE_NETLIST),$(TB_LIST),$(GATE_TEST),$(GATE_OUT)/sim,$(GATE_TB_FILES),$(TB_REF),$(TB_TOP),ILM_ENTRIES=$(GATE_ENTRIES),$(OUTPUT_CHECK))

# RESET FROM X
# Each run of the list must pass. The probe then cuts one control output from its driver in a
# copy of the netlist, and the check must report it.
GATE_RESET_LIST := dv/gate/tests.txt
GATE_RESET_TB := dv/gate/cal_reset_tb.sv
GATE_RESET_CHECK := dv/gate/cal_reset_check.svh
GATE_RESET_TOP := cal_reset_tb
GATE_RESET_TESTS = $(call suite_names,$(GATE_RESET_LIST))
GATE_PROBE_PORT ?= irq
GATE_PROBE_TEST ?= reset_from_x
GATE_PROBE_NETLIST := $(GATE_OUT)/probe/netlist.v

# $(call gate_reset_run,NAME,OUT,NETLIST[,LIST,TB,TB_TOP]), by default the engine's testbench
define gate_reset_run
	@$(RUN_TEST) run --list $(or $(4),$(GATE_RESET_LIST)) --name $(1) --out $(2) --build $(BUILD) \
	  --timeout $(GATE_TIMEOUT) --refused $(SIM_REFUSED) \
	  --require $(3) $(GATE_CELL_FILES) $(MODEL_LIST) $(or $(5),$(GATE_RESET_TB)) $(GATE_RESET_CHECK) \
	  --command '$(call GATE_SIM_RUN,+incdir+$(dir $(GATE_RESET_CHECK)) $(3) $(or $(5),$(GATE_RESET_TB)),$(or $(6),$(GATE_RESET_TOP)),{seed},{status})'
endef

# $(call gate_reset,NAME,NETLIST,OUT,TESTS,PROBE_TARGET,WRITER)
define gate_reset
	@$(MAKE) --no-print-directory $(4:%=$(3)/%.result)
	$(call GATE_NETLIST_NOTE,$(2),$(1),$(6))
	@$(RUN_TEST) summary $(4:%=$(3)/%.result)
	@$(MAKE) --no-print-directory $(5)
endef

# $(call gate_probe,NAME,NETLIST,TOP,PROBE_NETLIST,OUT,PORT,TEST[,LIST,TB,TB_TOP])
define gate_probe
	@test -f $(2) || { echo "$(1): no netlist $(2)"; exit 1; }
	@mkdir -p $(dir $(4))
	@$(PYTHON) dv/gate/plant_x.py $(2) $(4) --top $(3) --port $(6)
	$(call gate_reset_run,$(7),$(5),$(4),$(8),$(9),$(10))
	@result=$(5)/$(7).result; log=$(5)/$(7).log; \
	if [ "$$(cut -f3 $$result)" = FAIL ] && grep -q "control output $(6) is" $$log; then \
	  echo "$(1): $(6) left unknown is reported"; \
	else \
	  echo "$(1): $(6) left unknown was not reported ($$(cut -f3,5 $$result))"; exit 1; \
	fi
endef

$(GATE_OUT)/reset/%.result: FORCE
	$(call gate_reset_run,$*,$(GATE_OUT)/reset,$(GATE_NETLIST))

gate-reset:
	$(call gate_reset,gate-reset,$(GATE_NETLIST),$(GATE_OUT)/reset,$(GATE_RESET_TESTS),gate-reset-probe)

gate-reset-probe:
	$(call gate_probe,gate-reset-probe,$(GATE_NETLIST),$(TOP),$(GATE_PROBE_NETLIST),$(GATE_OUT)/probe,$(GATE_PROBE_PORT),$(GATE_PROBE_TEST))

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

# $(call equiv_run,NETLIST,FOLDER,IGNORED_CELLS[,TOP,LIST,PARAMETERS,HINTS]), by default the engine
define equiv_run
	@tools/equiv --top $(or $(4),$(TOP)) --netlist $(1) --hints $(or $(7),$(EQUIV_HINTS)) --out $(EQUIV_OUT)/$(2) \
	  --list $(or $(5),$(RTL_LIST)) $(addprefix --param ,$(or $(6),ILM_ENTRIES=$(EQUIV_ENTRIES))) --budget $(EQUIV_BUDGET) \
	  --threads $(EQUIV_THREADS) $(addprefix --lib ,$(SYNTH_LIBS)) $(addprefix --box ,$(SYNTH_MACROS)) \
	  $(addprefix --ignore ,$(3))
endef

equiv:
	$(call equiv_run,$(EQUIV_NETLIST),routed_$(EQUIV_ENTRIES),$(EQUIV_IGNORED_CELLS))

equiv-synth:
	$(call equiv_run,$(SYNTH_OUT)/top_$(EQUIV_ENTRIES)/netlist.v,synth_$(EQUIV_ENTRIES))

# RESOLVER
# The same checks on the resolver at its layout size, which is also its testbench's default. A
# synthesized netlist older than its sources is made again first, and a routed one fails.
GATE_NHR_NETLIST ?= $(SYNTH_OUT)/nhr_small/netlist.v
GATE_NHR_OUT := $(BUILD)/gate-nhr
GATE_NHR_TEST ?= random_1
GATE_NHR_TB_FILES := dv/nhr/tb/tb.f
GATE_NHR_RESET_LIST := dv/nhr/gate/tests.txt
GATE_NHR_RESET_TB := dv/nhr/gate/cal_nhr_reset_tb.sv
GATE_NHR_RESET_TOP := cal_nhr_reset_tb
GATE_NHR_RESET_TESTS = $(call suite_names,$(GATE_NHR_RESET_LIST))
GATE_NHR_PROBE_PORT ?= irq
GATE_NHR_PROBE_TEST ?= reset_from_x
GATE_NHR_PROBE_NETLIST := $(GATE_NHR_OUT)/probe/netlist.v
EQUIV_NHR_NETLIST ?= $(PNR_NHR_OUT)/results/asap7/cal_nhr_top/base/6_final.v
EQUIV_NHR_HINTS ?= $(SYNTH_OUT)/nhr_small/stages

.PHONY: gate-sim-nhr gate-reset-nhr gate-reset-nhr-probe equiv-nhr equiv-synth-nhr

gate-sim-nhr: $(SYNTH_NHR_SMALL_NETLIST)
	$(call gate_sim,gate-sim-nhr,$(GATE_NHR_NETLIST),$(NHR_TB_LIST),$(GATE_NHR_TEST),$(GATE_NHR_OUT)/sim,$(GATE_NHR_TB_FILES),$(NHR_REF),$(NHR_TB_TOP),,$(NHR_OUTPUT_CHECK),synth-nhr-top-small)

$(GATE_NHR_OUT)/reset/%.result: FORCE
	$(call gate_reset_run,$*,$(GATE_NHR_OUT)/reset,$(GATE_NHR_NETLIST),$(GATE_NHR_RESET_LIST),$(GATE_NHR_RESET_TB),$(GATE_NHR_RESET_TOP))

gate-reset-nhr: $(SYNTH_NHR_SMALL_NETLIST)
	$(call gate_reset,gate-reset-nhr,$(GATE_NHR_NETLIST),$(GATE_NHR_OUT)/reset,$(GATE_NHR_RESET_TESTS),gate-reset-nhr-probe,synth-nhr-top-small)

gate-reset-nhr-probe:
	$(call gate_probe,gate-reset-nhr-probe,$(GATE_NHR_NETLIST),$(NHR_TOP),$(GATE_NHR_PROBE_NETLIST),$(GATE_NHR_OUT)/probe,$(GATE_NHR_PROBE_PORT),$(GATE_NHR_PROBE_TEST),$(GATE_NHR_RESET_LIST),$(GATE_NHR_RESET_TB),$(GATE_NHR_RESET_TOP))

equiv-nhr:
	@test -f $(EQUIV_NHR_NETLIST) || { echo "equiv-nhr: no routed netlist $(EQUIV_NHR_NETLIST) (make pnr-nhr writes it)"; exit 1; }
	@newer="$$(find $(SYNTH_NHR_SOURCES) -newer $(EQUIV_NHR_NETLIST) 2>/dev/null)"; \
	test -z "$$newer" || { echo "equiv-nhr: the routed netlist is older than $$(echo "$$newer" | wc -l) sources," \
	  "first $$(echo "$$newer" | head -n 1) (make pnr-nhr lays it out again)"; exit 1; }
	$(call equiv_run,$(EQUIV_NHR_NETLIST),nhr_routed,$(EQUIV_IGNORED_CELLS),$(NHR_TOP),$(NHR_RTL_LIST),$(SYNTH_NHR_PARAMS_small),$(EQUIV_NHR_HINTS))

equiv-synth-nhr: $(SYNTH_NHR_SMALL_NETLIST)
	$(call equiv_run,$(GATE_NHR_NETLIST),nhr_synth,,$(NHR_TOP),$(NHR_RTL_LIST),$(SYNTH_NHR_PARAMS_small),$(EQUIV_NHR_HINTS))
