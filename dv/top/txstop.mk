# ============================================================================
# txstop.mk : transmit stop sweeps and short-frame transmit rate
# ============================================================================

# ---- Transmit stops and rate ----------------------------------------------------
# An abort, ABTS, close or re-login at every frame of a sequence, and the
# transmit rate of 256-byte frames with and without receive traffic
TXSTOP_TESTS := tx_stop_abort_sweep tx_stop_abts_sweep tx_stop_close_sweep \
                tx_stop_relogin_sweep tx_rate_256

TESTS += $(addprefix top_,$(TXSTOP_TESTS))

$(foreach t,$(TXSTOP_TESTS),$(eval top_$(t)_MODEL := top)$(eval top_$(t)_ARGS := +test=$(t)))

# Abort and close sweeps and the 256-byte transmit rate on the smallest
# build, whose frames are 256 bytes
TXSTOP_MIN_TESTS := tx_stop_abort_sweep tx_stop_close_sweep tx_rate_256

TESTS += $(addprefix top_min_,$(TXSTOP_MIN_TESTS))

$(foreach t,$(TXSTOP_MIN_TESTS),$(eval top_min_$(t)_MODEL := top_min)$(eval top_min_$(t)_ARGS := +test=$(t)))
