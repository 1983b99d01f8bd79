# ============================================================================
# unit.mk : placement engine tests
# ============================================================================

MODELS += place_default place_small place_asap7

place_default_TOP     := tb_cfx_place
place_default_SOURCES := dv/checkers/cfx_fifo_checker.sv dv/checkers/cfx_place_checker.sv \
                         dv/unit/place/tb_cfx_place.sv

# Smallest exchange count and frame size
place_small_TOP     := tb_cfx_place
place_small_SOURCES := $(place_default_SOURCES)
place_small_FLAGS   := -GEXCH_LOG2=8 -GMAX_PAYLOAD=256

# Synthesis view, with macro models in place of the RAM macros
place_asap7_TOP     := tb_cfx_place
place_asap7_SOURCES := $(place_default_SOURCES)
place_asap7_LISTS   := $(TOP_LIST) $(MACRO_LIST)
place_asap7_FLAGS   := +define+CFX_ASAP7

TESTS += place_default place_default_seed2 place_small place_asap7 place_span place_seq_errors \
         place_small_seq_errors \
         place_ring_errors place_small_ring_errors place_empty_errors place_small_empty_errors \
         place_stop place_small_stop place_rows_race place_held_ahead place_held_tail \
         place_held_two place_held_two_discard \
         place_held_hazards place_small_held_hazards

place_default_seed2_MODEL := place_default
place_default_seed2_ARGS  := +seed=2

# One data response held while more frames than half the index range pass
place_span_MODEL := place_default
place_span_ARGS  := +index_span

# Write errors of two open sequences of one exchange, reported on their own
# sequence's result
place_seq_errors_MODEL := place_default
place_seq_errors_ARGS  := +sequence_errors

place_small_seq_errors_MODEL := place_small
place_small_seq_errors_ARGS  := +sequence_errors

# Write errors while results wait on a full completion ring: a SEQ_ID used
# again, failed results held with their marks, and a shared mark row
place_ring_errors_MODEL := place_default
place_ring_errors_ARGS  := +ring_full_errors

place_small_ring_errors_MODEL := place_small
place_small_ring_errors_ARGS  := +ring_full_errors

# Error responses to the bursts that discarded cut-through frames send with
# every byte strobe off, which mark no sequence
place_empty_errors_MODEL := place_default
place_empty_errors_ARGS  := +empty_errors

place_small_empty_errors_MODEL := place_small
place_small_empty_errors_ARGS  := +empty_errors

# A close, abort or termination of the exchange of a cut-through frame between
# its header and end pass, at full rate and with the payload held by the MAC
place_stop_MODEL := place_default
place_stop_ARGS  := +stop_window

place_small_stop_MODEL := place_small
place_small_stop_ARGS  := +stop_window

# Back-to-back cut-through frames whose context reaches planning in every
# cycle around the write of their final row, against the latency target
place_rows_race_MODEL := place_default
place_rows_race_ARGS  := +rows_race

# Cut-through frames behind a held frame of the maximum size, against the
# latency target
place_held_ahead_MODEL := place_default
place_held_ahead_ARGS  := +held_ahead

# Cut-through frames behind two held frames in a row, the second waiting for
# the held slot, against the latency target
place_held_two_MODEL := place_default
place_held_two_ARGS  := +held_two

# Three cut-through frames of a held first frame's own sequence, contiguous
# behind it, at three frame sizes, every held frame lane in steps of four
# bytes and 0 to 3 idle cycles before each frame, against the latency target
place_held_tail_MODEL := place_default
place_held_tail_ARGS  := +held_tail

# Two held frames in a row, the first discarded by its verdict
place_held_two_discard_MODEL := place_default
place_held_two_discard_ARGS  := +verdicts_held_two

# Cut-through frames of other exchanges planned ahead of a held frame: write
# errors on either side with a result between their verdicts, stops, a full
# payload buffer, and mixed traffic with events and errors
place_held_hazards_MODEL := place_default
place_held_hazards_ARGS  := +held_hazards

place_small_held_hazards_MODEL := place_small
place_small_held_hazards_ARGS  := +held_hazards
