include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include dv/formal/formal.mk

BUILD := build
PYTHON ?= python3
CC ?= cc

MAKEFLAGS += --output-sync=target

.DEFAULT_GOAL := check

# DESIGN
TOP := cal_top
RTL_LIST := rtl/cal_rtl.f
UNITS := common ingress lookup update editor exception regs
UNIT_LISTS := $(foreach unit,$(UNITS),rtl/$(unit)/$(unit).f)
MODEL_LIST := dv/models/models.f
MACROS := fakeram7_2048x39 fakeram7_256x34
SIZES := 65536 4096

# RESOLVER
# The next-hop resolver is linted, elaborated and tested beside the engine, at its default size
# and at the size of its tests and layout.
NHR_TOP := cal_nhr_top
NHR_LIST := rtl/nhr/cal_nhr.f
NHR_UNITS := ingress hash lookup prot update output regs
NHR_UNIT_LISTS := $(foreach unit,$(NHR_UNITS),rtl/nhr/$(unit)/$(unit).f)
NHR_SIZES := full small
NHR_PARAMS_full := NH_ENTRIES=16384 BUCKETS=16384 PATHS=4096
NHR_PARAMS_small := NH_ENTRIES=4096 BUCKETS=4096 PATHS=2048

# LINT
VERILATOR ?= verilator
SLANG ?= slang
VERILATOR_WAIVERS := dv/lint/verilator.vlt
SLANG_WAIVERS := dv/lint/slang.f
LINT_OUT := $(BUILD)/lint
LINT_RUNS := $(foreach size,$(SIZES),lint-verilator-$(size) lint-slang-$(size)) \
  $(foreach size,$(NHR_SIZES),lint-nhr-verilator-$(size) lint-nhr-slang-$(size))

$(filter lint-nhr-verilator-%,$(LINT_RUNS)): lint-nhr-verilator-%:
	@mkdir -p $(LINT_OUT)
	@$(VERILATOR) --lint-only -Wall --top-module $(NHR_TOP) $(addprefix -G,$(NHR_PARAMS_$*)) \
	  $(VERILATOR_WAIVERS) -f $(NHR_LIST) -f $(MODEL_LIST) >$(LINT_OUT)/verilator-nhr-$*.log 2>&1 \
	  || { cat $(LINT_OUT)/verilator-nhr-$*.log; echo "lint: Verilator failed on the resolver at $(NHR_PARAMS_$*)"; exit 1; }
	@echo "lint: Verilator clean on the resolver at $(NHR_PARAMS_$*)"

$(filter lint-nhr-slang-%,$(LINT_RUNS)): lint-nhr-slang-%:
	@mkdir -p $(LINT_OUT)
	@$(SLANG) -Werror --error-limit=0 --top $(NHR_TOP) $(addprefix -G ,$(NHR_PARAMS_$*)) \
	  -f $(SLANG_WAIVERS) -f $(NHR_LIST) -f $(MODEL_LIST) >$(LINT_OUT)/slang-nhr-$*.log 2>&1 \
	  || { cat $(LINT_OUT)/slang-nhr-$*.log; echo "lint: slang failed on the resolver at $(NHR_PARAMS_$*)"; exit 1; }
	@echo "lint: slang clean on the resolver at $(NHR_PARAMS_$*)"

# ELABORATION
ELAB_OUT := $(BUILD)/elab
ELAB_RUNS := $(addprefix elab-,$(SIZES)) $(addprefix elab-nhr-,$(NHR_SIZES))

# TESTS
TEST_OUT := $(BUILD)/test
TEST_TIMEOUT ?= 600
RUN_TEST := $(PYTHON) dv/run_test.py
KNOWN_FAILURES := dv/tb/known_failures.txt
CHECKER_LISTS := $(foreach unit,$(UNITS),dv/checkers/$(unit).f) dv/checkers/txn.f

