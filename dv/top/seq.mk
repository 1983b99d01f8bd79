# ============================================================================
# seq.mk : sequence tracker ordering and reporting tests
# ============================================================================

# Held delivery of a single-frame sequence under Discard Exchange, the
# highest SEQ_CNT of ABORTED with two leading sequences and with a start
# that discards the exchange, first frames missing at the open-sequence
# limit in both SEQ_CNT modes, the initiative of an end frame that is not
# accepted, an ABTS whose login goes stale in its window, and a
# first-sequence frame swept across a LAST_SEQ transmit end of its key
SEQ_TESTS := discard_exch_single_order aborted_highest_two_leading \
             discard_exch_missing_first_limit ci_first_missing_limit \
             initiative_rejected_end abts_stale_login last_seq_tx_key_sweep

TESTS += $(addprefix top_,$(SEQ_TESTS))

$(foreach t,$(SEQ_TESTS),$(eval top_$(t)_MODEL := top)$(eval top_$(t)_ARGS := +test=$(t)))
