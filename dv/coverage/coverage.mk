# COVERAGE
# Line and branch coverage of the RTL in Verilator over the top-level and unit test lists. Each test
# runs under the test runner on a coverage build of its testbench, and the coverage tool merges,
# reports and annotates. The engine and the resolver are measured as two blocks, each from its own
# tests. Include this file after the TESTS section of the Makefile.

COVERAGE_OUT := $(BUILD)/coverage
COVERAGE_JOBS ?= $(shell nproc)
COVERAGE_BUILD_JOBS ?= 3
COVERAGE_MIN ?= 90
VERILATOR_COVERAGE ?= verilator_coverage

# Variables start at zero. With random values (2) the registers behind $past start random as well,
# and the assertions on reset fire in the first cycle.
COVERAGE_INIT ?= 0

# Start-up code is built unoptimized, which saves a third of the compile time and no run time
COVERAGE_VERILATOR = $(VERILATOR) --binary --timing --assert --coverage-line --coverage-user \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -j $(COVERAGE_BUILD_JOBS) \
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1

# ENGINE SUITES
# Tests that set ILM_ENTRIES=65536 run on a second build of their testbench. A test with any other
# parameter word runs on a build of its own, made with every parameter word of its line.
COVERAGE_ENGINE_SUITES := top $(UNIT_TBS)
COVERAGE_LIST_top := $(TB_LIST)
COVERAGE_TOP_top := $(TB_TOP)
COVERAGE_TESTS_top := $(TOP_TESTS)
COVERAGE_SOURCES_top = $(addprefix -f ,$(TB_FILES)) $(abspath $(COVERAGE_MODEL_top))
$(foreach unit,$(UNIT_TBS),$(eval COVERAGE_LIST_$(unit) := $(UNIT_LIST_$(unit))))
$(foreach unit,$(UNIT_TBS),$(eval COVERAGE_TOP_$(unit) := $(UNIT_TOP_$(unit))))
$(foreach unit,$(UNIT_TBS),$(eval COVERAGE_TESTS_$(unit) := $(UNIT_TESTS_$(unit))))
$(foreach unit,$(UNIT_TBS),$(eval COVERAGE_SOURCES_$(unit) := -f dv/unit/$(unit)/$(unit)_tb.f))

# RESOLVER SUITES
# The resolver's makefiles are read after this one, so the lists and tops are named here and the
# sources, which only the recipes use, are taken from them when a build runs. The chained test does
# not run under coverage.
COVERAGE_NHR_UNITS := ingress hash lookup update regs
COVERAGE_RESOLVER_SUITES := nhr $(addprefix nhr-,$(COVERAGE_NHR_UNITS))
COVERAGE_LIST_nhr := dv/nhr/tb/tests.txt
COVERAGE_TOP_nhr := cal_nhr_tb
COVERAGE_TESTS_nhr := $(call suite_names,$(COVERAGE_LIST_nhr))
COVERAGE_SOURCES_nhr = $(addprefix -f ,$(NHR_TB_FILES)) $(abspath $(COVERAGE_MODEL_nhr))
$(foreach unit,$(COVERAGE_NHR_UNITS),$(eval COVERAGE_LIST_nhr-$(unit) := dv/nhr/unit/$(unit)/tests.txt))
$(foreach unit,$(COVERAGE_NHR_UNITS),$(eval COVERAGE_TOP_nhr-$(unit) := cal_nhr_$(unit)_tb))
$(foreach unit,$(COVERAGE_NHR_UNITS),$(eval COVERAGE_TESTS_nhr-$(unit) := $(call suite_names,$(COVERAGE_LIST_nhr-$(unit)))))
$(foreach unit,$(COVERAGE_NHR_UNITS),$(eval COVERAGE_SOURCES_nhr-$(unit) := -f dv/nhr/unit/$(unit)/$(unit)_tb.f))

COVERAGE_SUITES := $(COVERAGE_ENGINE_SUITES) $(COVERAGE_RESOLVER_SUITES)

