# ============================================================================
# txrate.mk : transmit rate and read-ahead order tests
# ============================================================================

# ---- Transmit rate ------------------------------------------------------------------
# Multi-frame sequences of 512 and 2,112 bytes, mixed frame sizes, 32 and 64
# exchanges, reads at 2 and 128 cycles, with and without receive traffic
TXRATE_TESTS := tx_rate_512 tx_rate_2112 tx_rate_mixed tx_rate_exchanges

# ---- Read ahead -----------------------------------------------------------------------
# Order and headers, the state a sequence leaves to the next, stops and read
# errors that meet a sequence waiting behind another of its exchange
TXRATE_TESTS += tx_ahead_order tx_ahead_state tx_ahead_peer_open tx_ahead_stop_abort tx_ahead_stop_abts \
                tx_ahead_stop_close tx_ahead_stop_relogin tx_ahead_stop_edge \
                tx_ahead_stop_race tx_ahead_stop_busy tx_ahead_read_error

TESTS += $(addprefix top_,$(TXRATE_TESTS))

$(foreach t,$(TXRATE_TESTS),$(eval top_$(t)_MODEL := top)$(eval top_$(t)_ARGS := +test=$(t)))
