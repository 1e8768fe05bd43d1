# lane comparator proof: make formal-deccmp, formal-deccmp-cover

# The comparator is proved with the shipped stage count at 8 data bits, every copy output free.
# The proof is unbounded by k-induction, whose depth must pass the lane latency (LANE_LAT).
.PHONY: formal-deccmp formal-deccmp-cover
FORMAL_TARGETS += formal-deccmp formal-deccmp-cover

formal-deccmp: $(BUILD)/formal/rtl/.done
	@$(call fv_prove,formal/deccmp/deccmp.sby,prove,formal-deccmp)

formal-deccmp-cover: $(BUILD)/formal/rtl/.done
	@$(call fv_prove,formal/deccmp/deccmp.sby,cover,formal-deccmp-cover)
