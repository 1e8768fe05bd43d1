# whole-design proofs at the smallest build: make formal-top, formal-top-cover, formal-top-single,
# formal-top-deep

# Only formal-top runs in make formal. The other three run for longer than the CI budget allows.
.PHONY: formal-top formal-top-cover formal-top-single formal-top-deep
FORMAL_TARGETS += formal-top

formal-top: $(BUILD)/formal/rtl/.done
	@$(call fv_prove,formal/top/top.sby,bmc,formal-top)

# shortest trace to a read whose R follows the B of a write to the same word
formal-top-cover: $(BUILD)/formal/rtl/.done
	@$(call fv_prove,formal/top/top.sby,cover,formal-top-cover)
	@grep "Reached cover statement" $(FV_OUT)/formal-top-cover.log | tail -n 1

formal-top-single: $(BUILD)/formal/rtl/.done
	@$(call fv_prove,formal/top/top.sby,single,formal-top-single)

formal-top-deep: $(BUILD)/formal/rtl/.done
	@$(call fv_prove,formal/top/top.sby,deep,formal-top-deep)
