# UPDATE TARGETS
# make update-rate and make commit-latency run the long measurements of dv/tb/txn_targets.txt with
# the top-level test rules and collect the measured lines in $(BUILD)/reports. A run fails when its
# figure misses the target.

BUILD ?= build
TXN_TARGET_LIST := dv/tb/txn_targets.txt
TXN_REPORTS := $(BUILD)/reports
TXN_RUNS_OUT := $(TXN_REPORTS)/txn
TXN_TIMEOUT ?= 3600
TXN_RATE_RUNS := update_rate_256 update_rate_256_full update_rate_4 update_rate_1
TXN_LATENCY_RUNS := commit_latency

.PHONY: update-rate commit-latency

$(TXN_RUNS_OUT)/%.result: FORCE
	@$(RUN_TEST) run --list $(TXN_TARGET_LIST) --name $* --out $(TXN_RUNS_OUT) \
	  --timeout $(TXN_TIMEOUT) --refused $(SIM_REFUSED) \
	  --require $(TB_FILES) $(TB_REF) \
	  --command '$(call SIM_RUN,$(TB_SOURCES),$(TB_TOP),{seed},$(TOP),{status})'

# $(call txn_collect,PATTERN,RUNS,REPORT)
define txn_collect
	@grep -h '^$(1)' $(foreach run,$(2),$(TXN_RUNS_OUT)/$(run).log) >$(TXN_REPORTS)/$(3) 2>/dev/null || true
	@cat $(TXN_REPORTS)/$(3)
	@$(RUN_TEST) summary --known $(KNOWN_FAILURES) $^
endef

update-rate: $(TXN_RATE_RUNS:%=$(TXN_RUNS_OUT)/%.result)
	$(call txn_collect,UPDATE_RATE,$(TXN_RATE_RUNS),update-rate.txt)

commit-latency: $(TXN_LATENCY_RUNS:%=$(TXN_RUNS_OUT)/%.result)
	$(call txn_collect,COMMIT_LATENCY,$(TXN_LATENCY_RUNS),commit-latency.txt)
