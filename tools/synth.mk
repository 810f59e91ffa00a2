BUILD ?= build
PYTHON ?= python3
SYNTH ?= gatesyn

SYNTH_OUT := $(BUILD)/synth
SYNTH_SDC ?= syn/cal_top.sdc
SYNTH_RTL_LIST ?= rtl/cal_rtl.f
SYNTH_TOP ?= cal_top
SYNTH_SIZES ?= 65536 4096
SYNTH_UNIT_SIZE ?= 65536
SYNTH_THREADS ?= $(shell nproc 2>/dev/null || echo 1)

# Modules kept as empty instances, for an early run of the top while a unit
# is still missing; its ports are then timed by guesses
SYNTH_BLACKBOX ?=

# Slow corner of the platform, as its config.mk lists it for WC
SYNTH_VT ?= RVT
SYNTH_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_STD_LIBS := \
  asap7sc7p5t_AO_$(SYNTH_VT)_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_$(SYNTH_VT)_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_$(SYNTH_VT)_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_$(SYNTH_VT)_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_$(SYNTH_VT)_SS_nldm_211120.lib.gz
SYNTH_MACROS ?= fakeram7_2048x39 fakeram7_256x34
SYNTH_LIBS = $(addprefix $(SYNTH_LIB_DIR)/,$(SYNTH_STD_LIBS) $(addsuffix .lib,$(SYNTH_MACROS)))

# The platform bars these cells in layout, so the netlist must not use them
SYNTH_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Top modules of each unit; common has none of its own
SYNTH_TOPS_ingress := cal_ingress
SYNTH_TOPS_lookup := cal_dbuf cal_lookup_sched cal_ilm_replica
SYNTH_TOPS_update := cal_update_engine
SYNTH_TOPS_editor := cal_editor
SYNTH_TOPS_exception := cal_exception
SYNTH_TOPS_regs := cal_regs
SYNTH_UNIT_TOPS = $(or $(MODULE),$(SYNTH_TOPS_$(UNIT)))

SYNTH_SUMMARY := $(PYTHON) tools/synth_summary.py

