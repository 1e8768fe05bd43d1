# reorder buffer proof: make formal-rob

# The slot count and the decoder latency are localparams of the shared includes, so the proof
# takes copies of them cut down to 8 slots and a 3-cycle full path.
ROB_FV_OUT := $(BUILD)/formal/rob
ROB_FV_INC := $(BUILD)/formal/rob-include

FORMAL_TARGETS += formal-rob
.PHONY: formal-rob

$(ROB_FV_INC)/sk_params.vh: $(RTL)/include/sk_params.vh
	@mkdir -p $(dir $@)
	sed -e 's/^localparam ROB_N *= 64;/localparam ROB_N = 8;/' \
	    -e 's/^localparam ROB_W *= 6;/localparam ROB_W = 3;/' $< > $@
	@test $$(grep -cE '^localparam (ROB_N = 8|ROB_W = 3);' $@) -eq 2 || \
	  { echo "$@: slot count not found in $<"; rm -f $@; exit 1; }

$(ROB_FV_INC)/sk_bch_stages.vh: $(RTL)/include/sk_bch_stages.vh
	@mkdir -p $(dir $@)
	sed -e 's/^localparam BCH_DEC_LAT = BCH_ST_DECIDE;/localparam BCH_DEC_LAT = 3;/' $< > $@
	@grep -q '^localparam BCH_DEC_LAT = 3;' $@ || \
	  { echo "$@: decoder latency not found in $<"; rm -f $@; exit 1; }

formal-rob: $(ROB_FV_INC)/sk_params.vh $(ROB_FV_INC)/sk_bch_stages.vh
	@mkdir -p $(ROB_FV_OUT)
	@pass=0; fail=0; \
	for t in prove cover; do \
	  start=$$(date +%s); \
	  if (cd formal/rob && FV_RTL=$(abspath $(RTL)) FV_PARAMS=$(abspath $(ROB_FV_INC))/sk_params.vh \
	        FV_STAGES=$(abspath $(ROB_FV_INC))/sk_bch_stages.vh \
	        sby -f -d $(abspath $(ROB_FV_OUT))/$$t rob.sby $$t) > $(ROB_FV_OUT)/$$t.log 2>&1 \
	     && grep -q "DONE (PASS" $(ROB_FV_OUT)/$$t.log; then \
	    pass=$$((pass+1)); echo "formal-rob $$t: pass in $$(( $$(date +%s) - start )) s"; \
	  else \
	    fail=$$((fail+1)); grep -E "Assert failed|Unreached|DONE" $(ROB_FV_OUT)/$$t.log | tail -n 5; \
	    echo "formal-rob $$t: FAIL, later tasks not run"; break; \
	  fi; \
	done; \
	echo "formal-rob: $$pass passed, $$fail failed"; \
	test $$fail -eq 0
