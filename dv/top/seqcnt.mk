# ============================================================================
# seqcnt.mk : exchange next SEQ_CNT tests
# ============================================================================

# A refused sequence that opens behind the next SEQ_CNT held by the sequence
# it ends, under Process and Discard Sequence
SEQCNT_TESTS := seqcnt_charge_stale

TESTS += $(addprefix top_,$(SEQCNT_TESTS))

$(foreach t,$(SEQCNT_TESTS),$(eval top_$(t)_MODEL := top)$(eval top_$(t)_ARGS := +test=$(t)))
