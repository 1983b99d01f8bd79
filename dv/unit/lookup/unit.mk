# ============================================================================
# unit.mk : exchange lookup tests
# ============================================================================

MODELS += lookup_default lookup_small lookup_asap7

lookup_default_TOP     := tb_cfx_xlookup
lookup_default_SOURCES := dv/checkers/cfx_xlookup_checker.sv dv/checkers/cfx_xlookup_free_checker.sv \
                          dv/unit/lookup/tb_cfx_xlookup.sv
lookup_default_FLAGS   := -Idv/unit/lookup

# 256 exchanges and 16 login slots
lookup_small_TOP     := tb_cfx_xlookup
lookup_small_SOURCES := $(lookup_default_SOURCES)
lookup_small_FLAGS   := -Idv/unit/lookup -GEXCH_LOG2=8 -GLOGIN_LOG2=4

# Synthesis view of the RAMs, with macro models in place of the macros
lookup_asap7_TOP     := tb_cfx_xlookup
lookup_asap7_SOURCES := $(lookup_default_SOURCES)
lookup_asap7_LISTS   := $(TOP_LIST) $(MACRO_LIST)
lookup_asap7_FLAGS   := -Idv/unit/lookup +define+CFX_ASAP7

TESTS += lookup_default lookup_default_seed2 lookup_small lookup_small_seed2 lookup_asap7

lookup_default_ARGS := +test=all +frames=100000

lookup_default_seed2_MODEL := lookup_default
lookup_default_seed2_ARGS  := +test=all +frames=100000
lookup_default_seed2_SEED  := 2

lookup_small_ARGS := +test=all +frames=100000

lookup_small_seed2_MODEL := lookup_small
lookup_small_seed2_ARGS  := +test=all +frames=100000
lookup_small_seed2_SEED  := 2

lookup_asap7_ARGS := +test=all +frames=10000
