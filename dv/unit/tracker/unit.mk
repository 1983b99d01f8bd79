# ============================================================================
# unit.mk : sequence tracker tests
# ============================================================================

MODELS += tracker tracker_full

tracker_TOP     := tb_cfx_seq_tracker
tracker_SOURCES := dv/model/cfx_ref_pkg.sv dv/checkers/cfx_seq_tracker_checker.sv \
                   dv/checkers/cfx_tracker_free_list_checker.sv \
                   dv/unit/tracker/tb_cfx_seq_tracker.sv dv/model/cfx_ref_model.c dv/model/cfx_ref_tx.c \
                   dv/model/cfx_ref_dpi.c
tracker_FLAGS   := -Idv/unit/tracker

# Default build: 4,096 exchanges and 512 logins
tracker_full_TOP     := tb_cfx_seq_tracker
tracker_full_SOURCES := $(tracker_SOURCES)
tracker_full_FLAGS   := -Idv/unit/tracker -GEXCH_LOG2=12 -GLOGIN_LOG2=9

TESTS += tracker_directed tracker_timer tracker_wrap tracker_random tracker_random_seed2 tracker_reference \
         tracker_reference_seed3 tracker_full tracker_park tracker_transmit tracker_report \
         tracker_seqcnt

tracker_directed_MODEL := tracker
tracker_directed_ARGS  := +test=directed

# Timer checks, reclaim terminations and the wheel and map requests
# Parked opening: worked cases and pipeline hazards (also run by directed)
tracker_park_MODEL := tracker
tracker_park_ARGS  := +test=park

tracker_timer_MODEL := tracker
tracker_timer_ARGS  := +test=timer

tracker_wrap_MODEL := tracker
tracker_wrap_ARGS  := +test=wrap

# Delivery order, the highest SEQ_CNT of ABORTED, first frames missing at
# the limit, the initiative of a rejected end frame and an ABTS whose login
# goes stale in its window
tracker_report_MODEL := tracker
tracker_report_ARGS  := +test=report

# The exchange's next SEQ_CNT after transmit ends, charges, refused
# sequences that open behind it and chains of gaps
tracker_seqcnt_MODEL := tracker
tracker_seqcnt_ARGS  := +test=seqcnt

# Transmit start, end and stop decisions
tracker_transmit_MODEL := tracker
tracker_transmit_ARGS  := +test=transmit

tracker_random_MODEL := tracker
tracker_random_ARGS  := +test=random

tracker_random_seed2_MODEL := tracker
tracker_random_seed2_ARGS  := +test=random
tracker_random_seed2_SEED  := 2

# Random traffic checked frame by frame against the C reference model
tracker_reference_MODEL := tracker
tracker_reference_ARGS  := +test=reference

tracker_reference_seed3_MODEL := tracker
tracker_reference_seed3_ARGS  := +test=reference
tracker_reference_seed3_SEED  := 3

tracker_full_ARGS := +test=full
