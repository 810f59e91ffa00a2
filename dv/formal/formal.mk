# FORMAL
# Each task of a proof file runs in its own folder under build/formal/<task>, beside the status
# database that sby keeps for it. The summary fails the
# target when a task fails, stays undecided, runs out of time or does not run at all.

SBY ?= sby
PYTHON ?= python3
FORMAL_OUT := $(or $(BUILD),build)/formal
FORMAL_SBY := dv/formal/cal_formal.sby
FORMAL_PREFIX := $(FORMAL_OUT)/{task}/cal_formal
FORMAL_TASKS := order progress atomic commit ops fifo content
FORMAL_MANUAL := reach
FORMAL_JOBS ?= $(shell nproc)

# Editor buffer bounds, from a proof file of their own
EDITOR_SBY := dv/formal/cal_editor_formal.sby
EDITOR_PREFIX := $(FORMAL_OUT)/{task}/cal_editor_formal
EDITOR_TASKS := punt events reach

# Resolver transaction rules and protection select, from a third proof file
NHR_SBY := dv/formal/cal_nhr_formal.sby
NHR_PREFIX := $(FORMAL_OUT)/{task}/cal_nhr_formal

# Punt queue placement rules and rows per frame, from a fourth proof file
PUNT_SBY := dv/formal/cal_punt_formal.sby
PUNT_PREFIX := $(FORMAL_OUT)/{task}/cal_punt_formal
PUNT_TASKS := place place_full place_reach

# $(call formal_prefix,PREFIX,TASK) is the prefix sby takes for one task. Tasks of one proof file
# that start together must not share sby's status database, which breaks with a disk I/O error.
formal_prefix = $(subst {task},$(2),$(1))
NHR_TASKS := nhr_drain nhr_bound nhr_prot nhr_atomic
NHR_MANUAL := nhr_reach

# Every task runs as its own sby call, at most FORMAL_JOBS at a time and the longest first. One sby
# call for many tasks shares its process slots among them, and a task's timeout then also counts
# the time it waits for a slot.
FORMAL_RUNS := engine-order engine-atomic engine-content engine-commit nhr-nhr_atomic editor-punt \
  nhr-nhr_bound editor-events nhr-nhr_prot nhr-nhr_drain editor-reach engine-fifo engine-progress \
  engine-ops punt-place_full punt-place punt-place_reach

.PHONY: formal formal-runs $(addprefix formal-run-,$(FORMAL_RUNS))
.PHONY: $(addprefix formal-,$(FORMAL_TASKS) $(FORMAL_MANUAL) $(NHR_TASKS) $(NHR_MANUAL))

formal:
	@rm -rf $(addprefix $(FORMAL_OUT)/,$(FORMAL_TASKS) $(EDITOR_TASKS) $(NHR_TASKS) $(PUNT_TASKS))
	@mkdir -p $(FORMAL_OUT)
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) formal-runs || true
	@status=0; \
	$(PYTHON) dv/formal/formal_summary.py --prefix '$(FORMAL_PREFIX)' $(FORMAL_TASKS) || status=1; \
	$(PYTHON) dv/formal/formal_summary.py --prefix '$(EDITOR_PREFIX)' $(EDITOR_TASKS) || status=1; \
	$(PYTHON) dv/formal/formal_summary.py --prefix '$(NHR_PREFIX)' $(NHR_TASKS) || status=1; \
	$(PYTHON) dv/formal/formal_summary.py --prefix '$(PUNT_PREFIX)' $(PUNT_TASKS) || status=1; \
	exit $$status

formal-runs: $(addprefix formal-run-,$(FORMAL_RUNS))

$(addprefix formal-run-engine-,$(FORMAL_TASKS)): formal-run-engine-%:
	@mkdir -p $(FORMAL_OUT)/$*
	@$(SBY) -f --prefix $(call formal_prefix,$(FORMAL_PREFIX),$*) $(FORMAL_SBY) $* >$(FORMAL_OUT)/sby-$*.log 2>&1 || true

$(addprefix formal-run-editor-,$(EDITOR_TASKS)): formal-run-editor-%:
	@mkdir -p $(FORMAL_OUT)/$*
	@$(SBY) -f --prefix $(call formal_prefix,$(EDITOR_PREFIX),$*) $(EDITOR_SBY) $* >$(FORMAL_OUT)/sby-editor-$*.log 2>&1 || true

$(addprefix formal-run-nhr-,$(NHR_TASKS)): formal-run-nhr-%:
	@mkdir -p $(FORMAL_OUT)/$*
	@$(SBY) -f --prefix $(call formal_prefix,$(NHR_PREFIX),$*) $(NHR_SBY) $* >$(FORMAL_OUT)/sby-$*.log 2>&1 || true

$(addprefix formal-run-punt-,$(PUNT_TASKS)): formal-run-punt-%:
	@mkdir -p $(FORMAL_OUT)/$*
	@$(SBY) -f --prefix $(call formal_prefix,$(PUNT_PREFIX),$*) $(PUNT_SBY) $* >$(FORMAL_OUT)/sby-punt-$*.log 2>&1 || true

# One task alone, for debugging, or a task outside CI
$(addprefix formal-,$(FORMAL_TASKS) $(FORMAL_MANUAL)): formal-%:
	@rm -rf $(FORMAL_OUT)/$*
	@mkdir -p $(FORMAL_OUT)/$*
	@$(SBY) -f --prefix $(call formal_prefix,$(FORMAL_PREFIX),$*) $(FORMAL_SBY) $* >$(FORMAL_OUT)/sby-$*.log 2>&1 || true
	@$(PYTHON) dv/formal/formal_summary.py --prefix '$(FORMAL_PREFIX)' $*

$(addprefix formal-,$(NHR_TASKS) $(NHR_MANUAL)): formal-%:
	@rm -rf $(FORMAL_OUT)/$*
	@mkdir -p $(FORMAL_OUT)/$*
	@$(SBY) -f --prefix $(call formal_prefix,$(NHR_PREFIX),$*) $(NHR_SBY) $* >$(FORMAL_OUT)/sby-$*.log 2>&1 || true
	@$(PYTHON) dv/formal/formal_summary.py --prefix '$(NHR_PREFIX)' $*

# Editor buffer bounds alone
.PHONY: formal-editor
formal-editor:
	@rm -rf $(addprefix $(FORMAL_OUT)/,$(EDITOR_TASKS)) && mkdir -p $(FORMAL_OUT)
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-run-editor-,$(EDITOR_TASKS)) || true
	@$(PYTHON) dv/formal/formal_summary.py --prefix '$(EDITOR_PREFIX)' $(EDITOR_TASKS)

# Resolver proofs alone
.PHONY: formal-nhr
formal-nhr:
	@rm -rf $(addprefix $(FORMAL_OUT)/,$(NHR_TASKS)) && mkdir -p $(FORMAL_OUT)
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-run-nhr-,$(NHR_TASKS)) || true
	@$(PYTHON) dv/formal/formal_summary.py --prefix '$(NHR_PREFIX)' $(NHR_TASKS)

# Punt queue placement proofs alone
.PHONY: formal-punt
formal-punt:
	@rm -rf $(addprefix $(FORMAL_OUT)/,$(PUNT_TASKS)) && mkdir -p $(FORMAL_OUT)
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-run-punt-,$(PUNT_TASKS)) || true
	@$(PYTHON) dv/formal/formal_summary.py --prefix '$(PUNT_PREFIX)' $(PUNT_TASKS)
