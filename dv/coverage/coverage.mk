# COVERAGE
# Line and branch coverage of the RTL in Verilator over the top-level and unit test lists. The
# variables are expanded late, so this file may be included anywhere in the Makefile.

COVERAGE_OUT = $(BUILD)/coverage
COVERAGE_JOBS ?= $(shell nproc)
COVERAGE_MIN ?= 90
VERILATOR_COVERAGE ?= verilator_coverage

# Variables start at zero. With random values (2) the registers behind $past start random as well,
# and the assertions on reset fire in the first cycle.
COVERAGE_INIT ?= 0

COVERAGE_SUITES = --suite top $(TB_TOP) $(TB_LIST) '$(TB_SOURCES)' \
  $(foreach unit,$(UNIT_TBS),--suite $(unit) $(UNIT_TOP_$(unit)) dv/unit/$(unit)/tests.txt '-f dv/unit/$(unit)/$(unit)_tb.f')

.PHONY: coverage

coverage:
	$(if $(FRAME_FILES),@$(MAKE) --no-print-directory $(FRAME_FILES))
	@$(PYTHON) dv/coverage/coverage.py --out $(COVERAGE_OUT) --build $(BUILD) $(COVERAGE_SUITES) \
	  --exclusions dv/coverage/exclusions.txt --cover-points dv/coverage/cover_points.txt \
	  --known $(KNOWN_FAILURES) --jobs $(COVERAGE_JOBS) --timeout $(TEST_TIMEOUT) --init $(COVERAGE_INIT) \
	  --min-line $(COVERAGE_MIN) --min-branch $(COVERAGE_MIN) \
	  --verilator $(VERILATOR) --verilator-coverage $(VERILATOR_COVERAGE) --cc $(CC)
