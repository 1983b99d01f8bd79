=====================================
Coalinga-FC2 Verification
=====================================

1 Test Plan
===========

The block is verified by self-checking simulation at two levels. The
top-level testbench drives the MAC receive port, answers the AXI manager from
a host memory model with programmable delays and error responses, and
programs the block over APB. A C reference model, called over DPI, tracks
exchange and sequence state and the placed bytes, and gives every expected
completion entry, counter and memory image. The hardest units have a
testbench of their own, with the same model where the unit keeps protocol
state. Handshakes, FIFOs and invariants are checked by concurrent assertions
in checkers bound to the RTL, which are on in every test. Latency is counted
in clock cycles from the rising edge at which the last payload beat of a frame
is accepted to the rising edge at which its last W beat is accepted.

``make test`` runs every test below. A test that fails for a known reason is
still run, and the expected-failure list beside its testbench holds one line
for each failing message it is expected to print, with the reason. Such a test
is reported as a known failure only when every failing line of its log carries
one of its listed messages, every listed message appears, its closing error
count equals the errors it printed, and it hit no watchdog or time-out. Any
other failure of the test fails ``make test``.

1.1 Builds
----------

Top-level tests run on three builds of ``cfx_top``, given below.

.. list-table::
   :header-rows: 1

   * - Model
     - Exchanges
     - Logins
     - Maximum payload (bytes)
     - Tests
   * - ``top``
     - 4,096
     - 512
     - 2,112
     - every ``top_`` test not named below
   * - ``top_mid``
     - 1,024
     - 64
     - 1,024
     - ``top_mid_`` tests
   * - ``top_min``
     - 256
     - 16
     - 256
     - ``top_min_`` tests

1.2 Features and Tests
----------------------

