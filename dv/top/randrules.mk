# ============================================================================
# randrules.mk : random next SEQ_CNT and fence tests
# ============================================================================

# Random steps per exchange (gaps carrying the next SEQ_CNT around the range,
# refused sequences and their later frames, transmit ends, timeouts), then a
# sequence at the next SEQ_CNT and stale frames behind it; and rejected
# cut-through frames of one sequence beside another's accepted bytes, for
# every reason a matching frame can be rejected. Default and smallest build,
# three fixed seeds each.
RANDRULES_TESTS := rand_seqcnt_next rand_fence

TESTS += $(addprefix top_,$(RANDRULES_TESTS)) $(addprefix top_min_,$(RANDRULES_TESTS))

$(foreach t,$(RANDRULES_TESTS),$(eval top_$(t)_MODEL := top)$(eval top_$(t)_ARGS := +test=$(t)))
$(foreach t,$(RANDRULES_TESTS),$(eval top_min_$(t)_MODEL := top_min)$(eval top_min_$(t)_ARGS := +test=$(t)))

RANDRULES_SEEDS := 2 3

define randrules_seed
TESTS += top_$(1)_seed$(2) top_min_$(1)_seed$(2)
top_$(1)_seed$(2)_MODEL     := top
top_$(1)_seed$(2)_ARGS      := +test=$(1)
top_$(1)_seed$(2)_SEED      := $(2)
top_min_$(1)_seed$(2)_MODEL := top_min
top_min_$(1)_seed$(2)_ARGS  := +test=$(1)
top_min_$(1)_seed$(2)_SEED  := $(2)
endef

$(foreach t,$(RANDRULES_TESTS),$(foreach s,$(RANDRULES_SEEDS),$(eval $(call randrules_seed,$(t),$(s)))))
