# whole-design bounded proof at the smallest build: make formal-top

.PHONY: formal-top
FORMAL_TARGETS += formal-top

formal-top: $(BUILD)/formal/rtl/.done
	@$(call fv_prove,formal/top/top.sby,bmc,formal-top)
