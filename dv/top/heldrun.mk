# ============================================================================
# heldrun.mk : runs of held frames and fences below first frames
# ============================================================================

# Cut-through latency behind three held frames in a row, and a rejected
# cut-through frame over bytes that the other sequence of its exchange placed
# below its own first frame
HELDRUN_TESTS := order_latency_held_three fence_below_first

TESTS += $(addprefix top_,$(HELDRUN_TESTS))

$(foreach t,$(HELDRUN_TESTS),$(eval top_$(t)_MODEL := top)$(eval top_$(t)_ARGS := +test=$(t)))
