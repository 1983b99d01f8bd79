# ============================================================================
# top.mk : top-level tests and the reference model self-test
# ============================================================================

# One Verilator build per parameter set; tests pick their scenario by +test=.
MODELS += top top_min top_model

TOP_TB_SOURCES := dv/model/cfx_ref_pkg.sv dv/top/cfx_tb_if.sv dv/top/cfx_tb_pkg.sv \
                  dv/top/cfx_tb_ram_monitor.sv dv/checkers/cfx_top_checker.sv \
                  dv/checkers/cfx_fifo_checker.sv dv/checkers/cfx_tracker_free_list_checker.sv \
                  dv/checkers/cfx_xlookup_free_checker.sv dv/checkers/cfx_uns_alloc_checker.sv \
                  dv/checkers/cfx_axi_arbiter_checker.sv dv/checkers/cfx_reclaim_map_checker.sv \
                  dv/checkers/cfx_timer_wheel_checker.sv dv/checkers/cfx_rx_rows_checker.sv \
                  dv/top/cfx_tb_top.sv dv/model/cfx_ref_model.c dv/model/cfx_ref_tx.c \
                  dv/model/cfx_ref_dpi.c \
                  dv/top/cfx_tb_scoreboard.c

# cfx_top.v is added here until it joins the build list
TOP_TB_RTL := $(if $(shell grep -qE '(^|/)cfx_top\.v' $(TOP_LIST) && echo listed),,$(RTL_DIR)/cfx_top.v)

# Observation points of the architecture that this cfx_top already has. A test
# that needs a missing one fails and says so.
TOP_TB_OBSERVE := \
  $(if $(shell grep -q unit_clock_enable $(RTL_DIR)/cfx_top.v && echo y),+define+CFX_TB_OBSERVE_ENABLES) \
  $(if $(shell grep -q u_tracker $(RTL_DIR)/cfx_top.v && echo y),+define+CFX_TB_OBSERVE_TRACKER)

TOP_TB_FLAGS := -Idv/top -CFLAGS -I$(abspath dv/model) -CFLAGS -O1 $(TOP_TB_OBSERVE)

# Default build: 4,096 exchanges, 512 logins, 2,112-byte payloads
top_TOP     := cfx_tb_top
top_SOURCES := $(TOP_TB_RTL) $(TOP_TB_SOURCES)
top_FLAGS   := $(TOP_TB_FLAGS) -GEXCH_LOG2=12 -GLOGIN_LOG2=9 -GMAX_PAYLOAD=2112

# Smallest build: 256 exchanges, 16 logins, 256-byte payloads
top_min_TOP     := cfx_tb_top
top_min_SOURCES := $(TOP_TB_RTL) $(TOP_TB_SOURCES)
top_min_FLAGS   := $(TOP_TB_FLAGS) -GEXCH_LOG2=8 -GLOGIN_LOG2=4 -GMAX_PAYLOAD=256

top_model_TOP     := cfx_ref_model_test
top_model_SOURCES := dv/model/cfx_ref_model_test.sv dv/model/cfx_ref_model.c dv/model/cfx_ref_tx.c \
                     dv/model/cfx_ref_model_test.c
top_model_FLAGS   := -CFLAGS -I$(abspath dv/model)

# ---- Tests ------------------------------------------------------------------
# One directed test per counterexample of the protocol and pipeline models
TOP_MODEL_CASES := model_s1 model_s2 model_s3 model_s4 model_s5 model_s6 model_s7 model_s8 \
                   model_s9 model_s10 model_s11 model_s12 \
                   model_p1 model_p2 model_p3 model_p4 model_p5

# Sequence timeouts against the bounds of the specification
TOP_TIMEOUT_CASES := timeout_policies timeout_edge timeout_tick1 timeout_tick_max timeout_wrap \
                     timeout_full_slot timeout_abort_close timeout_held

# Transmit sequencer, commands and completions
TOP_TX_CASES := tx_segment_256 tx_segment_2112 tx_segment_odd tx_fill tx_seqcnt tx_length_max \
                tx_write_exchange tx_read_exchange tx_round_robin tx_second_waiting tx_concurrent \
                tx_backpressure tx_read_latency tx_read_error tx_abort tx_close tx_terminate \
                tx_queue_full tx_reset \
                tx_cmd_errors tx_idle tx_rate tx_random

