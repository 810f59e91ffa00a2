# RESOLVER UNIT TESTBENCHES
# Include after the TESTS section of the Makefile. Each folder of dv/nhr/unit holds a testbench,
# its file list <unit>_tb.f and its test list, and runs like the engine's unit testbenches.

NHR_UNIT_TBS := ingress hash lookup update regs
NHR_UNIT_TOP_ingress := cal_nhr_ingress_tb
NHR_UNIT_TOP_hash := cal_nhr_hash_tb
NHR_UNIT_TOP_lookup := cal_nhr_lookup_tb
NHR_UNIT_TOP_update := cal_nhr_update_tb
NHR_UNIT_TOP_regs := cal_nhr_regs_tb

# Units that start from random state; the ingress testbench holds the output as well
NHR_UNIT_DUT_ingress := cal_nhr_ingress --two-state-module cal_nhr_output
NHR_UNIT_DUT_hash := cal_nhr_hash
NHR_UNIT_DUT_lookup := cal_nhr_lookup --two-state-module cal_nhr_prot
NHR_UNIT_DUT_update := cal_nhr_update
NHR_UNIT_DUT_regs := cal_nhr_regs

define nhr_unit_suite
NHR_UNIT_LIST_$(1) := dv/nhr/unit/$(1)/tests.txt
NHR_UNIT_FILES_$(1) := dv/nhr/unit/$(1)/$(1)_tb.f
NHR_UNIT_TESTS_$(1) := $$(call suite_names,$$(NHR_UNIT_LIST_$(1)))
NHR_UNIT_RESULTS_$(1) := $$(NHR_UNIT_TESTS_$(1):%=$(TEST_OUT)/nhr-$(1)/%.result)

$(TEST_OUT)/nhr-$(1)/%.result: FORCE
	@$$(RUN_TEST) run --list $$(NHR_UNIT_LIST_$(1)) --name $$* --out $(TEST_OUT)/nhr-$(1) \
	  --timeout $$(TEST_TIMEOUT) --refused $$(SIM_REFUSED) --require $$(NHR_UNIT_FILES_$(1)) \
	  --command '$$(call SIM_RUN,-f $$(NHR_UNIT_FILES_$(1)),$$(NHR_UNIT_TOP_$(1)),{seed},$$(NHR_UNIT_DUT_$(1)),{status})'

.PHONY: unit-nhr-$(1)
unit-nhr-$(1): $$(NHR_UNIT_RESULTS_$(1))
	@$$(RUN_TEST) summary --known $$(NHR_KNOWN_FAILURES) $$^
endef

$(foreach unit,$(NHR_UNIT_TBS),$(eval $(call nhr_unit_suite,$(unit))))

NHR_UNIT_RESULTS := $(foreach unit,$(NHR_UNIT_TBS),$(NHR_UNIT_RESULTS_$(unit)))

.PHONY: unit-nhr
unit-nhr: $(NHR_UNIT_RESULTS)
	@$(RUN_TEST) summary --known $(NHR_KNOWN_FAILURES) $^
