# LONG RANDOM RUNS
# mix_random on more frames and resets than the test target gives it. Each line of
# dv/tb/random_long.txt is one run with its seed, and the runs go in parallel under -j.

BUILD ?= build
RANDOM_LIST := dv/tb/random_long.txt
RANDOM_OUT := $(BUILD)/test/random
RANDOM_TIMEOUT ?= 7200
RANDOM_RUNS := random_long_1 random_long_2 random_long_3 random_long_4

.PHONY: random-long

$(RANDOM_OUT)/%.result: FORCE
	@$(RUN_TEST) run --list $(RANDOM_LIST) --name $* --out $(RANDOM_OUT) --build $(BUILD) \
	  --timeout $(RANDOM_TIMEOUT) --refused $(SIM_REFUSED) \
	  --require $(TB_FILES) $(TB_REF) \
	  --command '$(call SIM_RUN,$(TB_SOURCES),$(TB_TOP),{seed},$(TOP),{status})' \
	  --check '$(OUTPUT_CHECK)'

random-long: $(RANDOM_RUNS:%=$(RANDOM_OUT)/%.result)
	@$(RUN_TEST) summary --known $(KNOWN_FAILURES) $^