TOP_TESTS := smoke registers init filters firmware_frames policy_refused \
             loss_process loss_discard_seq loss_discard_exch duplicates crc_bad \
             seqcnt_wrap offset_modes random_reverse fill_bytes oversize limits \
             tag_full login_remove login_commands commands abort close ring_full \
             cpl_ring_full axi_errors backpressure rate latency idle ctx_access \
             reset sizes sizes_payload random \
             r1_stale_writeback r2_late_frame r3_crc_header r4_held_bound \
             r5_slot_reuse r6_tag_forwarding r7_tx_interleave r8_axi_headroom \
             r9_oxid_reuse r10_ram_access r11_write_latency r12_reclaim_idle \
             c1_ring_full_loss c2_command_reuse c3_boundary_loss \
             c4_firmware_frames c5_first_frame_offset \
             page_shift cmd_precedence drop_precedence reg_details close_open seq_rules \
             $(TOP_MODEL_CASES) $(TOP_TIMEOUT_CASES) random_gaps $(TOP_TX_CASES)

TOP_MIN_TESTS := smoke sizes sizes_payload oversize tag_full login_commands rate random \
                 tx_segment_2112

TESTS += $(addprefix top_,$(TOP_TESTS)) $(addprefix top_min_,$(TOP_MIN_TESTS)) \
         top_random_seed2 top_tx_random_seed2 top_model_selftest

$(foreach t,$(TOP_TESTS),$(eval top_$(t)_MODEL := top)$(eval top_$(t)_ARGS := +test=$(t)))
$(foreach t,$(TOP_MIN_TESTS),$(eval top_min_$(t)_MODEL := top_min)$(eval top_min_$(t)_ARGS := +test=$(t)))

top_tx_random_seed2_MODEL := top
top_tx_random_seed2_ARGS  := +test=tx_random
top_tx_random_seed2_SEED  := 2

top_random_seed2_MODEL := top
top_random_seed2_ARGS  := +test=random
top_random_seed2_SEED  := 2

top_model_selftest_MODEL := top_model

# Parked opening of a sequence: the worked cases and its limits
TOP_PARK_TESTS := park_last_lost park_boundary_lost park_timeout park_held park_close park_crc \
                  park_second_loss park_limit

TESTS += $(addprefix top_,$(TOP_PARK_TESTS))

$(foreach t,$(TOP_PARK_TESTS),$(eval top_$(t)_MODEL := top)$(eval top_$(t)_ARGS := +test=$(t)))

# ---- Known failures ---------------------------------------------------------
# `make top-status` runs the top-level tests and sorts each result against
# dv/top/expected_failures.txt: an unexpected failure fails the target, a
# listed test that passes is reported so the list can shrink.
TOP_EXPECTED := dv/top/expected_failures.txt

.PHONY: top-status
top-status:
	@$(MAKE) --no-print-directory test-top > /dev/null 2>&1 || true
	@scripts/test_summary.py --verbose --results $(RESULT_DIR) --list $(TOP_EXPECTED) \
	  $(filter top_%,$(TESTS))

# ---- Middle build -------------------------------------------------------------
# 1,024 exchanges, 64 logins, 1,024-byte payloads, with the test set of the
# smallest build
MODELS += top_mid

top_mid_TOP     := cfx_tb_top
top_mid_SOURCES := $(TOP_TB_RTL) $(TOP_TB_SOURCES)
top_mid_FLAGS   := $(TOP_TB_FLAGS) -GEXCH_LOG2=10 -GLOGIN_LOG2=6 -GMAX_PAYLOAD=1024

TOP_MID_TESTS := $(TOP_MIN_TESTS)

TESTS += $(addprefix top_mid_,$(TOP_MID_TESTS))

$(foreach t,$(TOP_MID_TESTS),$(eval top_mid_$(t)_MODEL := top_mid)$(eval top_mid_$(t)_ARGS := +test=$(t)))

# ---- Wide random traffic and login reclaim ------------------------------------
# top_wide runs hundreds of logins and thousands of exchanges with faults,
# commands, login changes and a reset in traffic, on the CI seeds below. A
# longer run outside CI is `make wide-long` (WIDE_LONG_SEED, WIDE_LONG_ARGS).
# Plusargs size any run: +wide_logins, +wide_exchanges, +wide_rounds,
# +wide_window, +wide_sequences, +wide_event_gap, +wide_reset_round, and
# +wide_skip=<hex mask> leaves out event kinds (bit 0 POST_BUFFER, 1 host
# abort, 2 close, 3 ABTS, 4 open, 5 login command, 6 completion ring pause,
# 7 AXI settings). +wide_trace prints every frame with its model verdict.
# top_wide_frames leaves out every event but POST_BUFFER (+wide_skip=fe).
# top_wide_reclaim removes and re-logs logins with their exchanges open and
# expects the reclaim pass of the specification.
WIDE_TESTS := top_wide top_wide_seed2 top_wide_seed3 top_wide_frames top_wide_reclaim \
              top_reclaim_remove top_reclaim_relogin top_reclaim_window top_mid_wide

