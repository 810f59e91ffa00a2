# MEASUREMENTS
# Throughput and latency at every size of the targets take minutes, so they run here rather than
# in the test target. Each run is a top-level test of dv/tb/measure.txt with the usual checks, and
# its figures are collected from the log into build/reports. Include this file after the TESTS
# section of the Makefile.

MEASURE_LIST := dv/tb/measure.txt
MEASURE_OUT := $(TEST_OUT)/measure
REPORT_OUT := $(BUILD)/reports
MEASURE_TIMEOUT ?= 5400
MEASURE_REPORT := $(PYTHON) dv/scripts/measure_report.py

THROUGHPUT_RUNS := throughput_short throughput_long
LATENCY_RUNS := latency_short latency_long latency_burst

.PHONY: throughput latency

$(MEASURE_OUT)/%.result: FORCE
	@$(RUN_TEST) run --list $(MEASURE_LIST) --name $* --out $(MEASURE_OUT) --build $(BUILD) \
	  --timeout $(MEASURE_TIMEOUT) --refused $(SIM_REFUSED) \
	  --require $(TB_FILES) $(TB_REF) \
	  --command '$(call SIM_RUN,$(TB_SOURCES),$(TB_TOP),{seed},$(TOP),{status})' \
	  --check '$(OUTPUT_CHECK)'

# The report is written even when a run fails, and the target then fails
throughput: $(THROUGHPUT_RUNS:%=$(MEASURE_OUT)/%.result)
	@status=0; $(RUN_TEST) summary $^ || status=1; \
	$(MEASURE_REPORT) throughput --out $(REPORT_OUT)/throughput.txt $^ || status=1; \
	exit $$status

latency: $(LATENCY_RUNS:%=$(MEASURE_OUT)/%.result)
	@status=0; $(RUN_TEST) summary $^ || status=1; \
	$(MEASURE_REPORT) latency --out $(REPORT_OUT)/latency.txt $^ || status=1; \
	exit $$status
