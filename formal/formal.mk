# FORMAL PROOFS
# Each task runs under the time limit in its .sby file. A task passes only when its status
# file reads PASS, so a failure, time-out, undecided induction, missing tool or missing
# status fails the target.

SBY          ?= sby
FORMAL_BUILD ?= $(BUILD)/formal
FORMAL_JOBS  ?= $(JOBS)

# TASK LIST
# Every task of every .sby file under formal/ runs, the longest time limit first, so that
# the long proofs start before the short ones fill the slots. The list is read from sby
# when the target runs, and FORMAL_TASKS on the command line replaces it. A .sby file
# that sby cannot list, or that has no [tasks] section, gets a task that fails.
# Kept out: the bmc tasks of dedupe and tracker run the wrapper of the unbounded prove task
# of their file to a fixed depth (dedupe bmc takes about 900 s), and the tracker cover task
# is run by hand.
FORMAL_EXCLUDED := \
  dedupe/dedupe.sby:bmc \
  tracker/tracker.sby:bmc \
  tracker/tracker.sby:cover

FORMAL_FOUND = $(shell cd formal && for file in */*.sby; do \
    tasks=$$($(SBY) --dumptasks $$file 2>/dev/null) || tasks=; \
    for task in $${tasks:-no_task_list}; do \
      limit=$$(sed -n "s/^$$task: *timeout *//p" $$file | head -n 1); \
      limit=$${limit:-$$(sed -n 's/^timeout *//p' $$file | head -n 1)}; \
      echo "$${limit:-100000} $$file:$$task"; \
    done; \
  done | sort -k1,1nr -k2,2 | cut -d' ' -f2)
FORMAL_TASKS = $(filter-out $(FORMAL_EXCLUDED),$(FORMAL_FOUND))

.PHONY: formal formal-tasks

# RUNNING
# Each task is a target of a sub-make, so that at most FORMAL_JOBS run at once, or, under a
# parallel make, so that they draw on its jobs beside the other targets. The limit of a task
# is wall-clock time, so the tasks must not share a core more than a make job would.
FORMAL_PARALLEL = $(if $(filter --jobserver-auth=%,$(MAKEFLAGS)),,-j$(FORMAL_JOBS))

formal:
	mkdir -p $(FORMAL_BUILD)
	@printf '%s\n' $(FORMAL_TASKS) > $(FORMAL_BUILD)/tasks.txt
	@grep -q . $(FORMAL_BUILD)/tasks.txt || { echo "make formal: no proof task found"; exit 1; }
	@+$(MAKE) --no-print-directory -k $(FORMAL_PARALLEL) formal-tasks \
	  FORMAL_RUN="$$(tr ':' '@' < $(FORMAL_BUILD)/tasks.txt)" || true
	@fail=0; \
	for item in $$(cat $(FORMAL_BUILD)/tasks.txt); do \
	  file=$${item%%:*}; task=$${item#*:}; \
	  name=$$(basename $$file .sby)_$$task; \
	  work=$(abspath $(FORMAL_BUILD))/$$name; \
	  status=$$(cut -d' ' -f1 $$work/status 2>/dev/null); \
	  seconds=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $$work/logfile.txt 2>/dev/null | tail -n 1); \
	  printf '%-24s %-8s %6s s\n' $$name "$${status:-MISSING}" "$${seconds:-?}"; \
	  if [ "$$status" != PASS ]; then fail=1; fi; \
	done; \
	if [ $$fail -ne 0 ]; then echo "make formal: FAIL"; else echo "make formal: PASS"; fi; \
	exit $$fail

formal-tasks: $(addprefix formal-task/,$(FORMAL_RUN))

formal-task/%:
	@item='$*'; file=$${item%%@*}; task=$${item#*@}; \
	name=$$(basename $$file .sby)_$$task; \
	work=$(abspath $(FORMAL_BUILD))/$$name; \
	rm -rf $$work; \
	cd formal/$$(dirname $$file) && $(SBY) -f -d $$work $$(basename $$file) $$task \
	  > $(abspath $(FORMAL_BUILD))/$$name.out 2>&1
