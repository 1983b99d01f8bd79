# ============================================================================
# txend.mk : transmit ends against receive rate and SEQ_CNT
# ============================================================================

# ---- Receive rate under transmit ends ------------------------------------------
# 160 single-frame SEND_SEQUENCE commands with LAST_SEQ, then with the flags
# clear, while 32 exchanges receive 4-frame sequences back to back
TXEND_TESTS := rx_rate_last_seq

# ---- Next SEQ_CNT after a transmit end -----------------------------------------
# A refused sequence that opens after a transmit end, under Process and
# Discard Sequence, the transmit end between its two frames, and the same
# order under Discard Exchange
TXEND_TESTS += seqcnt_tx_end_stale seqcnt_tx_end_orders

TESTS += $(addprefix top_,$(TXEND_TESTS)) $(addprefix top_min_,$(TXEND_TESTS))

$(foreach t,$(TXEND_TESTS),$(eval top_$(t)_MODEL := top)$(eval top_$(t)_ARGS := +test=$(t)))
$(foreach t,$(TXEND_TESTS),$(eval top_min_$(t)_MODEL := top_min)$(eval top_min_$(t)_ARGS := +test=$(t)))
