# ============================================================================
# txlast.mk : receive rate under last-sequence transmit ends
# ============================================================================

# ---- Receive rate -------------------------------------------------------------------
# Full-rate receive traffic while SEND_SEQUENCE commands with LAST_SEQ end
# 160 exchanges, on the default and the smallest build
TXLAST_TESTS := rx_rate_tx_last

TESTS += $(addprefix top_,$(TXLAST_TESTS)) $(addprefix top_min_,$(TXLAST_TESTS))

$(foreach t,$(TXLAST_TESTS),$(eval top_$(t)_MODEL := top)$(eval top_$(t)_ARGS := +test=$(t)))
$(foreach t,$(TXLAST_TESTS),$(eval top_min_$(t)_MODEL := top_min)$(eval top_min_$(t)_ARGS := +test=$(t)))
