# ============================================================================
# heldshort.mk : latency of short frames held for their CRC
# ============================================================================

# Frames of 64 to 960 bytes held until their CRC result, alone and in runs
# of three, with write responses after 4 cycles and after 4 to 128 cycles.
HELDSHORT_TESTS := latency_held_short

TESTS += $(addprefix top_,$(HELDSHORT_TESTS))

$(foreach t,$(HELDSHORT_TESTS),$(eval top_$(t)_MODEL := top)$(eval top_$(t)_ARGS := +test=$(t)))
