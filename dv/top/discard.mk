# ============================================================================
# discard.mk : Discard Exchange SSBs and flagged first frames
# ============================================================================

# ---- Kept SSBs ----------------------------------------------------------------
# Sequences that Discard Exchange ends without reading their SSB, counted in
# ABORTED after every free SSB has been taken again, and the free SSBs while
# such an exchange waits for its abort, close or termination. The smallest
# build has 64 SSBs, so taking every free one is short.
DISCARD_MIN_TESTS := discard_kept_ssb

TESTS += $(addprefix top_min_,$(DISCARD_MIN_TESTS))

$(foreach t,$(DISCARD_MIN_TESTS),$(eval top_min_$(t)_MODEL := top_min)$(eval top_min_$(t)_ARGS := +test=$(t)))

# ---- Flagged first frame ------------------------------------------------------
# A normal-mode first frame with the start flag and SEQ_CNT 3, under each policy
DISCARD_TESTS := seq_flagged_first_gap

TESTS += $(addprefix top_,$(DISCARD_TESTS))

$(foreach t,$(DISCARD_TESTS),$(eval top_$(t)_MODEL := top)$(eval top_$(t)_ARGS := +test=$(t)))
