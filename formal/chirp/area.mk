# chirp window proof: make formal-chirp, formal-chirp-cover

# The window rules and the rise count are proved unbounded by PDR against counts kept from the
# ports, with the level and the configuration free in every cycle and at the full 16-bit widths.
.PHONY: formal-chirp formal-chirp-cover
FORMAL_TARGETS += formal-chirp formal-chirp-cover

formal-chirp: $(BUILD)/formal/rtl/.done
	@$(call fv_prove,formal/chirp/chirp.sby,prove,formal-chirp)

formal-chirp-cover: $(BUILD)/formal/rtl/.done
	@$(call fv_prove,formal/chirp/chirp.sby,cover,formal-chirp-cover)
