# SIMULATOR
SIM := poppy

# Runs start in folders under the build folder, which keep the compiled C models
SIM_WORK = $(BUILD)/sim-work
SIM_IN_BUILD = tools/sim-run $(SIM_WORK)

# $(call SIM_BUILD,SOURCES,TOP)
SIM_BUILD = $(SIM_IN_BUILD) $(SIM) sim --lint-only $(1) --top $(2)

# $(call SIM_RUN,SOURCES,TOP,SEED,DUT,STATUS_FILE)
# The DUT starts from random two-state values drawn from the same seed. A run ends at its 100th
# error, so that a fault that fires an assertion every cycle cannot fill the disk.
SIM_RUN = $(SIM_IN_BUILD) $(SIM) sim $(1) --top $(2) --seed $(3) --stop-after-errors 100 --two-state=random:$(3) --two-state-module $(4) --status $(5) --status-ended

# First word of the status file when the sources did not build
SIM_REFUSED := refused

# Exits 0 when a run's status file shows that it ended and reported errors or a fatal
SIM_REPORTED := tools/sim-reported

# SYNTHESIS LINT
SYNTH := gatesyn
SYNTH_LINT := tools/elab

# VERSIONS
TOOL_VERSIONS = $(SIM) --version; $(SYNTH) --version
