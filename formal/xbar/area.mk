# crossbar proofs: make formal-xbar-win, formal-xbar

FV_OUT = $(BUILD)/formal
FV_RTL = $(FV_OUT)/rtl

# The formal front end keeps the variables of a static function called in a clocked block as
# registers shared by every call, so the proofs read a copy of the RTL with automatic functions.
# The copy also holds the parameters with a four-entry window, for the unbounded window proof.
$(FV_OUT)/rtl/.done: $(wildcard $(RTL)/*.v $(RTL)/include/*.vh) formal/xbar/area.mk
	@rm -rf $(FV_RTL) && mkdir -p $(FV_RTL)/include
	@for f in $(RTL)/*.v $(RTL)/include/*.vh; do \
	  sed 's/^\(\s*\)function \([[i]\)/\1function automatic \2/' $$f > $(FV_RTL)/$${f#$(RTL)/}; \
	done
	@sed 's/^localparam WIN_N      = 8;/localparam WIN_N      = 4;/; s/^localparam WIN_W      = 3;/localparam WIN_W      = 2;/' \
	  $(RTL)/include/sk_params.vh > $(FV_RTL)/include/sk_params_win4.vh
	@grep -q '^localparam WIN_N      = 4;' $(FV_RTL)/include/sk_params_win4.vh && \
	  grep -q '^localparam WIN_W      = 2;' $(FV_RTL)/include/sk_params_win4.vh || \
	  { echo "ERROR formal: window depth not found in sk_params.vh"; exit 1; }
	@touch $@

# one proof task: $(1) task file, $(2) task, $(3) target. Only a PASS passes; a failed assertion
# prints FAIL, and an undecided, timed-out or broken run prints ERROR.
fv_prove = mkdir -p $(FV_OUT); start=$$(date +%s); \
  sed -e 's\#@RTL@\#$(abspath $(FV_RTL))\#g' -e 's\#@FV@\#$(CURDIR)/$(dir $(1))\#g' \
    -e 's\#@DV@\#$(CURDIR)/dv/checkers\#g' $(1) \
    > $(FV_OUT)/$(3).sby; \
  sby -f -d $(FV_OUT)/$(3) $(FV_OUT)/$(3).sby $(2) > $(FV_OUT)/$(3).log 2>&1; \
  secs=$$(( $$(date +%s) - start )); \
  if grep -q "DONE (PASS" $(FV_OUT)/$(3).log; then \
    echo "$(3): pass in $$secs s"; \
  elif grep -q "DONE (FAIL" $(FV_OUT)/$(3).log; then \
    grep "failed assertion\|counterexample" $(FV_OUT)/$(3).log | head -n 4; \
    echo "FAIL $(3): assertion failed after $$secs s"; exit 1; \
  else \
    grep "DONE\|ERROR" $(FV_OUT)/$(3).log | tail -n 3; \
    echo "ERROR $(3): no verdict after $$secs s"; exit 1; \
  fi

.PHONY: formal-xbar-win formal-xbar-win8 formal-xbar
FORMAL_TARGETS += formal-xbar-win formal-xbar-win8 formal-xbar

formal-xbar-win: $(FV_OUT)/rtl/.done
	@$(call fv_prove,formal/xbar/xbar.sby,win,formal-xbar-win)

formal-xbar-win8: $(FV_OUT)/rtl/.done
	@$(call fv_prove,formal/xbar/xbar.sby,win8,formal-xbar-win8)

formal-xbar: $(FV_OUT)/rtl/.done
	@$(call fv_prove,formal/xbar/xbar.sby,xbar,formal-xbar)