TESTS += $(WIDE_TESTS)

top_wide_MODEL            := top
top_wide_ARGS             := +test=wide
top_wide_seed2_MODEL      := top
top_wide_seed2_ARGS       := +test=wide +wide_logins=128 +wide_exchanges=1200
top_wide_seed2_SEED       := 2
top_wide_seed3_MODEL      := top
top_wide_seed3_ARGS       := +test=wide +wide_logins=128 +wide_exchanges=1200
top_wide_seed3_SEED       := 3
top_wide_frames_MODEL     := top
top_wide_frames_ARGS      := +test=wide +wide_skip=fe +wide_logins=128 +wide_exchanges=1200
top_wide_reclaim_MODEL    := top
top_wide_reclaim_ARGS     := +test=wide_reclaim
top_reclaim_remove_MODEL  := top
top_reclaim_remove_ARGS   := +test=reclaim_remove
top_reclaim_relogin_MODEL := top
top_reclaim_relogin_ARGS  := +test=reclaim_relogin
top_reclaim_window_MODEL  := top
top_reclaim_window_ARGS   := +test=reclaim_window
top_mid_wide_MODEL        := top_mid
top_mid_wide_ARGS         := +test=wide

# One directed case per finding of the wide test
WIDE_CASES := wide_c1_abts_discarding wide_c2_aborted_highest wide_c3_gap_before_limit \
              wide_c4_gap_after_discard wide_c5_write_error_held wide_c6_refused_copy

TESTS += $(addprefix top_,$(WIDE_CASES))

$(foreach t,$(WIDE_CASES),$(eval top_$(t)_MODEL := top)$(eval top_$(t)_ARGS := +test=$(t)))

WIDE_LONG_SEED ?= 11
WIDE_LONG_ARGS ?= +wide_logins=512 +wide_exchanges=3900 +wide_rounds=6 +wide_sequences=4

ifdef WIDE_LONG
TESTS += top_wide_long
endif
top_wide_long_MODEL := top
top_wide_long_ARGS  := +test=wide $(WIDE_LONG_ARGS)
top_wide_long_SEED  := $(WIDE_LONG_SEED)

.PHONY: wide-long
wide-long:
	@$(MAKE) --no-print-directory test-top_wide_long WIDE_LONG=1 TEST_TIMEOUT=7200

# ---- Discarding timeouts, aborts and reclaim at login commands ------------------
# top_reclaim_open_window sweeps a login command across a first-sequence frame
# and top_reclaim_updates times a reclaim pass against map updates in traffic.
RX2_TESTS := timeout_discarding abort_terminate reclaim_concurrent reclaim_open_window \
             reclaim_updates

TESTS += $(addprefix top_,$(RX2_TESTS))

$(foreach t,$(RX2_TESTS),$(eval top_$(t)_MODEL := top)$(eval top_$(t)_ARGS := +test=$(t)))

# A further CI seed of the wide test, sized as top_wide_seed2
TESTS += top_wide_seed4

top_wide_seed4_MODEL := top
top_wide_seed4_ARGS  := +test=wide +wide_logins=128 +wide_exchanges=1200
top_wide_seed4_SEED  := 4

# ---- Transmit rate, abort, timer bound and ordering ---------------------------
# Short transmit sequences at full rate, an abort met by a login remove, the
# timeout bound at every wheel phase, tag deletes behind a full completion
# ring, write errors of two open sequences, the highest SEQ_CNT of ABORTED and
# a transmit start that meets an open received sequence
TX2_TESTS := tx_rate_short tx_abort_terminate timeout_bound lookup_stall_delete \
             write_error_sequence aborted_highest tx_start_open_receive

TESTS += $(addprefix top_,$(TX2_TESTS))

$(foreach t,$(TX2_TESTS),$(eval top_$(t)_MODEL := top)$(eval top_$(t)_ARGS := +test=$(t)))

# ---- Discarding exchanges and write error results ------------------------------
# The highest SEQ_CNT of ABORTED after frames of a discarding exchange, in
# both SEQ_CNT modes, by ABTS and by ABORT_EXCHANGE, and WRITE_ERROR on
# discarded, held and aborted sequences and of two exchanges with one OX_ID
MORE_TESTS := aborted_discarding write_error_results write_error_exchanges

TESTS += $(addprefix top_,$(MORE_TESTS))

$(foreach t,$(MORE_TESTS),$(eval top_$(t)_MODEL := top)$(eval top_$(t)_ARGS := +test=$(t)))
