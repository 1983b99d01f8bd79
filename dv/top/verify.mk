# ============================================================================
# verify.mk : next SEQ_CNT through gaps and fenced cut-through tests
# ============================================================================

# The next SEQ_CNT carried around the counter range by gaps after a transmit
# end, in the order of events of the first case and in further orders (a run of
# gaps, sequence ends, the next sequence's first frame, a timeout, a
# transmit end inside the refused sequence, no transmit), under Process and
# Discard Sequence, and a rejected or CRC-bad cut-through frame over the
# bytes of a sequence delivered before it, with the edges of its range, on
# the default and the smallest build
VERIFY_TESTS := seqcnt_gap_pass seqcnt_gap_orders cut_reject_overwrite

TESTS += $(addprefix top_,$(VERIFY_TESTS)) $(addprefix top_min_,$(VERIFY_TESTS))

$(foreach t,$(VERIFY_TESTS),$(eval top_$(t)_MODEL := top)$(eval top_$(t)_ARGS := +test=$(t)))
$(foreach t,$(VERIFY_TESTS),$(eval top_min_$(t)_MODEL := top_min)$(eval top_min_$(t)_ARGS := +test=$(t)))

# The middle build, where an RX_SIZE of 2,112 leaves MAX_PAYLOAD (1,024) to
# bound a cut-through frame's range
TESTS += top_mid_cut_reject_overwrite

top_mid_cut_reject_overwrite_MODEL := top_mid
top_mid_cut_reject_overwrite_ARGS  := +test=cut_reject_overwrite

# Transmit rate with five logins of RX_SIZE 256 to 2,112 bytes, four
# exchanges each and five sequences of 3 to 5 frames on every exchange, on
# four fixed draws of the lengths, aligned and at offset 13
TESTS += top_tx_rate_sizes

top_tx_rate_sizes_MODEL := top
top_tx_rate_sizes_ARGS  := +test=tx_rate_sizes