The features of the interface specification and the tests that check them
are listed below. Random tests (``top_random``, ``top_random_seed2``,
``top_random_gaps``, the ``top_wide`` family and ``top_mid_wide``) reach
every feature and are not repeated in each row.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Feature
     - Top-level tests
     - Unit tests
   * - Build sizes
     - ``top_sizes``, ``top_sizes_payload``, the ``top_min_`` and
       ``top_mid_`` tests
     - ``host_regs_small``, ``lookup_small``, ``place_small``,
       ``reclaim_small``, ``rx_small``, ``timer_small_*``
   * - Clock, reset and initialisation
     - ``top_init``, ``top_reset``, ``top_idle``
     - ``timer_reset``, ``common_clock_gate``
   * - Frame classification
     - ``top_smoke``, ``top_filters``, ``top_firmware_frames``,
       ``top_c4_firmware_frames``, ``top_crc_bad``, ``top_r3_crc_header``,
       ``top_oversize``
     - ``rx_default``, ``rx_small``, ``rx_asap7``
   * - Logins
     - ``top_login_commands``, ``top_login_remove``,
       ``top_reclaim_remove``, ``top_reclaim_relogin``,
       ``top_reclaim_window``, ``top_reclaim_concurrent``,
       ``top_reclaim_open_window``, ``top_reclaim_updates``,
       ``top_r5_slot_reuse``, ``top_r12_reclaim_idle``
     - ``login_default``, ``login_small``, ``login_asap7``,
       ``reclaim_*`` (``reclaim_stream`` for the pass bound)
   * - Exchange lookup
     - ``top_tag_full``, ``top_r1_stale_writeback``,
       ``top_r6_tag_forwarding``, ``top_r9_oxid_reuse``,
       ``top_lookup_stall_delete``
     - ``lookup_*`` (stalled end passes, back-to-back updates, a close
       before a reopen, a last-sequence transmit end ahead, passes of other
       exchanges beside it)
   * - Sequences
     - ``top_duplicates``, ``top_seqcnt_wrap``, ``top_offset_modes``,
       ``top_random_reverse``, ``top_limits``, ``top_seq_rules``,
       ``top_c5_first_frame_offset``, ``top_ci_first_missing_limit``,
       ``top_initiative_rejected_end``, ``top_model_s1`` to
       ``top_model_s12``, the ``top_park_`` tests,
       ``top_seqcnt_charge_stale``, and for the next SEQ_CNT carried by
       gaps, ends and timeouts ``top_seqcnt_gap_pass``,
       ``top_seqcnt_gap_orders`` and their ``top_min_`` forms, and
       ``top_rand_seqcnt_next`` with random gaps, refused sequences,
       transmit ends and timeouts on three seeds of the default and the
       smallest build
     - ``tracker_directed``, ``tracker_wrap``, ``tracker_random*``,
       ``tracker_reference*``, ``tracker_full``, ``tracker_park``,
       ``tracker_report``, ``tracker_seqcnt``
   * - Error policy and delivery
     - ``top_policy_refused``, ``top_loss_process``,
       ``top_loss_discard_seq``, ``top_loss_discard_exch``,
       ``top_c1_ring_full_loss``, ``top_c3_boundary_loss``,
       ``top_wide_c3_gap_before_limit``, ``top_wide_c4_gap_after_discard``,
       ``top_wide_c5_write_error_held``, ``top_wide_c6_refused_copy``,
       ``top_discard_exch_single_order``,
       ``top_discard_exch_missing_first_limit``,
       ``top_min_discard_kept_ssb``, ``top_seq_flagged_first_gap``
     - ``tracker_reference*``, ``tracker_report``
   * - Timeout
     - ``top_timeout_policies``, ``top_timeout_edge``,
       ``top_timeout_tick1``, ``top_timeout_tick_max``,
       ``top_timeout_wrap``, ``top_timeout_full_slot``,
       ``top_timeout_held``, ``top_timeout_bound``,
       ``top_timeout_discarding``, ``top_r4_held_bound``
     - ``timer_*`` (``timer_bound_p1`` to ``timer_bound_p64`` for the
       bound), ``tracker_timer``
   * - Abort
     - ``top_abort``, ``top_timeout_abort_close``, ``top_aborted_highest``,
       ``top_aborted_highest_two_leading``, ``top_aborted_discarding``,
       ``top_abort_terminate``, ``top_quiesce_abort``,
       ``top_wide_c1_abts_discarding``, ``top_wide_c2_aborted_highest``
     - ``tracker_directed``, ``tracker_report``
   * - Termination
     - ``top_close``, ``top_close_open``, ``top_reclaim_remove``,
       ``top_reclaim_relogin``, ``top_reclaim_window``,
       ``top_quiesce_close``, ``top_quiesce_terminate``
     - ``tracker_timer``, ``reclaim_*``
   * - Placement
     - ``top_fill_bytes``, ``top_page_shift``, ``top_axi_errors``,
       ``top_backpressure``, ``top_r8_axi_headroom``,
       ``top_write_error_sequence``, ``top_write_error_results``,
       ``top_write_error_exchanges``, ``top_quiesce_held``,
       ``top_min_quiesce_held``, and for frames written ahead of a held
       frame the ``top_order_`` and ``top_min_order_`` tests (completion
       order, write errors, stops, streams, ring slots, overlapping bytes),
       ``top_fence_reject_over_accepted``, ``top_cut_reject_overwrite``,
       ``top_mid_cut_reject_overwrite`` and
       ``top_min_cut_reject_overwrite`` for a rejected frame whose range
       meets bytes that another sequence accepted,
       ``top_fence_below_first`` for bytes that the other sequence placed
       below its own first frame, and ``top_rand_fence`` with random
       interleaved and adjacent ranges of two open sequences and every
       rejection of a matching frame, on three seeds of the default and the
       smallest build
     - ``place_*`` (``place_held_hazards`` and ``place_small_held_hazards``
       for frames written ahead of a held frame, ``place_seq_errors``,
       ``place_ring_errors`` and
       ``place_empty_errors`` for write errors, ``place_stop`` and
       ``place_small_stop`` for stops in a frame's window),
       ``rx_default``, ``rx_small`` and ``rx_asap7`` for payload rows
       returned ahead of the release pointer, ``axi_manager*``
   * - Host rings
     - ``top_commands``, ``top_cmd_precedence``, ``top_c2_command_reuse``,
       ``top_ring_full``, ``top_cpl_ring_full``
     - ``host_queues*`` (``host_queues_rate`` for the intake rate)
   * - Registers
     - ``top_registers``, ``top_reg_details``, ``top_drop_precedence``
     - ``host_regs*``, ``host_header``
   * - Requests that meet
     - ``top_cmd_precedence``, ``top_close_open``, ``top_timeout_edge``,
       ``top_timeout_abort_close``, ``top_model_p1`` to ``top_model_p5``,
       ``top_r2_late_frame``, ``top_reclaim_window``,
       ``top_abts_stale_login``, ``top_last_seq_tx_key_sweep``, and for
       the next SEQ_CNT after a transmit end ``top_seqcnt_tx_end_stale``,
       ``top_seqcnt_tx_end_orders`` and their ``top_min_`` forms
     - ``tracker_reference*``, ``lookup_*``
   * - Context accesses
     - ``top_ctx_access``, ``top_r10_ram_access``, and the RAM monitor in
       every top-level test
     - ``tracker_*``
   * - Performance
     - ``top_rate``, ``top_latency``, ``top_latency_held_first``, ``top_latency_held_far``,
       ``top_latency_sizes``, ``top_r11_write_latency``, ``top_idle``,
       ``top_min_rate``, ``top_mid_rate``, ``top_rate_timeouts``,
       ``top_order_latency_held_other``, ``top_order_latency_held_two``,
       ``top_order_latency_held_own``, ``top_order_latency_held_three``,
       ``top_order_latency_stream``,
       ``top_order_latency_many``, ``top_order_latency_sweep``,
       ``top_order_latency_sweep_sizes``, ``top_latency_held_short``,
       ``top_order_stream_held``, ``top_rx_rate_last_seq``,
       ``top_min_rx_rate_last_seq``, ``top_rx_rate_tx_last`` and
       ``top_min_rx_rate_tx_last`` (receive rate while last-sequence
       transmit sequences end)
     - ``place_rows_race``, ``place_held_ahead``, ``place_held_tail``,
       ``place_held_two``
   * - Transmit sequencing
     - ``top_r7_tx_interleave`` and the ``top_tx_`` tests (segmentation,
       fill, SEQ_CNT modes, initiative, order, limits, backpressure, read
       latency and errors, abort, close, termination, reset, command errors,
       rate, random), ``top_tx_rate_short``, ``top_tx_rate_256``,
       ``top_min_tx_rate_256``, ``top_tx_rate_512``, ``top_tx_rate_2112``,
       ``top_tx_rate_mixed``, ``top_tx_rate_sizes``, ``top_tx_rate_exchanges``,
       ``top_tx_abort_terminate``, ``top_tx_start_open_receive``, the
       ``top_tx_ahead_`` tests (order, state, SEQ_CNT after a peer's
       sequence, stops and read errors of a sequence read ahead), the
       ``top_tx_stop_`` and ``top_min_tx_stop_`` sweeps
     - ``tx_*`` (``tx_read_ahead*``, ``tx_start_order`` and
       ``tx_start_contexts`` for the read ahead, ``tx_stop_sweep`` and
       ``tx_stop_retired`` for stops, ``tx_rate*`` for the rate,
       ``tx_rate_ring`` with the command entries on the read channel),
       ``tracker_transmit``
   * - RAM, FIFO and clock-gate wrappers
     -
     - ``common_*``, the ``_asap7`` unit tests

The reference model has a self-test of its own (``top_model_selftest``).

Some of these tests fail and run as known failures, each listed with its
reason. The transmit rate falls short of one transfer per cycle in
``top_tx_rate_short``, whose load needs more read beats than transfers.
Cut-through frames behind a held frame in a long stream of back-to-back frames
miss the 40-cycle latency in ``top_order_latency_stream`` and
``top_order_latency_many``, and frames held until their CRC result miss it
past 320 bytes in ``top_latency_held_short``. Both are known misses of the
Interface Specification (section 15). Cut-through frames behind a run of three
held frames of 2,112, 256 and 256 bytes miss it in
``top_order_latency_held_three``. In ``top_fence_below_first`` the frame that
clears its sequence's mark in the record of accepted bytes makes four context
accesses, one more than the requirement allows. The buffer-full case of
``place_held_hazards`` does not fill the buffer, because the held frame takes
the write channel once three quarters of the buffer are in use. In
``tx_start_contexts`` a command read ahead starts before older commands of
other exchanges while every sequence context is in use.

1.3 Cover Points
----------------

The corner cases below are written as ``cover property`` statements in the
bound checkers. Each must be reached by at least one test of ``make test``.
Points of the top-level checker that look inside the block reach unit
signals by hierarchical name from the checker's instance in ``cfx_top``, so a
renamed unit port or wire of the sequence tracker, host queues or login
reclaim must be renamed there too.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Cover point
     - Checker
     - Event
   * - ``c_back_to_back_sequence``
     - top
     - a header accepted in the cycle after the last beat of the previous
       frame of the same exchange and SEQ_ID
   * - ``c_reverse_offset``
     - top
     - a frame with a relative offset below that of the frame before it in
       the same sequence
   * - ``c_loss_at_sequence_boundary``
     - top
     - a frame that starts a new sequence of an exchange whose previous
       frame did not end its sequence, with a SEQ_CNT out of order
   * - ``c_abts_in_pipeline``
     - top
     - an ABTS header within 16 cycles of the last beat of a data frame of
       the same exchange
   * - ``c_crc_error``
     - top
     - a last beat with a bad CRC
   * - ``c_axi_write_error``
     - top
     - a write response other than OKAY
   * - ``c_axi_read_error``
     - top
     - a read response other than OKAY
   * - ``c_apb_during_frame``
     - top
     - an APB write in the same cycle as a receive transfer
   * - ``c_timeout_with_last_frame``
     - top
     - a timer check taken by the sequence tracker while a frame that ends
       its sequence is between its header and end passes
   * - ``c_reclaim_meets_frame``
     - top
     - a reclaim termination of an exchange with a frame between its header
       and end passes, or offered in the same cycle
   * - ``c_command_meets_frame``
     - top
     - a host command on an exchange with a frame between its header and end
       passes, or offered in the same cycle
   * - ``c_commands_back_to_back``
     - top
     - the command executor taking the next ring entry in the cycle after it
       handed a command to the sequence tracker
   * - ``c_placement_stall``
     - top
     - a placement record held by the placement engine
   * - ``c_completion_ring_stall``
     - top
     - a completion entry waiting on a full completion ring
   * - ``c_unsolicited_ring_full``
     - top
     - an unsolicited slot asked for while the unsolicited ring is full
   * - ``c_login_removed_with_exchanges``
     - top
     - a reclaim pass terminating an exchange of a removed or re-logged login
   * - ``c_full_slot``
     - timer wheel
     - a wheel row written with every SSB of the build armed in one slot
   * - ``c_lag_full``
     - timer wheel
     - the drain lagging the tick by the whole wheel
   * - ``c_arm_beside_drain``
     - timer wheel
     - an arm written while a row is being drained
   * - ``c_check_stall``
     - timer wheel
     - a timer check held by the sequence tracker
   * - ``c_recheck_read``
     - timer wheel
     - a row read again, ahead of the due slots, for an arm that came after its due count was taken
   * - ``c_lag_past_revolution``
     - timer wheel
     - the drain lagging the tick by more than one revolution
   * - ``c_bucket_and_cam_full``
     - exchange lookup
     - an open refused because its hash bucket and the CAM are both full
   * - ``c_exchanges_exhausted``
     - exchange lookup
     - an open refused because no ESB index is free
   * - ``c_update_wait``
     - exchange lookup
     - a commit, delete, free or end pass report held by the sequence tracker
   * - ``c_two_returns_after_return``
     - exchange lookup
     - two ESB indices returned to the free list in one cycle, right after another return
   * - ``c_write_bursts_in_flight``
     - placement
     - 32 data write bursts in flight
   * - ``c_queued_frame``
     - placement
     - a held, ring or dropped frame waiting in the queue beside the held slot
   * - ``c_throttled_held_burst``
     - placement
     - a write burst of a throttled held frame planned
   * - ``c_update_during_walk``
     - login reclaim
     - a login map update offered while the pass walks the map
   * - ``c_walk_row_updated``
     - login reclaim
     - a walk read granted while an update of the same row is offered
   * - ``c_terminate_stall``
     - login reclaim
     - a termination request held by the sequence tracker
   * - ``c_write_requesters_meet``
     - AXI manager
     - all three write requesters valid in one cycle
   * - ``c_read_requesters_meet``
     - AXI manager
     - all three read requesters valid in one cycle
   * - ``c_login_command_waits``
     - registers
     - a login command held by the login table
   * - ``c_fifo_full``
     - FIFO
     - a push offered to a full FIFO
   * - ``c_full_burst``
     - command fetch
     - a command ring read of eight entries
   * - ``c_bursts_overlap``
     - command fetch
     - a command ring read requested while three or more are outstanding
   * - ``c_buffer_full``
     - command fetch
     - every one of the 64 entry credits in use
   * - ``c_limit_floor_full``
     - command fetch
     - the read-ahead limit at its floor of 16 entries with all 16 credits in use
   * - ``c_tx_stall``
     - transmit sequencer
     - the MAC holds back a transmit transfer
   * - ``c_all_slots``
     - transmit sequencer
     - all 16 sequencer slots active with a command waiting
   * - ``c_all_contexts``
     - transmit sequencer
     - every sequence context in use while a slot is free
   * - ``c_read_error_end``
     - transmit sequencer
     - a sequence ends with a payload read error
   * - ``c_stopped_end``
     - transmit sequencer
     - a sequence ends stopped by an abort, close or termination
   * - ``c_queue_full``
     - transmit sequencer
     - a transmit command waits for a free queue entry
   * - ``c_lead_wait``
     - transmit sequencer
     - a complete frame at the head of the record queue waiting for the lead
   * - ``c_lead_none_left``
     - transmit sequencer
     - a frame taken before the lead is reached, because no reserved row is left to arrive

2 Coverage
==========

``make coverage`` builds every test model again with Verilator line and user
coverage (``--coverage-line --coverage-user``) and runs every test of
``make test`` on it, the expected failures included. Line and branch points
are placed in the RTL only, because the testbench, checkers and reference
model are marked off in a Verilator configuration file, which leaves their
cover properties counted. The data of all tests is merged with
``verilator_coverage``, and a report script checks it against the figures
below and writes the report to ``build/coverage/report.txt``. An annotated
copy of each source is written beside it.

2.1 Figures
-----------

The RTL is every file of the build lists at the time of the run, with the
include files that hold code, so a unit that joins the lists is counted from
its first run. The figures are summed over all builds and instances, and a
point counts as reached when any test reached it in any instance.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Figure
     - Counted as
   * - Line
     - a source line of a block, a branch arm or a case item, covered when
       every point that spans it was reached
   * - Branch
     - each arm of an ``if``, of a conditional operator and each case item
   * - Cover point
     - a labelled ``cover property`` of a checker, reached at least once

The target fails when lines or branches in total fall below 90%, when a
cover point of section 1.3 was never reached or is missing from the
checkers, when a test left no coverage data, when a line of the data cannot
be parsed, or when an exclusion has no reason or matches nothing. A file of
the build lists with no coverage point at all fails unless it is excluded
whole. The figures of each file and unit are reported but are not checked one
by one.

2.2 Exclusions
--------------

An exclusion removes a point from the figures only where no legal stimulus
can reach it, such as the default of a case statement that lists every value
of its selector. Each exclusion is one line of the exclusion list with three
fields: the file, the place (a line, a range of lines, a quoted piece of
source text matching every line that contains it, or ``file`` for the whole
file), and the reason. The place of a point is the first line of its
statement, and excluding it also removes the lines that the statement spans.

2.3 Results
-----------

The figures below were measured with ``make coverage`` on the RTL of this
release before two changes of the sequence tracker: the clear of a sequence's
mark in the record of accepted bytes by a middle frame below the island, and
the move of the next SEQ_CNT by a timeout past a transmit end. The run has not
been repeated on the final RTL. All 365 tests of that time ran and left their
data. 358 passed, the 6 tests on the expected-failure lists failed as listed,
and ``reclaim_small`` failed in the instrumented build only (a reclaim pass
took 41 cycles against the testbench's bound of 40, README known issue 34).
The run took 1 h 45 min with three jobs on a machine shared with a synthesis
and other work.

The target failed in that run on checks that are not figures: five cover
points of the checkers (``c_lag_past_revolution``, ``c_queued_frame``,
``c_throttled_held_burst``, ``c_lead_wait`` and ``c_lead_none_left``) were
missing from the plan, one cover property of the command fetch checker had
no label, and ``reclaim_small`` failed. The plan rows and the label
(``c_limit_floor_full``) were added afterwards, and the target was not run
again. Every cover point was reached, the fewest hits being 3
(``c_full_slot``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Line coverage
     - Branches
     - Branch coverage
   * - axi
     - 43
     - 100.00%
     - 20
     - 100.00%
   * - common
     - 41
     - 100.00%
     - 22
     - 100.00%
   * - host
     - 464
     - 100.00%
     - 165
     - 100.00%
   * - login
     - 293
     - 99.66%
     - 85
     - 98.82%
   * - lookup
     - 507
     - 99.61%
     - 158
     - 100.00%
   * - place
     - 846
     - 100.00%
     - 463
     - 99.78%
   * - reclaim
     - 141
     - 100.00%
     - 58
     - 100.00%
   * - rx
     - 179
     - 100.00%
     - 74
     - 100.00%
   * - timer
     - 117
     - 100.00%
     - 42
     - 100.00%
   * - tracker
     - 1,947
     - 99.23%
     - 567
     - 98.06%
   * - tx
     - 819
     - 100.00%
     - 256
     - 100.00%
   * - total
     - 5,397
     - 99.67%
     - 1,910
     - 99.32%

The points that no test reached are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Unreached points
   * - login
     - a remove whose S_ID is in neither a way nor the CAM
   * - lookup
     - a third pending delete for one way of the write buffer, which the
       checker asserts never happens
   * - place
     - a segment that ends before the burst room in the frame stage
   * - tracker
     - a held SSB refreshed by a write of the decide stage, the release of
       a reserved SSB when a loss discards the exchange and a second release
       in the same end pass, a frame of a discarding sequence behind its
       expected SEQ_CNT, one arm of the write stage's hold of a lookup
       update, a timer check that needs no second pass, a receive streak
       held at its limit while another source waits, which the issue choice
       rules out, and a transmit end while place 0 holds an open received
       sequence in continuously increasing mode (reached since by the unit
       test ``tracker_seqcnt``, not measured)

Four exclusions apply. The top level and the placement engine top hold only
instances and continuous assignments, the macro wrapper only a generate
choice of one instance, and the macro shape of the RAM tiles is chosen by
constant functions that run during elaboration.

Points reached only while the random initial state settles before reset are
counted too. A run of the unit tests with zero initial values, made on older
RTL, reached 4 lines and 2 branches fewer, two of them case defaults of state
machines.

3 Checks
========

The block is checked by self-checking unit and top-level testbenches, by
concurrent assertions in bound checkers, and by formal proofs of the units
whose correctness rests on ownership, order or a bounded wait. The top-level
testbench compares every completion and placed byte with the reference model.
The checkers are bound with ``bind`` to every instance of their module, in the
unit testbenches and in the top-level testbench.

The top-level scoreboard also fails a data write with any strobe set into an
exchange's buffer after the entry that handed the buffer back (the
``COMMAND_DONE`` of its close, ``ABORTED`` or ``TERMINATED``), as the
Interface Specification, section 10.2, requires. The transmit unit testbench
fails a stopped sequence of which more than two frames begin after the stop,
because only the frames already queued for the MAC may still go out
(Interface Specification, section 13). The exchange lookup checker asserts
that no header pass that could meet a transmit end listed by the sequence
tracker (its tag set by key, its ESB index by RX_ID) is issued, and that
``meet_ahead`` is high exactly one cycle after a cycle in which such a pass
was between its issue and the tracker (``a_header_after_tx_end``,
``a_meet_ahead``, ``a_header_count``). The row checker
(``cfx_rx_rows_checker``), bound in the RX unit tests and every top-level
test, fails a slot taken again before its row was returned, a row returned
while free or twice for one slot, and a read of a slot whose row has
returned.

The checkers that carry the proved properties are listed below.

.. list-table::
   :header-rows: 1
   :widths: 32 30 38

   * - Checker
     - Bound to
     - Runs in
   * - ``cfx_fifo_checker``
     - ``cfx_fifo``
     - common, RX, login, placement and reclaim unit tests, top-level tests
   * - ``cfx_tracker_free_list_checker``
     - ``cfx_tracker_free_list``
     - sequence tracker unit tests, top-level tests
   * - ``cfx_xlookup_free_checker``
     - ``cfx_xlookup_free``
     - exchange lookup unit tests, top-level tests
   * - ``cfx_uns_alloc_checker``
     - ``cfx_uns_alloc``
     - host queue unit tests, top-level tests
   * - ``cfx_axi_arbiter_checker``
     - ``cfx_axi_arbiter``
     - AXI manager unit tests, top-level tests
   * - ``cfx_timer_wheel_checker``
     - ``cfx_timer_wheel``
     - timer wheel unit tests, top-level tests
   * - ``cfx_reclaim_map_checker``
     - ``cfx_reclaim_map``
     - login reclaim unit tests, top-level tests

4 Formal Proofs
===============

4.1 Method
----------

Each proved unit has a wrapper in ``dv/formal`` that instantiates it at the
smallest size at which its property can fail, and a SymbiYosys file of the
same name, whose tasks are the jobs of ``make formal``. The unit inputs are free. The wrapper holds reset in the first
cycle, and reset can be asserted again at any later cycle. Properties are
immediate assertions under the clock, which is the form Yosys proves. The
same properties are written as concurrent assertions in the unit's checker,
under the same names, so the simulations check them at full size.

Where a property speaks of one index, SSB or slot, the solver chooses it. It
is held in a register that has no reset and keeps its value, because the
``anyconst`` attribute is not read by the ``read_slang`` front end. Every
reachable choice is covered by the proof.

The k-induction jobs add assertions on internal state (prefixed ``h_``) that
make the properties inductive. They state where each free index, armed bit or
queued update is held, and they are proved along with the properties. The
``abc pdr`` jobs find their own invariants.

Every SymbiYosys file also has a cover task. It reaches the cover statements
of its wrapper (prefixed ``c_``), which show that the assumptions leave the
interesting cases reachable and that each wait bound is reached, the timer
wheel's for bit 1. These bounds are therefore exact.

4.2 Environment Rules
---------------------

The proofs assume the rules below of the logic around each unit. Each rule is
also an assertion of the unit's checker, so every simulation checks that the
block keeps it. The lag rule of the timer wheel's slot choice job is the
exception: it only narrows that proof, and the lag does pass a revolution in
simulation (``c_lag_full``).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - Rule
   * - ``cfx_tracker_free_list``
     - An index is popped only while ``available`` is high and is returned only by its holder (``a_pop_available``, ``a_push_held``).
   * - ``cfx_xlookup_free``
     - An index is taken only while ``ready_valid`` is high and is returned only by its holder, two returns in one cycle carry different indices, and returns come only while ``room`` is high (``a_take_ready``, ``a_free_held``, ``a_return_held``, ``a_returns_distinct``, ``a_return_room``). The exchange lookup keeps the last rule by holding back the tracker's updates.
   * - ``cfx_xlookup_wbuf``
     - Inserts and deletes come only while ``room`` is high, and the tag RAM port is granted only to a drain request and always to one while the buffer asks for priority (``a_wb_room``, ``a_wb_grant_request``, ``a_wb_drain_first``). Row data read from the RAM is free.
   * - ``cfx_uns_alloc``
     - The host moves ``UNS_CONSUMER`` only over reserved slots (``a_consume_reserved``). It may pass a slot whose descriptor is written before the fill has advanced ``UNS_PRODUCER``.
   * - ``cfx_timer_wheel``
     - Arms name an SSB of the build (``a_arm_index_range``). For the slot choice job, no tick comes while the wheel is 63 or more ticks behind, so the lag stays under one revolution.
   * - ``cfx_reclaim_map``
     - An offered update and a walk request are held until taken, and update index and slot bits above the build's counts are zero (``a_update_held``, ``a_walk_held``, ``a_update_range``).

4.3 Results
-----------

The table below lists every proof of ``make formal`` with the time measured on
an eight-core machine shared with other jobs (load average about 8). Every proof is complete, by
``abc pdr`` or by k-induction with ``smtbmc``. No job is a bounded check, and
no property failed on the design.

.. list-table::
   :header-rows: 1
   :widths: 17 17 40 14 6 6

   * - Unit
     - Size
     - Properties
     - Engine
     - Result
     - Time
   * - ``cfx_fifo``
     - depth 2, width 2
     - count follows the transfers, no overflow, ready and valid from the count, held output, empty after reset, data leave in order with nothing lost or duplicated (against a reference queue)
     - smtbmc yices, k-induction
     - proved
     - 1 s
   * - ``cfx_fifo``
     - depth 4, width 2
     - as above
     - smtbmc yices, k-induction
     - proved
     - 1 s
   * - ``cfx_tracker_free_list``
     - 4 SSBs
     - a popped index is never held, free count plus held count is the depth, a free index is available within 3 cycles
     - abc pdr
     - proved
     - 23 s
   * - ``cfx_xlookup_free``
     - 4 ESBs
     - a ready index is in range and never held, free count plus held count is the exchange count, a free index is ready within 1 cycle, no staging overflow
     - abc pdr
     - proved
     - 16 s
   * - ``cfx_xlookup_free``
     - 16 ESBs, any index values
     - no staging overflow with returns only while ``room`` is high
     - abc pdr
     - proved
     - 1 s
   * - ``cfx_xlookup_wbuf``
     - 16 sets, 8 rows
     - no new row without a free one, no third conditional delete of a way before its row is read
     - smtbmc yices, k-induction
     - proved
     - 6 s
   * - ``cfx_uns_alloc``
     - ring of 2, 4 or 8 slots, size fixed, consumer zero at reset
     - slots are reserved in ring order with the phase flipping at the wrap, a slot is never reserved again before the host consumes it, used slots never exceed the ring size less one, ready exactly while a slot is free, ``UNS_PRODUCER`` advances by one per fill, fill events follow their inputs
     - abc pdr
     - proved
     - 2 s
   * - ``cfx_axi_arbiter``
     - 2 requesters
     - at most one grant, only to a requester, none when disabled, one whenever enabled with a request, a held request passes at most one grant of each other requester
     - abc pdr
     - proved
     - 1 s
   * - ``cfx_axi_arbiter``
     - 3 requesters
     - as above
     - abc pdr
     - proved
     - 1 s
   * - ``cfx_timer_wheel``
     - 64 SSBs, 64 slots
     - a slot holding an armed bit is never skipped, a bit is scanned only once per arm and only while armed when its row was read, a check leaves only for a scanned bit
     - smtbmc bitwuzla, k-induction
     - proved
     - 3 s
   * - ``cfx_timer_wheel``
     - 64 SSBs, 64 slots, output always ready
     - the check of bit n leaves at most n + 3 cycles after its row is read
     - smtbmc bitwuzla, k-induction
     - proved
     - 21 s
   * - ``cfx_timer_wheel``
     - 64 SSBs, 64 slots, lag under one revolution
     - an armed bit in a row that is not marked is due after the take position, so it is read at the latest when its due count is taken, and a marked row is read before any slot in tick order
     - smtbmc bitwuzla, k-induction
     - proved
     - 23 s
   * - ``cfx_reclaim_map``
     - 32 ESBs (2 rows), 2 logins
     - a walk read returns every update offered up to its cycle, every cycle a walk request waits is spent on the read or the write of an update, a walk request is granted within 2 cycles, no walk read during initialisation
     - smtbmc bitwuzla, k-induction
     - proved
     - 5 s

The eight cover tasks took 20 s together, and the whole target ran in 119 s.
Each of the FIFO, SSB free list, unsolicited allocator, login map and timer
wheel slot choice proofs was also run once on a copy of its unit with a
one-line fault (a count that does not fall, a read pointer that does not
advance, a full test one slot early, a walk read that ignores queued updates,
a late arm whose row is not marked), and each failed.

4.4 What the Proofs Leave Out
-----------------------------

The time from a slot coming due to the read of its row is not bounded by a
proof. It depends on the lag, on the drains of earlier slots and on the output
backpressure, and the interface specification, section 9.3, gives its limit.
The proofs cover the slot choice, which keeps every arm in the revolution it
is due in, and the path from the read of the row onward, the bound job with
the output always ready. The slot choice is proved with the lag under one
revolution, so the step back of the lag at two revolutions is covered by the
unit tests only. The wheel's RAM and flops are
at the size of the smallest build, because the slot count is fixed.

The free lists are proved with four indices. Their RAM and staging queues
wrap at this size, but the staging queue of the SSB free list never fills,
because there are no more indices than entries. The ESB free list staging
bound is proved at 16 indices with the index values left free.

The payload rows of the receive path and their return ahead of the release
pointer (Coalinga-FC2 Microarchitecture, section 3.1) have no proof. The row
checker of section 3 covers them in simulation, and the bound that keeps the
release walk ahead of the ingress rests on a count, not on a proof.

The proofs read the behavioural model of ``cfx_ram_sp``, which is the view of
every simulation build without ``CFX_ASAP7``. The macro view is covered by the
ASAP7 unit test builds.

5 Running the Proofs
====================

``make formal`` runs every job in turn under ``build/formal`` and writes the
result and time of each to ``build/formal/summary.txt``. A job passes only
when SymbiYosys reports PASS. A failed or undecided proof, or a job that runs
past ``FORMAL_TIMEOUT`` (240 s), fails the target. The jobs need ``sby`` with
the ``yosys-abc`` and ``bitwuzla`` or ``yices-smt2`` solvers on the path. One
job by hand, from ``dv/formal``:

.. code-block:: sh

   sby -f --prefix ../../build/formal/cfx_timer_wheel cfx_timer_wheel.sby bound

6 Sign-off
==========

6.1 Layout
----------

The default block maps to about 618,000 cells, far past the 40,000 up to
which the whole block is laid out, and its transmit sequencer alone holds
225,738 cells at every build size. ``make pnr`` therefore lays out units of
the default build one at a time, each with the stock OpenROAD flow from
``syn/config.mk`` and ``syn/constraint.sdc`` with ``DESIGN_NAME`` set to the
unit. The units are named in ``PNR_UNITS``, and the default is the register
unit ``cfx_regs`` (7,218 cells after synthesis), because a layout of about
30,000 cells takes an hour on the project machines.

Each layout is read back by ``syn/pnr_check.tcl`` in OpenROAD, which fails the
target on any of the criteria below.

.. list-table::
   :header-rows: 1

   * - Criterion
     - Read from
   * - every net routed
     - the final database, where every signal net with two or more pins must
       have a wire
   * - no router DRC violation
     - the detailed router's violation report
   * - no negative setup slack at WC and BC
     - OpenSTA on the final netlist with its extracted parasitics and
       propagated clocks, at both corners
   * - no negative hold slack at WC and BC
     - the same timing run

6.2 Netlist checks
------------------

The top-level smoke test runs with the netlist of every laid-out unit in
place of its RTL (``top_gate_smoke``). The other units stay in RTL, because
the testbench's bound checkers and observation points reach into them. The
flops of the netlist are simulated with ``dv/gate/cfx_gate_cells.v``, because
Verilator takes no UDP, and the combinational cells with the ASAP7 models of
the flow.

``dv/gate/cfx_gate_reset_tb.v`` runs the synthesized block of ``make synth``
in Icarus from an unknown state, with the library's own sequential models and
the fakeram models of ``rtl/macros``. Reset is held for 16 cycles with every
handshake input idle and every data input unknown. Every handshake output
(``s_rx_ready``, ``m_tx_valid``, the AXI valid and ready outputs,
``s_apb_pready``, ``s_apb_pslverr``) and ``irq`` must then be known in each of
the 200 cycles after reset.

6.3 Results
-----------

The figures below come from ``make pnr`` on the default ``PNR_UNITS``. The
layout of ``cfx_regs`` took about two hours on a machine shared with other
builds, most of it in detailed routing.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
   * - unrouted nets, ``cfx_regs``
     - 0
   * - router DRC violations, ``cfx_regs``
     - 0
   * - worst setup slack, WC and BC
     - 1,548.90 ps and 1,950.60 ps
   * - worst hold slack, WC and BC
     - 35.48 ps and 29.70 ps
   * - clock insertion delay, WC and BC
     - 120 to 143 ps and 65 to 81 ps
   * - core area, ``cfx_regs``
     - 1,052 um2 at 42% utilization
   * - ``top_gate_smoke`` with the routed netlist of ``cfx_regs``
     - passes
   * - reset from X, whole block
     - not run

No other unit has been laid out. The reset check from X has not run on the
whole block, because no synthesized netlist of the block was at hand when the
layout finished, so ``make pnr`` fails.
