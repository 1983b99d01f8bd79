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
in checkers bound to the RTL, which are on in every test.

``make test`` runs every test below. A test that fails for a known reason is
listed with that reason in the expected-failure list beside its testbench and
is still run.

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
       ``top_reclaim_window``, ``top_r5_slot_reuse``,
       ``top_r12_reclaim_idle``
     - ``login_default``, ``login_small``, ``login_asap7``,
       ``reclaim_*``
   * - Exchange lookup
     - ``top_tag_full``, ``top_r1_stale_writeback``,
       ``top_r6_tag_forwarding``, ``top_r9_oxid_reuse``
     - ``lookup_*``
   * - Sequences
     - ``top_duplicates``, ``top_seqcnt_wrap``, ``top_offset_modes``,
       ``top_random_reverse``, ``top_limits``, ``top_seq_rules``,
       ``top_c5_first_frame_offset``, ``top_model_s1`` to ``top_model_s12``
     - ``tracker_directed``, ``tracker_wrap``, ``tracker_random*``,
       ``tracker_reference*``, ``tracker_full``
   * - Error policy and delivery
     - ``top_policy_refused``, ``top_loss_process``,
       ``top_loss_discard_seq``, ``top_loss_discard_exch``,
       ``top_c1_ring_full_loss``, ``top_c3_boundary_loss``,
       ``top_wide_c3_gap_before_limit``, ``top_wide_c4_gap_after_discard``,
       ``top_wide_c5_write_error_held``, ``top_wide_c6_refused_copy``
     - ``tracker_reference*``
   * - Timeout
     - ``top_timeout_policies``, ``top_timeout_edge``,
       ``top_timeout_tick1``, ``top_timeout_tick_max``,
       ``top_timeout_wrap``, ``top_timeout_full_slot``,
       ``top_timeout_held``, ``top_r4_held_bound``
     - ``timer_*``, ``tracker_timer``
   * - Abort
     - ``top_abort``, ``top_timeout_abort_close``,
       ``top_wide_c1_abts_discarding``, ``top_wide_c2_aborted_highest``
     - ``tracker_directed``
   * - Termination
     - ``top_close``, ``top_close_open``, ``top_reclaim_remove``,
       ``top_reclaim_relogin``, ``top_reclaim_window``
     - ``tracker_timer``, ``reclaim_*``
   * - Placement
     - ``top_fill_bytes``, ``top_page_shift``, ``top_axi_errors``,
       ``top_backpressure``, ``top_r8_axi_headroom``
     - ``place_*``, ``axi_manager*``
   * - Host rings
     - ``top_commands``, ``top_cmd_precedence``, ``top_c2_command_reuse``,
       ``top_ring_full``, ``top_cpl_ring_full``
     - ``host_queues*``
   * - Registers
     - ``top_registers``, ``top_reg_details``, ``top_drop_precedence``
     - ``host_regs*``, ``host_header``
   * - Requests that meet
     - ``top_cmd_precedence``, ``top_close_open``, ``top_timeout_edge``,
       ``top_timeout_abort_close``, ``top_model_p1`` to ``top_model_p5``,
       ``top_r2_late_frame``, ``top_reclaim_window``
     - ``tracker_reference*``, ``lookup_*``
   * - Context accesses
     - ``top_ctx_access``, ``top_r10_ram_access``, and the RAM monitor in
       every top-level test
     - ``tracker_*``
   * - Performance
     - ``top_rate``, ``top_latency``, ``top_r11_write_latency``,
       ``top_idle``, ``top_min_rate``, ``top_mid_rate``
     -
   * - Transmit sequencing
     - ``top_r7_tx_interleave``
     -
   * - RAM, FIFO and clock-gate wrappers
     -
     - ``common_*``, the ``_asap7`` unit tests

The reference model has a self-test of its own (``top_model_selftest``).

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
   * - ``c_bucket_and_cam_full``
     - exchange lookup
     - an open refused because its hash bucket and the CAM are both full
   * - ``c_exchanges_exhausted``
     - exchange lookup
     - an open refused because no ESB index is free
   * - ``c_write_bursts_in_flight``
     - placement
     - 32 data write bursts in flight
   * - ``c_update_during_walk``
     - login reclaim
     - a login map update offered while the pass walks the map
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

The figures below were measured with ``make coverage`` on the default build
lists, which do not yet hold the transmit sequencer. All 178 tests ran, 18 of
them on the expected-failure lists, and every test left its data. The run took
25 minutes from an empty compiler cache and 9 minutes with a filled one, with
two model builds of two compiler jobs each on a machine shared with other
work.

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
     - 35
     - 100.00%
     - 18
     - 100.00%
   * - host
     - 429
     - 100.00%
     - 145
     - 100.00%
   * - login
     - 289
     - 99.65%
     - 81
     - 98.77%
   * - lookup
     - 482
     - 99.59%
     - 150
     - 100.00%
   * - place
     - 585
     - 100.00%
     - 269
     - 99.63%
   * - reclaim
     - 129
     - 100.00%
     - 48
     - 100.00%
   * - rx
     - 137
     - 100.00%
     - 50
     - 100.00%
   * - timer
     - 100
     - 100.00%
     - 34
     - 100.00%
   * - tracker
     - 1,423
     - 99.30%
     - 377
     - 97.61%
   * - total
     - 3,652
     - 99.64%
     - 1,192
     - 99.08%

Every cover point of section 1.3 was reached. ``c_reclaim_meets_frame`` is
reached only by ``top_reclaim_window``, which is on the expected-failure list.
The points that no test reaches are listed below.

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
     - a segment that ends before the burst room in the plan stage
   * - tracker
     - a held SSB refreshed by a write of the decide stage, the release of
       a reserved SSB when a loss discards the exchange and a second release
       in the same end pass, a frame of a discarding sequence behind its
       expected SEQ_CNT, a timer check that needs no second pass, and a
       receive streak held at its limit while another source waits, which
       the issue choice rules out

Four exclusions apply. The top level and the placement engine top hold only
instances and continuous assignments, the macro wrapper only a generate
choice of one instance, and the macro shape of the RAM tiles is chosen by
constant functions that run during elaboration.

Points reached only while the random initial state settles before reset are
counted too. A run of the unit tests with zero initial values reached 4 lines
and 2 branches fewer, two of them case defaults of state machines.
