# FORMAL
# Each task of the proof file runs in its own folder under build/formal. The summary fails the
# target when a task fails, stays undecided, runs out of time or does not run at all.

SBY ?= sby
PYTHON ?= python3
FORMAL_OUT := $(or $(BUILD),build)/formal
FORMAL_SBY := dv/formal/cal_formal.sby
FORMAL_PREFIX := $(FORMAL_OUT)/cal_formal
FORMAL_TASKS := order progress atomic commit ops fifo content
FORMAL_MANUAL := reach
FORMAL_JOBS ?= $(shell nproc)

# Editor buffer bounds, from a proof file of their own
EDITOR_SBY := dv/formal/cal_editor_formal.sby
EDITOR_PREFIX := $(FORMAL_OUT)/cal_editor_formal
EDITOR_TASKS := punt events reach

.PHONY: formal $(addprefix formal-,$(FORMAL_TASKS) $(FORMAL_MANUAL))

# Both proof files run one after the other, and both summaries print before the verdict
formal:
	@rm -rf $(addprefix $(FORMAL_PREFIX)_,$(FORMAL_TASKS)) $(addprefix $(EDITOR_PREFIX)_,$(EDITOR_TASKS))
	@mkdir -p $(FORMAL_OUT)
	@$(SBY) -f -j $(FORMAL_JOBS) --prefix $(FORMAL_PREFIX) $(FORMAL_SBY) $(FORMAL_TASKS) \
	  >$(FORMAL_OUT)/sby.log 2>&1 || true
	@$(SBY) -f -j $(FORMAL_JOBS) --prefix $(EDITOR_PREFIX) $(EDITOR_SBY) $(EDITOR_TASKS) \
	  >$(FORMAL_OUT)/sby-editor.log 2>&1 || true
	@status=0; \
	$(PYTHON) dv/formal/formal_summary.py --prefix $(FORMAL_PREFIX) $(FORMAL_TASKS) || status=1; \
	$(PYTHON) dv/formal/formal_summary.py --prefix $(EDITOR_PREFIX) $(EDITOR_TASKS) || status=1; \
	exit $$status

# One task alone, for debugging, or a task outside CI
$(addprefix formal-,$(FORMAL_TASKS) $(FORMAL_MANUAL)): formal-%:
	@rm -rf $(FORMAL_PREFIX)_$*
	@mkdir -p $(FORMAL_OUT)
	@$(SBY) -f --prefix $(FORMAL_PREFIX) $(FORMAL_SBY) $* >$(FORMAL_OUT)/sby-$*.log 2>&1 || true
	@$(PYTHON) dv/formal/formal_summary.py --prefix $(FORMAL_PREFIX) $*

# Editor buffer bounds alone
.PHONY: formal-editor
formal-editor:
	@rm -rf $(addprefix $(EDITOR_PREFIX)_,$(EDITOR_TASKS)) && mkdir -p $(FORMAL_OUT)
	@$(SBY) -f -j $(FORMAL_JOBS) --prefix $(EDITOR_PREFIX) $(EDITOR_SBY) \
	  $(EDITOR_TASKS) >$(FORMAL_OUT)/sby-editor.log 2>&1 || true
	@$(PYTHON) dv/formal/formal_summary.py --prefix $(EDITOR_PREFIX) $(EDITOR_TASKS)
