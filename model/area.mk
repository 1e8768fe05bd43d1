# ordering models, run outside ci with `make model`
RUMUR         ?= rumur
MODEL_CC      ?= cc
MODEL_CFLAGS  := -O2 -mcx16
MODEL_LIBS    := -lpthread
MODEL_LIMIT   := 300
MODEL_THREADS ?= 2
MODEL_SRC     := model
MODEL_BUILD   := build/model

# run name, model file, constant overrides (KEY=VALUE joined by commas) or -, deadlock mode,
# expected failure text or - for a clean pass. The search runs on several threads, so where a
# switched-off rule breaks two invariants either may be reported first, and the text lists both
# separated by +. The repair runs use smaller configurations, which keep each run within the limit
MODEL_RUNS := \
  pipe:ordering_pipe:-:off:- \
  pipe_repair:ordering_pipe:REPAIR=true,WIN=1:off:- \
  msgs:ordering_msgs:-:stuck:- \
  msgs_repair:ordering_msgs:REPAIR=true,INJECT=false:stuck:- \
  msgs_repair_two_spares:ordering_msgs:REPAIR=true,INJECT=false,SPARES=2,HARD_FAULTS=false:stuck:- \
  pipe_no_starve_rule:ordering_pipe:ANTI_STARVE=false:off:read_under_partial_writes_waits \
  pipe_no_partial_wait:ordering_pipe:PARTIAL_WAITS=false:off:write_of_the_stream_lands \
  pipe_no_handoff_hold:ordering_pipe:HANDOFF_HOLDS=false:off:younger_write_of_the_stream_lands_first \
  pipe_repair_no_lock:ordering_pipe:REPAIR=true,WIN=1,REPAIR_LOCKS=false:off:install_loses_the_tracked_write+read_after_B_misses_the_write \
  pipe_repair_entry_at_lock:ordering_pipe:REPAIR=true,WIN=1,INSTALL_AT_WRITE=false:off:read_after_B_misses_the_write+install_loses_the_tracked_write \
  msgs_intake_any_state:ordering_msgs:INTAKE_RUNNING_ONLY=false:stuck:table_holds_only_a_running \
  msgs_short_drain:ordering_msgs:DRAIN_WAITS_LANES=false:stuck:stopped_bank_has_no_queued_write-back \
  msgs_accept_in_pass:ordering_msgs:DENY_UNFINISHED_PASS=false:stuck:stopped_bank_has_finished_its_fill+table_holds_only_a_running_or_draining_bank \
  msgs_no_qactive_deny:ordering_msgs:DENY_QACTIVE=false:stuck:partial_write_pending_when_qacceptn_falls \
  msgs_no_fault_deny:ordering_msgs:DENY_STORED_FAULT=false:stuck:stopped_bank_has_no_waiting_stored_fault \
  msgs_no_withdrawal:ordering_msgs:WITHDRAW_IN_DRAIN=false:stuck:response_to_a_withdrawn_request \
  msgs_repair_no_lock:ordering_msgs:REPAIR=true,INJECT=false,REPAIR_LOCKS=false:stuck:install_loses_the_tracked_write+read_after_B_misses_the_write+tracked_write_visible_once_drained \
  msgs_repair_entry_after_release:ordering_msgs:REPAIR=true,INJECT=false,INSTALL_AT_WRITE=false:stuck:read_after_B_misses_the_write+tracked_write_visible_once_drained \
  msgs_repair_no_deny:ordering_msgs:REPAIR=true,INJECT=false,DENY_REPAIR=false:stuck:repair_pending_or_in_flight_when_qacceptn_falls+stopped_bank_has_no_automatic_repair_held \
  msgs_repair_held_not_work:ordering_msgs:REPAIR=true,INJECT=false,HELD_IS_WORK=false:stuck:stopped_bank_has_no_automatic_repair_held \
  msgs_repair_no_reserve:ordering_msgs:REPAIR=true,INJECT=false,RESERVE_AT_ACCEPT=false:stuck:spare_given_to_two_words \
  msgs_two_spares_no_reserve:ordering_msgs:REPAIR=true,INJECT=false,SPARES=2,HARD_FAULTS=false,RESERVE_AT_ACCEPT=false:stuck:word_valid_in_one_remap_entry_at_most+spare_given_to_two_words

.PHONY: model
model:
	@mkdir -p $(MODEL_BUILD)
	@status=0; \
	for run in $(MODEL_RUNS); do \
	  name=$$(echo $$run | cut -d: -f1); \
	  src=$$(echo $$run | cut -d: -f2); \
	  over=$$(echo $$run | cut -d: -f3); \
	  dead=$$(echo $$run | cut -d: -f4); \
	  expect=$$(echo $$run | cut -d: -f5 | tr '_+' ' |'); \
	  base=$(MODEL_BUILD)/$$name; \
	  cp $(MODEL_SRC)/$$src.m $$base.m; \
	  missing=; \
	  if [ "$$over" != "-" ]; then \
	    for pair in $$(echo $$over | tr ',' ' '); do \
	      key=$${pair%%=*}; value=$${pair#*=}; \
	      sed -i "s/^  $$key: .*;/  $$key: $$value;/" $$base.m; \
	      grep -q "^  $$key: $$value;" $$base.m || missing="$$missing $$key"; \
	    done; \
	  fi; \
	  if [ -n "$$missing" ]; then echo "$$name: no constant$$missing"; status=1; continue; fi; \
	  $(RUMUR) --threads $(MODEL_THREADS) --quiet --deadlock-detection $$dead --counterexample-trace diff \
	    --colour off $$base.m --output $$base.c || { echo "$$name: rumur failed"; status=1; continue; }; \
	  $(MODEL_CC) $(MODEL_CFLAGS) -o $$base $$base.c $(MODEL_LIBS) || { echo "$$name: compile failed"; status=1; continue; }; \
	  start=$$(date +%s); \
	  timeout $(MODEL_LIMIT) $$base > $$base.log 2>&1; rc=$$?; \
	  secs=$$(( $$(date +%s) - start )); \
	  states=$$(grep -o '[0-9]* states, [0-9]* rules fired' $$base.log | tail -1); \
	  if [ $$rc -eq 124 ]; then \
	    echo "$$name: FAIL, over $(MODEL_LIMIT) s"; status=1; \
	  elif [ "$$expect" = "-" ]; then \
	    if [ $$rc -eq 0 ] && grep -q 'No error found' $$base.log; then \
	      echo "$$name: pass, $$states, $$secs s"; \
	    else \
	      echo "$$name: FAIL, see $$base.log"; grep -m1 -E 'failed|deadlock' $$base.log; status=1; \
	    fi; \
	  else \
	    if [ $$rc -eq 1 ] && grep -qE "$$expect" $$base.log; then \
	      echo "$$name: counterexample as expected ($$expect...), $$secs s"; \
	    else \
	      echo "$$name: FAIL, expected counterexample missing, see $$base.log"; status=1; \
	    fi; \
	  fi; \
	done; \
	exit $$status
