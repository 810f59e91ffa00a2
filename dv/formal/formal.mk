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

.PHONY: formal $(addprefix formal-,$(FORMAL_TASKS) $(FORMAL_MANUAL))

formal:
	@rm -rf $(addprefix $(FORMAL_PREFIX)_,$(FORMAL_TASKS))
	@mkdir -p $(FORMAL_OUT)
	@$(SBY) -f -j $(FORMAL_JOBS) --prefix $(FORMAL_PREFIX) $(FORMAL_SBY) $(FORMAL_TASKS) \
	  >$(FORMAL_OUT)/sby.log 2>&1 || true
	@$(PYTHON) dv/formal/formal_summary.py --prefix $(FORMAL_PREFIX) $(FORMAL_TASKS)

# One task alone, for debugging, or a task outside CI
$(addprefix formal-,$(FORMAL_TASKS) $(FORMAL_MANUAL)): formal-%:
	@rm -rf $(FORMAL_PREFIX)_$*
	@mkdir -p $(FORMAL_OUT)
	@$(SBY) -f --prefix $(FORMAL_PREFIX) $(FORMAL_SBY) $* >$(FORMAL_OUT)/sby-$*.log 2>&1 || true
	@$(PYTHON) dv/formal/formal_summary.py --prefix $(FORMAL_PREFIX) $*

# Editor buffer bounds, from a proof file of their own
EDITOR_PREFIX := $(FORMAL_OUT)/cal_editor_formal
EDITOR_TASKS := punt events reach
formal: formal-editor
.PHONY: formal-editor
formal-editor:
	@rm -rf $(addprefix $(EDITOR_PREFIX)_,$(EDITOR_TASKS)) && mkdir -p $(FORMAL_OUT)
	@$(SBY) -f -j $(FORMAL_JOBS) --prefix $(EDITOR_PREFIX) dv/formal/cal_editor_formal.sby \
	  $(EDITOR_TASKS) >$(FORMAL_OUT)/sby-editor.log 2>&1 || true
	@$(PYTHON) dv/formal/formal_summary.py --prefix $(EDITOR_PREFIX) $(EDITOR_TASKS)