# PARAMETER WORDS
COVERAGE_FULL_SIZE := -GILM_ENTRIES=65536
COVERAGE_PARAMETERS := $(shell awk '$$1 !~ /^\#/ { for (i = 3; i <= NF; i++) if ($$i ~ /^-G/) \
  print FILENAME ":" $$1 ":" $$i }' $(wildcard $(foreach suite,$(COVERAGE_SUITES),$(COVERAGE_LIST_$(suite)))))
COVERAGE_OTHER := $(filter-out %:$(COVERAGE_FULL_SIZE),$(COVERAGE_PARAMETERS))
$(foreach suite,$(COVERAGE_SUITES),$(eval COVERAGE_OWN_$(suite) := $(sort \
  $(foreach entry,$(filter $(COVERAGE_LIST_$(suite)):%,$(COVERAGE_OTHER)),$(word 2,$(subst :, ,$(entry)))))))
$(foreach suite,$(COVERAGE_SUITES),$(eval COVERAGE_FULL_$(suite) := $(filter-out $(COVERAGE_OWN_$(suite)), \
  $(patsubst $(COVERAGE_LIST_$(suite)):%:$(COVERAGE_FULL_SIZE),%,$(filter $(COVERAGE_LIST_$(suite)):%:$(COVERAGE_FULL_SIZE),$(COVERAGE_PARAMETERS))))))

# $(call coverage_words,SUITE,TEST) gives the parameter words of a test's line
coverage_words = $(patsubst $(COVERAGE_LIST_$(1)):$(2):%,%,$(filter $(COVERAGE_LIST_$(1)):$(2):%,$(COVERAGE_PARAMETERS)))