# $(call synth_run,TOP,CONFIG,LIST,PARAMETER)
define synth_run
	@test -d "$(SYNTH_LIB_DIR)" || { echo "synth: no Liberty folder $(SYNTH_LIB_DIR) (is FLOW_HOME set?)"; exit 1; }
	@mkdir -p $(SYNTH_OUT)/$(2)
	@rm -rf $(SYNTH_OUT)/$(2)/*.rpt $(SYNTH_OUT)/$(2)/removed.txt $(SYNTH_OUT)/$(2)/netlist.v $(SYNTH_OUT)/$(2)/synth.log \
	  $(SYNTH_OUT)/$(2)/stages
	@echo "synth: $(1) $(4) in $(SYNTH_OUT)/$(2)"
	@$(SYNTH) tools/synth.tcl top=$(1) out=$(SYNTH_OUT)/$(2) sdc=$(SYNTH_SDC) \
	  threads=$(SYNTH_THREADS) $(addprefix lib=,$(SYNTH_LIBS)) \
	  $(foreach pattern,$(SYNTH_DONT_USE),'dont_use=$(pattern)') \
	  list=$(3) $(addprefix param=,$(4)) $(addprefix blackbox=,$(SYNTH_BLACKBOX)) >$(SYNTH_OUT)/$(2)/synth.log 2>&1 \
	  || { tail -n 30 $(SYNTH_OUT)/$(2)/synth.log; echo "synth: $(1) failed (see $(SYNTH_OUT)/$(2)/synth.log)"; exit 1; }
endef

.PHONY: synth synth-unit synth-summary

# WHOLE BLOCK
SYNTH_TOP_RUNS := $(addprefix synth-top-,$(SYNTH_SIZES))
.PHONY: $(SYNTH_TOP_RUNS)

synth: $(SYNTH_TOP_RUNS)
	@$(SYNTH_SUMMARY) --require-met $(foreach size,$(SYNTH_SIZES),$(SYNTH_OUT)/top_$(size))

$(SYNTH_TOP_RUNS): synth-top-%:
	$(call synth_run,$(SYNTH_TOP),top_$*,$(SYNTH_RTL_LIST),ILM_ENTRIES=$*)

# ONE UNIT
# A unit is read with the package, the interfaces and the common blocks, and
# its interface modports become plain ports.
SYNTH_UNIT_LIST := $(SYNTH_OUT)/lists/$(UNIT).f
SYNTH_MODULE_RUNS := $(addprefix synth-module-,$(SYNTH_UNIT_TOPS))
.PHONY: $(SYNTH_MODULE_RUNS) $(SYNTH_UNIT_LIST)

synth-unit: $(SYNTH_MODULE_RUNS)
	@test -n "$(SYNTH_UNIT_TOPS)" || { echo "synth-unit: give UNIT= one of $(sort $(patsubst SYNTH_TOPS_%,%,$(filter SYNTH_TOPS_%,$(.VARIABLES)))), and MODULE= for one module"; exit 2; }

$(SYNTH_UNIT_LIST):
	@test -f rtl/$(UNIT)/$(UNIT).f || { echo "synth-unit: no file list rtl/$(UNIT)/$(UNIT).f"; exit 1; }
	@mkdir -p $(@D)
	@grep -v -e '^[[:space:]]*-f' -e '$(SYNTH_TOP)\.sv' $(SYNTH_RTL_LIST) >$@
	@echo "-f rtl/common/common.f" >>$@
	@echo "-f rtl/$(UNIT)/$(UNIT).f" >>$@

# The ILM size goes only to modules that declare it
synth_sized = $(shell grep -Eqs 'parameter[^;]*ILM_ENTRIES' rtl/$(UNIT)/$(1).sv && echo yes)

synth_config = $(1)$(if $(call synth_sized,$(1)),_$(SYNTH_UNIT_SIZE))

$(SYNTH_MODULE_RUNS): synth-module-%: $(SYNTH_UNIT_LIST)
	$(call synth_run,$*,$(call synth_config,$*),$(SYNTH_UNIT_LIST),$(if $(call synth_sized,$*),ILM_ENTRIES=$(SYNTH_UNIT_SIZE)))
	@$(SYNTH_SUMMARY) --paths 12 $(SYNTH_OUT)/$(call synth_config,$*)

# Summary of every configuration built so far
synth-summary:
	@$(SYNTH_SUMMARY) $(sort $(dir $(wildcard $(SYNTH_OUT)/*/results.rpt)))

# RESOLVER
# The default size and the layout size, with the same libraries and macros as
# the engine. The resolver's SDC names its ports, so it is used for the whole
# resolver only.
SYNTH_NHR_TOP ?= cal_nhr_top
SYNTH_NHR_RTL_LIST ?= rtl/nhr/cal_nhr.f
SYNTH_NHR_SDC ?= syn/cal_nhr_top.sdc
SYNTH_NHR_SIZES ?= full small
SYNTH_NHR_PARAMS_full ?= NH_ENTRIES=16384 BUCKETS=16384 PATHS=4096
SYNTH_NHR_PARAMS_small ?= NH_ENTRIES=4096 BUCKETS=4096 PATHS=2048
SYNTH_NHR_UNIT_SIZE ?= full

SYNTH_NHR_RUNS := $(addprefix synth-nhr-top-,$(SYNTH_NHR_SIZES))
.PHONY: synth-nhr synth-nhr-unit $(SYNTH_NHR_RUNS)

synth: synth-nhr

synth-nhr: $(SYNTH_NHR_RUNS)
	@$(SYNTH_SUMMARY) --require-met --paths 12 $(foreach size,$(SYNTH_NHR_SIZES),$(SYNTH_OUT)/nhr_$(size))

$(SYNTH_NHR_RUNS): SYNTH_SDC = $(SYNTH_NHR_SDC)
$(SYNTH_NHR_RUNS): synth-nhr-top-%:
	@test -n "$(SYNTH_NHR_PARAMS_$*)" || { echo "synth-nhr: no parameters for size $*"; exit 2; }
	$(call synth_run,$(SYNTH_NHR_TOP),nhr_$*,$(SYNTH_NHR_RTL_LIST),$(SYNTH_NHR_PARAMS_$*))

