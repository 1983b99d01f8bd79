# ============================================================================
# order.mk : held and cut-through frames written out of order
# ============================================================================

# Cut-through latency behind held frames of every kind, behind the held
# first frame of their own sequence and over long streams, completion
# entries of mixed held, cut-through and ring traffic (directed, and random
# with failed bursts, rejected frames and ABTS frames, on three seeds, with
# AXI backpressure and on a stalled completion ring),
# WRITE_ERROR of held and cut-through bursts, a close, abort or termination
# of an exchange with a held frame, long streams behind held frames, ring
# slots among data frames, a rejected cut-through frame over the bytes of an
# accepted held frame, and accepted frames of two sequences of one exchange
# over the same bytes
ORDER_TESTS := order_latency_held_other order_latency_held_two order_latency_held_own \
               order_latency_stream \
               order_completions order_completions_random order_write_error \
               order_stop_held order_stream_held order_ring_mix order_overlap

TESTS += $(addprefix top_,$(ORDER_TESTS)) top_order_completions_random_seed2 \
         top_order_completions_random_backpressure top_order_completions_random_cpl_stall

$(foreach t,$(ORDER_TESTS),$(eval top_$(t)_MODEL := top)$(eval top_$(t)_ARGS := +test=$(t)))

top_order_completions_random_seed2_MODEL := top
top_order_completions_random_seed2_ARGS  := +test=order_completions_random
top_order_completions_random_seed2_SEED  := 2

# The random mix with every AXI channel held back a quarter of the time
top_order_completions_random_backpressure_MODEL := top
top_order_completions_random_backpressure_ARGS  := +test=order_completions_random \
                                                   +order_backpressure=25
top_order_completions_random_backpressure_SEED  := 3

# The random mix on a 16-entry completion ring that software leaves unread
# for 300 to 1,500 cycles at a time
top_order_completions_random_cpl_stall_MODEL := top
top_order_completions_random_cpl_stall_ARGS  := +test=order_completions_random +order_cpl_stall
top_order_completions_random_cpl_stall_SEED  := 4

# The smallest build, whose frames are eight beats
ORDER_MIN_TESTS := order_completions_random order_stop_held order_stream_held

TESTS += $(addprefix top_min_,$(ORDER_MIN_TESTS))

$(foreach t,$(ORDER_MIN_TESTS),$(eval top_min_$(t)_MODEL := top_min)$(eval top_min_$(t)_ARGS := +test=$(t)))
