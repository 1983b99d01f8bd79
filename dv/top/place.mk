# ============================================================================
# place.mk : placement quiesce, cut-through latency and rate under timeouts
# ============================================================================

# top_quiesce_* stop an exchange (close, abort, re-login of its slot) across
# a cut-through frame, at full rate and with the payload held by the MAC.
# top_latency_held_first, top_latency_held_far and top_latency_sizes time
# cut-through frames, and top_rate_timeouts measures the receive rate while
# 1,020 sequences time out.
PLACE_TESTS := quiesce_close quiesce_abort quiesce_terminate quiesce_held \
               latency_held_first latency_held_far latency_sizes rate_timeouts

TESTS += $(addprefix top_,$(PLACE_TESTS))

$(foreach t,$(PLACE_TESTS),$(eval top_$(t)_MODEL := top)$(eval top_$(t)_ARGS := +test=$(t)))

# The held variant on the smallest build, whose frames are eight beats
TESTS += top_min_quiesce_held

top_min_quiesce_held_MODEL := top_min
top_min_quiesce_held_ARGS  := +test=quiesce_held
