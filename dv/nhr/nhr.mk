# RESOLVER TESTS
# Include after the TESTS section of the Makefile, whose variables and rules these use. The
# resolver's top-level tests run like the engine's, one result file each, from dv/nhr/tb/tests.txt.

NHR_TOP := cal_nhr_top
NHR_RTL_LIST := rtl/nhr/cal_nhr.f
NHR_TB_TOP := cal_nhr_tb
NHR_TB_LIST := dv/nhr/tb/tests.txt
NHR_KNOWN_FAILURES := dv/nhr/tb/known_failures.txt
NHR_CHECKER_LISTS := $(sort $(wildcard dv/nhr/checkers/*.f))
NHR_TB_FILES := $(NHR_RTL_LIST) $(MODEL_LIST) $(NHR_CHECKER_LISTS) dv/nhr/tb/tb.f
NHR_REF := dv/nhr/ref/cal_nhr_ref.c dv/nhr/ref/cal_nhr_ref_dpi.c
NHR_TB_SOURCES = $(addprefix -f ,$(NHR_TB_FILES)) $(NHR_REF)
NHR_TEST_OUT := $(TEST_OUT)/nhr

NHR_TESTS := $(call suite_names,$(NHR_TB_LIST))
NHR_RESULTS := $(NHR_TESTS:%=$(NHR_TEST_OUT)/%.result)

# tshark decodes the hash fields of every test that writes its key lines. A test that changes the
# parse registers writes each setting's lines apart, with the check's options beside them.
NHR_OUTPUT_CHECK = sh -c "for keys in {out}keys*.txt; do $(PYTHON) dv/nhr/scripts/tshark_nhr_check.py $$keys $$(cat $${keys%.txt}.options 2>/dev/null) || exit 1; done"

# Scapy frame files named by +frames= in the test list
NHR_FRAME_OUT := $(BUILD)/nhr_frames
NHR_FRAME_COUNT ?= 2000
NHR_FRAME_FILES := $(sort $(if $(wildcard $(NHR_TB_LIST)),$(shell sed -n 's/.*+frames={build}\/nhr_frames\/\([^[:space:]]*\).*/$(subst /,\/,$(NHR_FRAME_OUT))\/\1/p' $(NHR_TB_LIST))))

$(NHR_FRAME_OUT)/%.txt: dv/nhr/scripts/gen_nhr_frames.py
	$(PYTHON) dv/nhr/scripts/gen_nhr_frames.py $(NHR_FRAME_OUT) --sets $* --count $(NHR_FRAME_COUNT) \
	  --seed 1 --nh-span 256 --nh-limit 4096

# $(call nhr_run,LIST,OUT,TIMEOUT,CHECK)
define nhr_run
	@$(RUN_TEST) run --list $(1) --name $* --out $(2) --build $(BUILD) \
	  --timeout $(3) --refused $(SIM_REFUSED) \
	  --require $(NHR_TB_FILES) $(NHR_REF) \
	  --command '$(call SIM_RUN,$(NHR_TB_SOURCES),$(NHR_TB_TOP),{seed},$(NHR_TOP),{status})' \
	  $(if $(4),--check '$(4)')
endef

# CHAINED ENGINE AND RESOLVER
# Both blocks port for port, each checked by its own model

NHR_CHAIN_TOP := cal_nhr_chain_tb
NHR_CHAIN_FILES := $(RTL_LIST) $(NHR_RTL_LIST) $(MODEL_LIST) $(CHECKER_LISTS) $(NHR_CHECKER_LISTS) \
  dv/tb/tb.f dv/nhr/tb/chain.f
NHR_CHAIN_SOURCES = $(addprefix -f ,$(NHR_CHAIN_FILES)) $(TB_REF) $(NHR_REF)

$(NHR_TEST_OUT)/chain/%.result: FORCE
	@$(RUN_TEST) run --list dv/nhr/tb/chain.txt --name $* --out $(NHR_TEST_OUT)/chain --build $(BUILD) \
	  --timeout $(TEST_TIMEOUT) --refused $(SIM_REFUSED) \
	  --require $(NHR_CHAIN_FILES) $(TB_REF) $(NHR_REF) \
	  --command '$(call SIM_RUN,$(NHR_CHAIN_SOURCES),$(NHR_CHAIN_TOP),{seed},$(NHR_TOP) --two-state-module $(TOP),{status})'

NHR_CHAIN_TESTS := $(call suite_names,dv/nhr/tb/chain.txt)
NHR_CHAIN_RESULTS := $(NHR_CHAIN_TESTS:%=$(NHR_TEST_OUT)/chain/%.result)

.PHONY: test-chain
test-chain: $(NHR_CHAIN_RESULTS)
	@$(RUN_TEST) summary --known $(NHR_KNOWN_FAILURES) $^

.PHONY: test-nhr test-nhr-one nhr-ref-test tb-nhr

$(NHR_TEST_OUT)/%.result: FORCE | $(NHR_FRAME_FILES)
	$(call nhr_run,$(NHR_TB_LIST),$(NHR_TEST_OUT),$(TEST_TIMEOUT),$(NHR_OUTPUT_CHECK))

test-nhr: nhr-ref-test $(NHR_RESULTS) $(NHR_CHAIN_RESULTS)
	@$(RUN_TEST) summary --known $(NHR_KNOWN_FAILURES) $(filter %.result,$^)

tb-nhr:
	@$(RUN_TEST) build --require $(NHR_TB_FILES) $(NHR_REF) \
	  --command '$(call SIM_BUILD,$(NHR_TB_SOURCES),$(NHR_TB_TOP))'

# One resolver test by name
test-nhr-one: $(NHR_TEST_OUT)/$(TEST).result
	@$(RUN_TEST) summary --known $(NHR_KNOWN_FAILURES) $^

# The model's own directed checks, built without the DPI layer
NHR_REF_TEST_OUT := $(BUILD)/nhr_ref

nhr-ref-test:
	@mkdir -p $(NHR_REF_TEST_OUT)
	@$(CC) -std=gnu11 -O2 -Wall -Wextra -Werror -o $(NHR_REF_TEST_OUT)/test_nhr_ref \
	  dv/nhr/ref/test_nhr_ref.c dv/nhr/ref/cal_nhr_ref.c \
	  || { echo "nhr-ref-test: the resolver's model checks did not build"; exit 1; }
	@$(NHR_REF_TEST_OUT)/test_nhr_ref >$(NHR_REF_TEST_OUT)/test_nhr_ref.log 2>&1 \
	  || { cat $(NHR_REF_TEST_OUT)/test_nhr_ref.log; echo "nhr-ref-test: the resolver's model failed its own checks"; exit 1; }
	@echo "nhr-ref-test: $$(tail -n 1 $(NHR_REF_TEST_OUT)/test_nhr_ref.log)"

# RESOLVER MEASUREMENTS
# Each run is a top-level test of dv/nhr/tb/measure.txt that fails when its figure misses the
# target. The figure lines of the logs are collected in $(BUILD)/reports, also when a run fails.

NHR_MEASURE_LIST := dv/nhr/tb/measure.txt
NHR_MEASURE_OUT := $(NHR_TEST_OUT)/measure
NHR_MEASURE_TIMEOUT ?= 3600
NHR_REPORTS := $(BUILD)/reports

NHR_THROUGHPUT_RUNS := nhr_throughput_short nhr_throughput_long
NHR_LATENCY_RUNS := nhr_latency_short nhr_latency_long
NHR_UPDATE_RUNS := nhr_update_rate
NHR_COMMIT_RUNS := nhr_commit_latency
NHR_EVENT_RUNS := nhr_event_latency
NHR_BALANCE_RUNS := nhr_hash_balance

$(NHR_MEASURE_OUT)/%.result: FORCE
	$(call nhr_run,$(NHR_MEASURE_LIST),$(NHR_MEASURE_OUT),$(NHR_MEASURE_TIMEOUT),)

# $(call nhr_collect,PATTERN,RUNS,REPORT)
define nhr_collect
	@mkdir -p $(NHR_REPORTS)
	@grep -h '^$(1)' $(foreach run,$(2),$(NHR_MEASURE_OUT)/$(run).log) >$(NHR_REPORTS)/$(3) 2>/dev/null || true
	@cat $(NHR_REPORTS)/$(3)
	@$(RUN_TEST) summary --known $(NHR_KNOWN_FAILURES) $^
endef

.PHONY: nhr-throughput nhr-latency nhr-update-rate nhr-commit-latency nhr-event-latency nhr-hash-balance nhr-measure

nhr-throughput: $(NHR_THROUGHPUT_RUNS:%=$(NHR_MEASURE_OUT)/%.result)
	$(call nhr_collect,NHR_THROUGHPUT,$(NHR_THROUGHPUT_RUNS),nhr-throughput.txt)

nhr-latency: $(NHR_LATENCY_RUNS:%=$(NHR_MEASURE_OUT)/%.result)
	$(call nhr_collect,NHR_LATENCY,$(NHR_LATENCY_RUNS),nhr-latency.txt)

nhr-update-rate: $(NHR_UPDATE_RUNS:%=$(NHR_MEASURE_OUT)/%.result)
	$(call nhr_collect,NHR_UPDATE_RATE,$(NHR_UPDATE_RUNS),nhr-update-rate.txt)

nhr-commit-latency: $(NHR_COMMIT_RUNS:%=$(NHR_MEASURE_OUT)/%.result)
	$(call nhr_collect,NHR_COMMIT_LATENCY,$(NHR_COMMIT_RUNS),nhr-commit-latency.txt)

nhr-event-latency: $(NHR_EVENT_RUNS:%=$(NHR_MEASURE_OUT)/%.result)
	$(call nhr_collect,NHR_EVENT_LATENCY,$(NHR_EVENT_RUNS),nhr-event-latency.txt)

nhr-hash-balance: $(NHR_BALANCE_RUNS:%=$(NHR_MEASURE_OUT)/%.result)
	$(call nhr_collect,NHR_HASH_BALANCE,$(NHR_BALANCE_RUNS),nhr-hash-balance.txt)

nhr-measure: nhr-throughput nhr-latency nhr-update-rate nhr-commit-latency nhr-event-latency nhr-hash-balance

# VERILATOR BUILD
# The same testbench and tests in Verilator, which the line and branch coverage run uses. The
# coverage run takes NHR_COVERAGE_SUITE and compiles the model's C files apart. Variables start at
# zero, as in the coverage run.

NHR_VERILATOR_OUT := $(BUILD)/nhr_verilator
NHR_VERILATOR_BINARY := $(NHR_VERILATOR_OUT)/obj/V$(NHR_TB_TOP)
NHR_VERILATOR_JOBS ?= 3
NHR_COVERAGE_SUITE = --suite nhr $(NHR_TB_TOP) $(NHR_TB_LIST) '$(NHR_TB_SOURCES)'

$(NHR_VERILATOR_BINARY): $(NHR_TB_FILES) $(NHR_REF) $(wildcard dv/nhr/tb/*.sv dv/nhr/tb/*.svh)
	@mkdir -p $(NHR_VERILATOR_OUT)
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module $(NHR_TB_TOP) \
	  -Mdir $(NHR_VERILATOR_OUT)/obj -o V$(NHR_TB_TOP) -j $(NHR_VERILATOR_JOBS) \
	  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1 \
	  $(addprefix -f ,$(NHR_TB_FILES)) $(abspath $(NHR_REF)) >$(NHR_VERILATOR_OUT)/build.log 2>&1 \
	  || { tail -n 40 $(NHR_VERILATOR_OUT)/build.log; echo "tb-nhr-verilator: the testbench did not build"; exit 1; }

# Tests that set sizes with -G need a build of their own, which only the coverage run makes
NHR_VERILATOR_TESTS := $(shell awk '!/^[[:space:]]*(\#|$$)/ && !/ -G/ { print $$1 }' $(NHR_TB_LIST))

.PHONY: tb-nhr-verilator test-nhr-verilator test-nhr-verilator-one
tb-nhr-verilator: $(NHR_VERILATOR_BINARY)

test-nhr-verilator: $(NHR_VERILATOR_TESTS:%=$(NHR_TEST_OUT)/verilator/%.result)
	@$(RUN_TEST) summary --known $(NHR_KNOWN_FAILURES) $^

$(NHR_TEST_OUT)/verilator/%.result: FORCE $(NHR_VERILATOR_BINARY) | $(NHR_FRAME_FILES)
	@$(RUN_TEST) run --list $(NHR_TB_LIST) --name $* --out $(NHR_TEST_OUT)/verilator --build $(BUILD) \
	  --timeout $(TEST_TIMEOUT) --refused $(SIM_REFUSED) --require $(NHR_VERILATOR_BINARY) \
	  --command '$(NHR_VERILATOR_BINARY) +verilator+seed+{seed} +verilator+rand+reset+0' \
	  --check '$(NHR_OUTPUT_CHECK)'

# One resolver test by name in Verilator
test-nhr-verilator-one: $(NHR_TEST_OUT)/verilator/$(TEST).result
	@$(RUN_TEST) summary --known $(NHR_KNOWN_FAILURES) $^
