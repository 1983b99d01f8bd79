# ============================================================================
# unit.mk : login reclaim tests
# ============================================================================

MODELS += reclaim_default reclaim_small reclaim_asap7

reclaim_default_TOP     := tb_cfx_reclaim
reclaim_default_SOURCES := dv/checkers/cfx_fifo_checker.sv dv/checkers/cfx_reclaim_checker.sv \
                           dv/checkers/cfx_reclaim_map_checker.sv \
                           dv/unit/reclaim/tb_cfx_reclaim.sv

# 256 exchanges and 16 login slots
reclaim_small_TOP     := tb_cfx_reclaim
reclaim_small_SOURCES := $(reclaim_default_SOURCES)
reclaim_small_FLAGS   := -GEXCH_LOG2=8 -GLOGIN_LOG2=4

# Synthesis view of the map RAM, with macro models in place of the macros
reclaim_asap7_TOP     := tb_cfx_reclaim
reclaim_asap7_SOURCES := $(reclaim_default_SOURCES)
reclaim_asap7_LISTS   := $(TOP_LIST) $(MACRO_LIST)
reclaim_asap7_FLAGS   := +define+CFX_ASAP7

TESTS += reclaim_default reclaim_default_seed2 reclaim_small reclaim_small_seed2 reclaim_asap7 \
         reclaim_stream reclaim_small_stream

reclaim_default_seed2_MODEL := reclaim_default
reclaim_default_seed2_SEED  := 2

reclaim_small_seed2_MODEL := reclaim_small
reclaim_small_seed2_SEED  := 2

# A stream of map updates to the row being walked
reclaim_stream_MODEL := reclaim_default
reclaim_stream_ARGS  := +stream

reclaim_small_stream_MODEL := reclaim_small
reclaim_small_stream_ARGS  := +stream