# Each model is compiled once for every build of its testbench
COVERAGE_MODEL_top := $(patsubst dv/ref/%.c,$(COVERAGE_OUT)/model/%.o,$(TB_REF))
COVERAGE_MODEL_nhr := $(patsubst dv/nhr/ref/%.c,$(COVERAGE_OUT)/nhr_model/%.o, \
  $(filter-out dv/nhr/ref/test_%.c,$(wildcard dv/nhr/ref/*.c)))

# $(call coverage_results,SUITES)
coverage_results = $(foreach suite,$(1),$(COVERAGE_TESTS_$(suite):%=$(COVERAGE_OUT)/run/$(suite)/%.result))

COVERAGE_ENGINE_RESULTS := $(call coverage_results,$(COVERAGE_ENGINE_SUITES))
COVERAGE_RESOLVER_RESULTS := $(call coverage_results,$(COVERAGE_RESOLVER_SUITES))
# The two top-level testbenches take the longest to build, so their runs are asked for first
COVERAGE_RESULTS := $(call coverage_results,top nhr $(filter-out top nhr,$(COVERAGE_SUITES)))

# $(call coverage_binary,SUITE,TEST)
coverage_binary = $(COVERAGE_OUT)/build/$(1)$(if $(filter $(2),$(COVERAGE_OWN_$(1))),_$(2),$(if $(filter $(2),$(COVERAGE_FULL_$(1))),_full))/V$(COVERAGE_TOP_$(1))

.PHONY: coverage coverage-runs

# Each block must reach the minimum on its own. The resolver's block holds its own RTL and the
# engine's units that it instantiates, as its tests hit them. The models are compiled before the
# parallel part, so that the top-level builds, which need them, start first.
coverage:
	@$(MAKE) --no-print-directory $(FRAME_FILES) $(NHR_FRAME_FILES) $(COVERAGE_MODEL_top) $(COVERAGE_MODEL_nhr)
	@$(MAKE) --no-print-directory -k -j$(COVERAGE_JOBS) coverage-runs; \
	status=0; \
	$(RUN_TEST) summary --known $(KNOWN_FAILURES) $(COVERAGE_ENGINE_RESULTS) || status=1; \
	$(RUN_TEST) summary --known $(NHR_KNOWN_FAILURES) $(COVERAGE_RESOLVER_RESULTS) || status=1; \
	$(PYTHON) dv/coverage/coverage.py --out $(COVERAGE_OUT) --exclusions dv/coverage/exclusions.txt \
	  --cover-points dv/coverage/cover_points.txt --min-line $(COVERAGE_MIN) --min-branch $(COVERAGE_MIN) \
	  --verilator-coverage $(VERILATOR_COVERAGE) --block engine $(COVERAGE_ENGINE_RESULTS) \
	  --block resolver $(COVERAGE_RESOLVER_RESULTS) || status=1; \
	exit $$status

coverage-runs: $(COVERAGE_RESULTS)

# BUILDS
# The reference models are compiled as C, apart from the generated C++. Every build starts again,
# and a failed one leaves no binary.
$(COVERAGE_OUT)/model/%.o: dv/ref/%.c dv/ref/cal_ref.h
	@mkdir -p $(@D)
	@$(CC) -std=c99 -O2 -c -I$$($(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd -Idv/ref $< -o $@

$(COVERAGE_OUT)/nhr_model/%.o: dv/nhr/ref/%.c dv/nhr/ref/cal_nhr_ref.h
	@mkdir -p $(@D)
	@$(CC) -std=gnu11 -O2 -c -I$$($(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd -Idv/nhr/ref $< -o $@

# $(call coverage_build,NAME,TOP,OPTIONS,MODEL)
define coverage_build
$(COVERAGE_OUT)/build/$(1)/V$(2): $(4) FORCE
	@mkdir -p $$(@D)
	@rm -f $$@
	@$$(COVERAGE_VERILATOR) --top-module $(2) -Mdir $$(@D) -o V$(2) $(3) >$$(@D)/build.log 2>&1 \
	  && echo "coverage: build $(1) done" || { echo "coverage: build $(1) FAILED, see $$(@D)/build.log"; exit 1; }
endef

# $(call coverage_builds,SUITE)
define coverage_builds
$(call coverage_build,$(1),$(COVERAGE_TOP_$(1)),$$(COVERAGE_SOURCES_$(1)),$(COVERAGE_MODEL_$(1)))
$(if $(COVERAGE_FULL_$(1)),$(call coverage_build,$(1)_full,$(COVERAGE_TOP_$(1)),$(COVERAGE_FULL_SIZE) $$(COVERAGE_SOURCES_$(1)),$(COVERAGE_MODEL_$(1))))
endef

$(foreach suite,$(COVERAGE_SUITES),$(eval $(call coverage_builds,$(suite))))
$(foreach suite,$(COVERAGE_SUITES),$(foreach test,$(COVERAGE_OWN_$(suite)),$(eval $(call coverage_build,$(suite)_$(test),$(COVERAGE_TOP_$(suite)),$(call coverage_words,$(suite),$(test)) $$(COVERAGE_SOURCES_$(suite)),$(COVERAGE_MODEL_$(suite))))))

# RUNS
# The binary ignores the parameter words of the list. A test whose build failed does not run. The
# tshark checks of the resolver's key lines run under make test, not here.
define coverage_suite
$(COVERAGE_OUT)/run/$(1)/%.result: FORCE | $(COVERAGE_LIST_$(1)) $(sort $(foreach test,$(COVERAGE_TESTS_$(1)),$(call coverage_binary,$(1),$(test))))
	@rm -f $(COVERAGE_OUT)/run/$(1)/$$*.dat
	@$$(RUN_TEST) run --list $(COVERAGE_LIST_$(1)) --name $$* --out $(COVERAGE_OUT)/run/$(1) --build $$(BUILD) \
	  --timeout $$(TEST_TIMEOUT) --refused $$(SIM_REFUSED) --require $$(call coverage_binary,$(1),$$*) \
	  --command '$$(call coverage_binary,$(1),$$*) +verilator+seed+{seed} +verilator+rand+reset+$$(COVERAGE_INIT) \
	  +verilator+coverage+file+$(COVERAGE_OUT)/run/$(1)/$$*.dat'
endef

$(foreach suite,$(COVERAGE_SUITES),$(eval $(call coverage_suite,$(suite))))
