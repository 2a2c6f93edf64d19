# FORMAL PROOFS
# Each task runs under the time limit in its .sby file. A task passes only when its status
# file reads PASS, so a failure, time-out, undecided induction, missing tool or missing
# status fails the target.

SBY          ?= sby
FORMAL_BUILD ?= $(BUILD)/formal
FORMAL_JOBS  ?= $(JOBS)

# proof folder, .sby file and task
# The longest tasks come first, so that they start before the short ones fill the cores.
FORMAL_TASKS := \
  coh/coh.sby:bmc4 \
  coh/coh.sby:bmc \
  coh/coh_order.sby:order2 \
  coh/coh_order.sby:order4 \
  tracker/tracker.sby:prove \
  dedupe/dedupe.sby:prove \
  cache_tags/cache_tags.sby:prove \
  cache_tags/cache_tags.sby:cover \
  fifo/fifo.sby:depth2 \
  fifo/fifo.sby:depth3 \
  fifo/fifo.sby:depth4 \
  fifo/fifo.sby:depth8 \
  credit_cnt/credit_cnt.sby:init4 \
  credit_cnt/credit_cnt.sby:init8 \
  credit_cnt/credit_cnt.sby:init2_max4

.PHONY: formal

# At most FORMAL_JOBS tasks run at once, each in its own work folder, because the time limit
# of a task is wall-clock time.
formal:
	mkdir -p $(FORMAL_BUILD)
	@printf '%s\n' $(FORMAL_TASKS) | xargs -P $(FORMAL_JOBS) -I '{}' sh -c ' \
	  item={}; file=$${item%%:*}; task=$${item#*:}; \
	  name=$$(basename $$file .sby)_$$task; \
	  work=$(abspath $(FORMAL_BUILD))/$$name; \
	  rm -rf $$work; \
	  cd formal/$$(dirname $$file) && $(SBY) -f -d $$work $$(basename $$file) $$task \
	    > $(abspath $(FORMAL_BUILD))/$$name.out 2>&1' || true; \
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