# ONE RESOLVER UNIT
# A unit's ports are its interface modports under their own names, so units
# are timed with the engine's SDC, which budgets every port with the same
# figures.
SYNTH_NHR_TOPS_ingress := cal_nhr_ingress
SYNTH_NHR_TOPS_hash := cal_nhr_hash
SYNTH_NHR_TOPS_lookup := cal_nhr_lookup
SYNTH_NHR_TOPS_prot := cal_nhr_prot
SYNTH_NHR_TOPS_update := cal_nhr_update
SYNTH_NHR_TOPS_output := cal_nhr_output
SYNTH_NHR_TOPS_regs := cal_nhr_regs
SYNTH_NHR_UNIT_TOPS = $(or $(MODULE),$(SYNTH_NHR_TOPS_$(UNIT)))

SYNTH_NHR_UNIT_LIST := $(SYNTH_OUT)/lists/nhr_$(UNIT).f
SYNTH_NHR_MODULE_RUNS := $(addprefix synth-nhr-module-,$(SYNTH_NHR_UNIT_TOPS))
.PHONY: $(SYNTH_NHR_MODULE_RUNS) $(SYNTH_NHR_UNIT_LIST)

synth-nhr-unit: $(SYNTH_NHR_MODULE_RUNS)
	@test -n "$(SYNTH_NHR_UNIT_TOPS)" || { echo "synth-nhr-unit: give UNIT= one of $(sort $(patsubst SYNTH_NHR_TOPS_%,%,$(filter SYNTH_NHR_TOPS_%,$(.VARIABLES)))), and MODULE= for one module"; exit 2; }

$(SYNTH_NHR_UNIT_LIST):
	@test -f rtl/nhr/$(UNIT)/$(UNIT).f || { echo "synth-nhr-unit: no file list rtl/nhr/$(UNIT)/$(UNIT).f"; exit 1; }
	@mkdir -p $(@D)
	@grep -v -e '^[[:space:]]*-f' -e '$(SYNTH_NHR_TOP)\.sv' $(SYNTH_NHR_RTL_LIST) >$@
	@echo "-f rtl/common/common.f" >>$@
	@echo "-f rtl/nhr/$(UNIT)/$(UNIT).f" >>$@

# The table sizes go only to modules that declare them
synth_nhr_sized = $(shell grep -Eqs 'parameter[^;]*NH_ENTRIES' rtl/nhr/$(UNIT)/$(1).sv && echo yes)

synth_nhr_config = $(1)$(if $(call synth_nhr_sized,$(1)),_$(SYNTH_NHR_UNIT_SIZE))

$(SYNTH_NHR_MODULE_RUNS): synth-nhr-module-%: $(SYNTH_NHR_UNIT_LIST)
	$(call synth_run,$*,$(call synth_nhr_config,$*),$(SYNTH_NHR_UNIT_LIST),$(if $(call synth_nhr_sized,$*),$(SYNTH_NHR_PARAMS_$(SYNTH_NHR_UNIT_SIZE))))
	@$(SYNTH_SUMMARY) --paths 12 $(SYNTH_OUT)/$(call synth_nhr_config,$*)

# RESOLVER NETLIST AT THE LAYOUT SIZE
# The netlist checks take it as a file, made again only when a source of the resolver's list or its
# SDC is newer
sources_of = $(foreach list,$(1),$(list) \
  $(shell sed -e '/^[[:space:]]*[-+#/]/d' -e '/^[[:space:]]*$$/d' $(list) 2>/dev/null) \
  $(call sources_of,$(shell sed -n 's/^[[:space:]]*-f[[:space:]]*//p' $(list) 2>/dev/null)))
SYNTH_NHR_SOURCES := $(call sources_of,$(SYNTH_NHR_RTL_LIST)) $(SYNTH_NHR_SDC)
SYNTH_NHR_SMALL_NETLIST := $(SYNTH_OUT)/nhr_small/netlist.v

$(SYNTH_NHR_SMALL_NETLIST): $(SYNTH_NHR_SOURCES)
	@$(MAKE) --no-print-directory synth-nhr-top-small
