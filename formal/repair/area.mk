# repair unit proofs: make formal-repair (prove, wide and cover), make formal-repair-ports4

# Every property compares the unit's ports with the shadow of the request path that the bound
# checker also uses, built from the ports alone. The pending set's size is a localparam of the
# shared include, so the proofs take copies of it cut down to fewer entries than the build has
# spares, so that a full set is reachable: 3 for the unbounded proofs at 2 banks and 4 for the
# bounded one at 4 banks.
#
# The wide task is bounded at depth 13. A hard fault in the first cycle after reset that waits
# the full 2 x LANES cycles at its holder (LANES = 3) is checked in cycle 9, is pending and
# offered in cycle 10, and a repair retired by the intake in the cycle after the hand-off shows
# its result in cycle 12, so depth 13 holds the longest path from an event to its result. PDR
# at 4 banks was still open after 30 minutes.
REPAIR_FV_OUT := $(BUILD)/formal/repair
REPAIR_FV_INC := $(BUILD)/formal/repair-include
REPAIR_FV_PARAMS := $(REPAIR_FV_INC)/pend3/sk_params.vh $(REPAIR_FV_INC)/pend4/sk_params.vh

# The prove and wide tasks take several minutes each, so they lead the list and a parallel
# make starts them side by side. The four-port proof runs outside make formal.
FORMAL_TARGETS := formal-repair-prove formal-repair-wide $(FORMAL_TARGETS) formal-repair-cover
.PHONY: formal-repair formal-repair-prove formal-repair-wide formal-repair-cover
.PHONY: formal-repair-ports4 formal-repair-prove4 formal-repair-cover4

# one task of repair.sby; only a pass from the tool passes
repair_fv_task = mkdir -p $(REPAIR_FV_OUT); start=$$(date +%s); \
  if (cd formal/repair && FV_RTL=$(abspath $(RTL)) FV_INC=$(abspath $(REPAIR_FV_INC)) \
        FV_DV=$(CURDIR)/dv/checkers \
        sby -f -d $(abspath $(REPAIR_FV_OUT))/$(1) repair.sby $(1)) > $(REPAIR_FV_OUT)/$(1).log 2>&1 \
     && grep -q "DONE (PASS" $(REPAIR_FV_OUT)/$(1).log; then \
    echo "formal-repair $(1): pass in $$(( $$(date +%s) - start )) s"; \
  else \
    grep -E "Assert failed|Unreached|DONE" $(REPAIR_FV_OUT)/$(1).log | tail -n 5; \
    echo "formal-repair $(1): FAIL after $$(( $$(date +%s) - start )) s"; exit 1; \
  fi

$(REPAIR_FV_INC)/pend%/sk_params.vh: $(RTL)/include/sk_params.vh
	@mkdir -p $(dir $@)
	sed -e 's/^localparam REPAIR_PEND_N *= 8;/localparam REPAIR_PEND_N = $*;/' \
	    -e 's/^localparam REPAIR_PEND_W *= 3;/localparam REPAIR_PEND_W = 2;/' $< > $@
	@test $$(grep -cE '^localparam (REPAIR_PEND_N = $*|REPAIR_PEND_W = 2);' $@) -eq 2 || \
	  { echo "$@: pending set size not found in $<"; rm -f $@; exit 1; }

# the tasks in this order stop at the first failure without -j
formal-repair: formal-repair-prove formal-repair-wide formal-repair-cover

# four ports (six lanes), outside make formal
formal-repair-ports4: formal-repair-prove4 formal-repair-cover4

formal-repair-prove formal-repair-wide formal-repair-cover formal-repair-prove4 formal-repair-cover4: \
  formal-repair-%: $(REPAIR_FV_PARAMS)
	@$(call repair_fv_task,$*)
