# ============================================================================
# unit.mk : transmit sequencer tests
# ============================================================================

MODELS += tx tx_payload1024

tx_TOP     := tb_cfx_tx
tx_SOURCES := dv/checkers/cfx_tx_checker.sv dv/unit/tx/tb_cfx_tx.sv

# A build with a smaller MAX_PAYLOAD, so that it sets the segment
tx_payload1024_TOP     := tb_cfx_tx
tx_payload1024_SOURCES := $(tx_SOURCES)
tx_payload1024_FLAGS   := -GMAX_PAYLOAD=1024

TESTS += tx_basic tx_segment tx_fill tx_seqcnt tx_longest tx_order tx_order_retired tx_start_order tx_start_contexts tx_full tx_concurrent tx_concurrent_retired \
         tx_error tx_stop tx_stop_race tx_stop_retired tx_stop_sweep \
         tx_refuse tx_reset tx_rate tx_rate_small tx_rate_sequences tx_rate_ring tx_rate_mixed tx_random tx_random_seed2 \
         tx_read_ahead tx_read_ahead_seed2 tx_read_ahead_wide \
         tx_payload1024_segment tx_payload1024_random

tx_basic_MODEL := tx
tx_basic_ARGS  := +test=basic

tx_segment_MODEL := tx
tx_segment_ARGS  := +test=segment

tx_fill_MODEL := tx
tx_fill_ARGS  := +test=fill

tx_seqcnt_MODEL := tx
tx_seqcnt_ARGS  := +test=seqcnt

tx_longest_MODEL := tx
tx_longest_ARGS  := +test=longest

tx_order_MODEL := tx
tx_order_ARGS  := +test=order

tx_order_retired_MODEL := tx
tx_order_retired_ARGS  := +test=order_retired

# a command read ahead starts behind older commands that can start
tx_start_order_MODEL := tx
tx_start_order_ARGS  := +test=start_order

# the same while every sequence context is in use
tx_start_contexts_MODEL := tx
tx_start_contexts_ARGS  := +test=start_contexts

tx_full_MODEL := tx
tx_full_ARGS  := +test=full

tx_concurrent_MODEL := tx
tx_concurrent_ARGS  := +test=concurrent

tx_concurrent_retired_MODEL := tx
tx_concurrent_retired_ARGS  := +test=concurrent_retired

tx_error_MODEL := tx
tx_error_ARGS  := +test=error

tx_stop_MODEL := tx
tx_stop_ARGS  := +test=stop

tx_stop_race_MODEL := tx
tx_stop_race_ARGS  := +test=stop_race

tx_stop_retired_MODEL := tx
tx_stop_retired_ARGS  := +test=stop_retired

# a stop at every point of sequences of 8, 16 and 40 frames
tx_stop_sweep_MODEL := tx
tx_stop_sweep_ARGS  := +test=stop_sweep

tx_refuse_MODEL := tx
tx_refuse_ARGS  := +test=refuse

tx_reset_MODEL := tx
tx_reset_ARGS  := +test=reset

# MAC rate with 128-cycle read latency, printed as RATE lines in the log
tx_rate_MODEL := tx
tx_rate_ARGS  := +test=rate

tx_rate_small_MODEL := tx
tx_rate_small_ARGS  := +test=rate_small

# sequences of three 256-byte frames, six queued on each exchange
tx_rate_sequences_MODEL := tx
tx_rate_sequences_ARGS  := +test=rate_sequences

# the same with the command ring read on the payload's read channel
tx_rate_ring_MODEL := tx
tx_rate_ring_ARGS  := +test=rate_ring

# frames of five sizes from the start, the MAC not held
tx_rate_mixed_MODEL := tx
tx_rate_mixed_ARGS  := +test=rate_mixed

tx_random_MODEL := tx
tx_random_ARGS  := +test=random

tx_random_seed2_MODEL := tx
tx_random_seed2_ARGS  := +test=random
tx_random_seed2_SEED  := 2

# queued short sequences read ahead of their starts
tx_read_ahead_MODEL := tx
tx_read_ahead_ARGS  := +test=read_ahead

tx_read_ahead_seed2_MODEL := tx
tx_read_ahead_seed2_ARGS  := +test=read_ahead
tx_read_ahead_seed2_SEED  := 2

# 20 exchanges, so that the slots fill while frames wait for their starts
tx_read_ahead_wide_MODEL := tx
tx_read_ahead_wide_ARGS  := +test=read_ahead_wide

tx_payload1024_segment_MODEL := tx_payload1024
tx_payload1024_segment_ARGS  := +test=segment

tx_payload1024_random_MODEL := tx_payload1024
tx_payload1024_random_ARGS  := +test=random
