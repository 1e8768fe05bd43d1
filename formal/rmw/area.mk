# hazard table proof: make formal-rmw

# The table size is a localparam of the shared include, so the proof takes a copy of it cut
# down to 4 entries.
RMW_FV_OUT := $(BUILD)/formal/rmw
RMW_FV_INC := $(BUILD)/formal/rmw-include

FORMAL_TARGETS += formal-rmw
.PHONY: formal-rmw

$(RMW_FV_INC)/sk_params.vh: $(RTL)/include/sk_params.vh
	@mkdir -p $(dir $@)
	sed -e 's/^localparam HAZ_N *= 16;/localparam HAZ_N = 4;/' \
	    -e 's/^localparam HAZ_W *= 4;/localparam HAZ_W = 2;/' $< > $@
	@test $$(grep -cE '^localparam (HAZ_N = 4|HAZ_W = 2);' $@) -eq 2 || \
	  { echo "$@: table size not found in $<"; rm -f $@; exit 1; }

formal-rmw: $(RMW_FV_INC)/sk_params.vh
	@mkdir -p $(RMW_FV_OUT)
	@pass=0; fail=0; \
	for t in lock resp cover; do \
	  start=$$(date +%s); \
	  if (cd formal/rmw && FV_RTL=$(abspath $(RTL)) FV_PARAMS=$(abspath $(RMW_FV_INC))/sk_params.vh \
	        sby -f -d $(abspath $(RMW_FV_OUT))/$$t rmw.sby $$t) > $(RMW_FV_OUT)/$$t.log 2>&1 \
	     && grep -q "DONE (PASS" $(RMW_FV_OUT)/$$t.log; then \
	    pass=$$((pass+1)); echo "formal-rmw $$t: pass in $$(( $$(date +%s) - start )) s"; \
	  else \
	    fail=$$((fail+1)); grep -E "Assert failed|Unreached|DONE" $(RMW_FV_OUT)/$$t.log | tail -n 5; \
	    echo "formal-rmw $$t: FAIL, later tasks not run"; break; \
	  fi; \
	done; \
	echo "formal-rmw: $$pass passed, $$fail failed"; \
	test $$fail -eq 0
