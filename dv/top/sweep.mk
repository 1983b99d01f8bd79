# ============================================================================
# sweep.mk : cut-through latency sweeps behind held frames
# ============================================================================

# Four frames behind the held first frame of their sequence: one directed
# case, then every pattern of 0 to 3 idle cycles before frames 2 to 4, every
# held offset modulo 32 in steps of 4 and three write-response settings, at
# 1,700, 1,884 and 2,000 bytes, and in a second test at 1,528, 2,088 and
# 2,112 bytes. Long round-robin streams over four open sequences behind held
# frames of other exchanges, of 2,112 bytes and of 1,000 to 2,112 bytes, and
# behind held frames of the other sequence of their own exchange.
SWEEP_TESTS := order_latency_sweep order_latency_sweep_sizes order_latency_many

TESTS += $(addprefix top_,$(SWEEP_TESTS))

$(foreach t,$(SWEEP_TESTS),$(eval top_$(t)_MODEL := top)$(eval top_$(t)_ARGS := +test=$(t)))
