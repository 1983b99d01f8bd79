# ============================================================================
# fence.mk : rejected cut-through frames over accepted bytes
# ============================================================================

# A rejected frame of an open sequence after another sequence's accepted
# bytes: too long, past the buffer, bad CRC
FENCE_TESTS := fence_reject_over_accepted

TESTS += $(addprefix top_,$(FENCE_TESTS))

$(foreach t,$(FENCE_TESTS),$(eval top_$(t)_MODEL := top)$(eval top_$(t)_ARGS := +test=$(t)))
