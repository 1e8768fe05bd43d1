# bank lookup and install proof: make formal-bank
BANK_FV_OUT := $(BUILD)/formal/bank

FORMAL_TARGETS += formal-bank
.PHONY: formal-bank

formal-bank:
	@mkdir -p $(BANK_FV_OUT)
	@pass=0; fail=0; \
	for t in prove cover; do \
	  start=$$(date +%s); \
	  if (cd formal/bank && FV_RTL=$(abspath $(RTL)) \
	        sby -f -d $(abspath $(BANK_FV_OUT))/$$t bank.sby $$t) > $(BANK_FV_OUT)/$$t.log 2>&1 \
	     && grep -q "DONE (PASS" $(BANK_FV_OUT)/$$t.log; then \
	    pass=$$((pass+1)); echo "formal-bank $$t: pass in $$(( $$(date +%s) - start )) s"; \
	  else \
	    fail=$$((fail+1)); grep -E "Assert failed|Unreached|DONE" $(BANK_FV_OUT)/$$t.log | tail -n 5; \
	    echo "formal-bank $$t: FAIL, later tasks not run"; break; \
	  fi; \
	done; \
	echo "formal-bank: $$pass passed, $$fail failed"; \
	test $$fail -eq 0
