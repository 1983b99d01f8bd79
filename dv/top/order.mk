# ============================================================================
# order.mk : held and cut-through frames written out of order
# ============================================================================

# Cut-through latency behind one and two held frames of other exchanges,
# completion order and results of mixed held, cut-through and ring traffic
# (directed, and random on two seeds), write errors on held and cut-through
# bursts, a close, abort or termination of an exchange with a held frame, a
# long stream behind a held frame, and ring slots among data frames
ORDER_TESTS := order_latency_held_other order_latency_held_two order_completions \
               order_completions_random order_write_error order_stop_held \
               order_stream_held order_ring_mix

TESTS += $(addprefix top_,$(ORDER_TESTS)) top_order_completions_random_seed2

$(foreach t,$(ORDER_TESTS),$(eval top_$(t)_MODEL := top)$(eval top_$(t)_ARGS := +test=$(t)))

top_order_completions_random_seed2_MODEL := top
top_order_completions_random_seed2_ARGS  := +test=order_completions_random
top_order_completions_random_seed2_SEED  := 2
