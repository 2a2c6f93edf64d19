# FORMAL PROOFS
# Each task runs alone under the time limit in its .sby file. A task passes only when its
# status file reads PASS, so a failure, time-out, undecided induction, missing tool or
# missing status fails the target.

SBY          ?= sby
FORMAL_BUILD ?= $(BUILD)/formal

# proof folder, .sby file and task
FORMAL_TASKS := \
  fifo/fifo.sby:depth2 \
  fifo/fifo.sby:depth3 \
  fifo/fifo.sby:depth4 \
  fifo/fifo.sby:depth8 \
  credit_cnt/credit_cnt.sby:init4 \
  credit_cnt/credit_cnt.sby:init8 \
  credit_cnt/credit_cnt.sby:init2_max4 \
  dedupe/dedupe.sby:prove \
  coh/coh.sby:bmc \
  coh/coh.sby:bmc4 \
  cache_tags/cache_tags.sby:prove \
  cache_tags/cache_tags.sby:cover \
  tracker/tracker.sby:prove

.PHONY: formal

# Tasks run side by side, each in its own work folder, and are reported together.
formal:
	mkdir -p $(FORMAL_BUILD)
	@for item in $(FORMAL_TASKS); do \
	  file=$${item%%:*}; task=$${item#*:}; \
	  name=$$(basename $$file .sby)_$$task; \
	  work=$(abspath $(FORMAL_BUILD))/$$name; \
	  rm -rf $$work; \
	  (cd formal/$$(dirname $$file) && $(SBY) -f -d $$work $$(basename $$file) $$task \
	    > $(abspath $(FORMAL_BUILD))/$$name.out 2>&1) & \
	done; \
	wait; \
	fail=0; \
	for item in $(FORMAL_TASKS); do \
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