TB_TOP := cal_tb
TB_LIST := dv/tb/tests.txt
TB_FILES := $(RTL_LIST) $(MODEL_LIST) $(CHECKER_LISTS) dv/tb/tb.f
TB_REF := $(or $(filter-out dv/ref/test_%.c,$(wildcard dv/ref/*.c)),dv/ref/*.c)
TB_SOURCES = $(addprefix -f ,$(TB_FILES)) $(TB_REF)

# Unit testbenches list their own sources, design files included
UNIT_TBS := ingress update common exception
UNIT_TOP_ingress := cal_ingress_tb
UNIT_DUT_ingress := cal_ingress
UNIT_TOP_update := cal_update_tb
UNIT_DUT_update := cal_update_engine
UNIT_TOP_common := cal_rf_2p_tb
UNIT_DUT_common := cal_rf_2p
UNIT_TOP_exception := cal_punt_queue_tb
UNIT_DUT_exception := cal_punt_queue

# MODEL CHECKING
RUMUR ?= rumur
MODEL_OUT := $(BUILD)/model
MODEL_TIMEOUT ?= 300
MODELS := $(wildcard dv/model/*.m)

# MUTANTS
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_TARGETED := dv/mutants/targeted.tsv
MUTANT_ENABLED := dv/mutants/enabled.txt
MUTANT_SEED := dv/mutants/seed.txt
MUTANT_COUNT ?= 30
MUTANT_JOBS ?= $(shell nproc)
MUTANT_IDS ?=
# Catching test of each unit's rows
MUTANT_TESTS := common=frame_file_mix ingress=ingress_seed1 lookup=commit_traffic \
  update=update_random1 editor=edit_mix exception=exc_attribution regs=exc_registers
# The resolver's rows are drawn from its own units only, because the engine files it shares are
# already drawn under the engine's units. Each test names its suite, the folder of its results.
NHR_MUTANT_TESTS := nhr-ingress=nhr-ingress/nhr_ingress_random1 nhr-hash=nhr-hash/hash_seed1 \
  nhr-lookup=nhr-lookup/lookup_random1 nhr-prot=nhr-lookup/lookup_protection \
  nhr-update=nhr-update/nhr_update_random1 nhr-output=nhr-ingress/nhr_ingress_random1 \
  nhr-regs=nhr-regs/nhr_regs_seed1

.PHONY: check lint elab test ref-test test-one tb model mutants mutants-draw clean versions FORCE
.PHONY: lint-lists lint-waivers lint-regs $(LINT_RUNS) $(ELAB_RUNS)
.PHONY: $(addprefix unit-,$(UNIT_TBS)) $(addprefix tb-,top $(UNIT_TBS))

check: lint test elab

versions:
	@$(TOOL_VERSIONS); $(VERILATOR) --version; $(SLANG) --version

clean:
	rm -rf $(BUILD)

# LINT

lint: lint-lists lint-waivers lint-regs $(LINT_RUNS)
	@echo "lint: clean at ILM_ENTRIES $(SIZES), and the resolver at its $(NHR_SIZES) sizes"

# A unit whose file list is missing fails here by name
lint-lists:
	@status=0; \
	for list in $(RTL_LIST) $(UNIT_LISTS) $(NHR_LIST) $(NHR_UNIT_LISTS) $(MODEL_LIST); do \
	  if [ ! -f "$$list" ]; then echo "missing file list $$list"; status=1; continue; fi; \
	  for file in $$(grep -v -e '^[[:space:]]*-' -e '^[[:space:]]*//' -e '^[[:space:]]*#' "$$list"); do \
	    [ -f "$$file" ] || { echo "missing file $$file (listed in $$list)"; status=1; }; \
	  done; \
	done; \
	exit $$status

# Every waiver sits under a comment that gives its reason
lint-waivers:
	@awk 'FNR == 1 { reason = 0 } \
	  /^`/ { next } \
	  /^[[:space:]]*\/\// { reason = 1; next } \
	  /^[[:space:]]*$$/ { reason = 0; next } \
	  { if (!reason) { print FILENAME ":" FNR ": waiver without a reason"; bad = 1 } } \
	  END { exit bad }' $(VERILATOR_WAIVERS) $(SLANG_WAIVERS)

# The committed register header is the generator's output
lint-regs:
	@mkdir -p $(LINT_OUT)
	@$(PYTHON) sw/gen_regs.py --out $(LINT_OUT)/cal_regs.h
	@diff -u sw/cal_regs.h $(LINT_OUT)/cal_regs.h \
	  || { echo "lint: sw/cal_regs.h differs from the output of sw/gen_regs.py"; exit 1; }

# RESOLVER REGISTER HEADER
# The resolver's header comes from the same generator and is checked with the engine's
lint-regs: lint-nhr-regs

.PHONY: lint-nhr-regs
lint-nhr-regs:
	@mkdir -p $(LINT_OUT)
	@$(PYTHON) sw/gen_regs.py --block nhr --out $(LINT_OUT)/cal_nhr_regs.h
	@diff -u sw/cal_nhr_regs.h $(LINT_OUT)/cal_nhr_regs.h \
	  || { echo "lint: sw/cal_nhr_regs.h differs from the output of sw/gen_regs.py"; exit 1; }

$(filter lint-verilator-%,$(LINT_RUNS)): lint-verilator-%:
	@mkdir -p $(LINT_OUT)
	@$(VERILATOR) --lint-only -Wall --top-module $(TOP) -GILM_ENTRIES=$* \
	  $(VERILATOR_WAIVERS) -f $(RTL_LIST) -f $(MODEL_LIST) >$(LINT_OUT)/verilator-$*.log 2>&1 \
	  || { cat $(LINT_OUT)/verilator-$*.log; echo "lint: Verilator failed at ILM_ENTRIES=$*"; exit 1; }
	@echo "lint: Verilator clean at ILM_ENTRIES=$*"

$(filter lint-slang-%,$(LINT_RUNS)): lint-slang-%:
	@mkdir -p $(LINT_OUT)
	@$(SLANG) -Werror --error-limit=0 --top $(TOP) -G ILM_ENTRIES=$* \
	  -f $(SLANG_WAIVERS) -f $(RTL_LIST) -f $(MODEL_LIST) >$(LINT_OUT)/slang-$*.log 2>&1 \
	  || { cat $(LINT_OUT)/slang-$*.log; echo "lint: slang failed at ILM_ENTRIES=$*"; exit 1; }
	@echo "lint: slang clean at ILM_ENTRIES=$*"

# ELABORATION
# Synthesis reads the shipped build with the RAM macros as black boxes and
# refuses latches, combinational loops and undriven or multiply driven nets.

elab: lint-lists $(ELAB_RUNS)

$(filter-out elab-nhr-%,$(ELAB_RUNS)): elab-%:
	@$(SYNTH_LINT) $(TOP) $(ELAB_OUT)/elab-$*.log $(MODEL_LIST) "$(MACROS)" ILM_ENTRIES=$* -- -f $(RTL_LIST)

$(filter elab-nhr-%,$(ELAB_RUNS)): elab-nhr-%:
	@$(SYNTH_LINT) $(NHR_TOP) $(ELAB_OUT)/elab-nhr-$*.log $(MODEL_LIST) "$(MACROS)" $(NHR_PARAMS_$*) -- -f $(NHR_LIST)

# TESTS
# Each test writes $(TEST_OUT)/<suite>/<name>.result and lets the others run.
# The summary decides the outcome.

define suite_names
$(if $(wildcard $(1)),$(or $(shell $(RUN_TEST) names $(1) || echo unreadable_test_list),empty_test_list),missing_test_list)
endef

TOP_TESTS := $(call suite_names,$(TB_LIST))
TOP_RESULTS := $(TOP_TESTS:%=$(TEST_OUT)/top/%.result)

# Input frame files named by +frames= in the test list
FRAME_OUT := $(BUILD)/frames
FRAME_FILES := $(sort $(if $(wildcard $(TB_LIST)),$(shell sed -n 's/.*+frames={build}\([^[:space:]]*\).*/$(subst /,\/,$(BUILD))\1/p' $(TB_LIST))))

$(FRAME_OUT)/%.txt: dv/scripts/gen_frames.py
	$(PYTHON) dv/scripts/gen_frames.py $(FRAME_OUT) --sets $*

# tshark decodes the label stacks of every test that writes its output frames
OUTPUT_CHECK = $(PYTHON) dv/scripts/tshark_check.py {out}frames_out.txt {out}expect.txt

$(TEST_OUT)/top/%.result: FORCE | $(FRAME_FILES)
	@$(RUN_TEST) run --list $(TB_LIST) --name $* --out $(TEST_OUT)/top --build $(BUILD) \
	  --timeout $(TEST_TIMEOUT) --refused $(SIM_REFUSED) \
	  --require $(TB_FILES) $(TB_REF) \
	  --command '$(call SIM_RUN,$(TB_SOURCES),$(TB_TOP),{seed},$(TOP),{status})' \
	  --check '$(OUTPUT_CHECK)'

tb-top:
	@$(RUN_TEST) build --require $(TB_FILES) $(TB_REF) \
	  --command '$(call SIM_BUILD,$(TB_SOURCES),$(TB_TOP))'

# One suite for each unit testbench. Without a test list it runs once on seed 1.
define unit_suite
UNIT_LIST_$(1) := $$(or $$(wildcard dv/unit/$(1)/tests.txt),$(TEST_OUT)/$(1)/default_tests.txt)
UNIT_FILES_$(1) := dv/unit/$(1)/$(1)_tb.f rtl/$(1)/$$(UNIT_DUT_$(1)).sv
UNIT_TESTS_$(1) := $$(if $$(wildcard dv/unit/$(1)/tests.txt),$$(call suite_names,dv/unit/$(1)/tests.txt),$(1)_unit)
UNIT_RESULTS_$(1) := $$(UNIT_TESTS_$(1):%=$(TEST_OUT)/$(1)/%.result)

$(TEST_OUT)/$(1)/default_tests.txt:
	@mkdir -p $$(@D)
	@echo "$(1)_unit 1" >$$@

$(TEST_OUT)/$(1)/%.result: FORCE | $$(UNIT_LIST_$(1))
	@$$(RUN_TEST) run --list $$(UNIT_LIST_$(1)) --name $$* --out $(TEST_OUT)/$(1) \
	  --timeout $$(TEST_TIMEOUT) --refused $$(SIM_REFUSED) \
	  --require $$(UNIT_FILES_$(1)) \
	  --command '$$(call SIM_RUN,-f dv/unit/$(1)/$(1)_tb.f,$$(UNIT_TOP_$(1)),{seed},$$(UNIT_DUT_$(1)),{status})'

unit-$(1): $$(UNIT_RESULTS_$(1))
	@$$(RUN_TEST) summary --known $$(KNOWN_FAILURES) $$^

tb-$(1):
	@$$(RUN_TEST) build --require $$(UNIT_FILES_$(1)) \
	  --command '$$(call SIM_BUILD,-f dv/unit/$(1)/$(1)_tb.f,$$(UNIT_TOP_$(1)))'
endef

$(foreach unit,$(UNIT_TBS),$(eval $(call unit_suite,$(unit))))

UNIT_RESULTS := $(foreach unit,$(UNIT_TBS),$(UNIT_RESULTS_$(unit)))

test: ref-test $(UNIT_RESULTS) $(TOP_RESULTS)
	@$(RUN_TEST) summary --known $(KNOWN_FAILURES) $(filter %.result,$^)

# The reference model's own directed checks, built without the DPI layer
REF_TEST_OUT := $(BUILD)/ref

ref-test:
	@mkdir -p $(REF_TEST_OUT)
	@$(CC) -std=gnu11 -O2 -Wall -Wextra -Werror -o $(REF_TEST_OUT)/test_ref dv/ref/test_ref.c dv/ref/cal_ref.c
	@$(REF_TEST_OUT)/test_ref >$(REF_TEST_OUT)/test_ref.log 2>&1 \
	  || { cat $(REF_TEST_OUT)/test_ref.log; echo "ref-test: the reference model failed its own checks"; exit 1; }
	@echo "ref-test: $$(tail -n 1 $(REF_TEST_OUT)/test_ref.log)"

# One test by name, for mutant runs and for debugging
TEST_SUITE = $(if $(filter $(TEST),$(TOP_TESTS)),top,$(firstword $(foreach unit,$(UNIT_TBS),$(if $(filter $(TEST),$(UNIT_TESTS_$(unit))),$(unit)))))

test-one:
	@test -n "$(TEST_SUITE)" || { echo "no test '$(TEST)' in the test lists"; exit 1; }
	@$(MAKE) --no-print-directory $(TEST_OUT)/$(TEST_SUITE)/$(TEST).result
	@$(RUN_TEST) summary --known $(KNOWN_FAILURES) $(TEST_OUT)/$(TEST_SUITE)/$(TEST).result

tb: tb-top $(addprefix tb-,$(UNIT_TBS))

FORCE:

# MODEL CHECKING
# Outside CI. The verifier is built for the host's baseline instruction set.

model: $(if $(MODELS),$(MODELS:dv/model/%.m=$(MODEL_OUT)/%.checked),no-murphi-models)

.PHONY: no-murphi-models
no-murphi-models:
	@echo "model: no Murphi models in dv/model"; exit 1

$(MODEL_OUT)/%.checked: dv/model/%.m
	@mkdir -p $(MODEL_OUT)
	$(RUMUR) --output $(MODEL_OUT)/$*.c $<
	$(CC) -std=gnu11 -O2 -mcx16 -o $(MODEL_OUT)/$* $(MODEL_OUT)/$*.c -lpthread
	@timeout $(MODEL_TIMEOUT) $(MODEL_OUT)/$* >$(MODEL_OUT)/$*.log 2>&1; status=$$?; \
	tail -n 20 $(MODEL_OUT)/$*.log; \
	if [ $$status -eq 124 ]; then echo "model: $* ran past $(MODEL_TIMEOUT) s"; exit 1; fi; \
	grep -q "No error found" $(MODEL_OUT)/$*.log || { echo "model: $* failed"; exit 1; }
	@touch $@

# MUTANTS
# The table is drawn once for each block, and later draws only add rows. The resolver's rows
# follow the engine's, with ids from N01. The targeted table holds hand-placed rows for rules that
# the drawn lines miss. MUTANT_IDS runs only the rows named.

mutants-draw:
	$(PYTHON) dv/mutants/draw.py --table $(MUTANT_TABLE) --seed-file $(MUTANT_SEED) \
	  --count $(MUTANT_COUNT) $(addprefix --test ,$(MUTANT_TESTS)) \
	  $(UNIT_LISTS)
	$(PYTHON) dv/mutants/draw.py --table $(MUTANT_TABLE) --seed-file $(MUTANT_SEED) \
	  --count $(MUTANT_COUNT) $(addprefix --test ,$(NHR_MUTANT_TESTS)) --id-prefix N --unit-prefix nhr- \
	  $(NHR_UNIT_LISTS)

mutants:
	$(PYTHON) dv/mutants/run.py --table $(MUTANT_TABLE) --table $(MUTANT_TARGETED) \
	  --enabled $(MUTANT_ENABLED) --out $(BUILD)/mutants --timeout $(TEST_TIMEOUT) --jobs $(MUTANT_JOBS) \
	  --reported-check '$(SIM_REPORTED)' $(MUTANT_IDS)

# MEASUREMENTS, LONG RUNS AND COVERAGE
# These includes use the test variables above, so they come last.
include dv/tb/targets.mk
include dv/tb/txn_targets.mk
include dv/tb/random.mk
include dv/coverage/coverage.mk
include tools/gate.mk
include dv/nhr/nhr.mk
include dv/nhr/unit/unit.mk

# The resolver's model checks, unit testbenches and top-level tests run under make test as well
test: test-nhr unit-nhr
