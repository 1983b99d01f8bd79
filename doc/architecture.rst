==========================================
Coalinga-FC2 Microarchitecture
==========================================

1 Structure
===========

The engine is a chain of units that every received frame passes through in
order, followed by the host side. Each unit is a set of ``cfx_`` modules in its
own folder of ``rtl/``, has its own clock gate, and talks to its neighbours
through valid/ready interfaces that carry the records of ``cfx_defs.vh``.

::

   MAC rx ──► rx ingress ──► login table ──► exchange lookup ──► sequence tracker ──► placement ──► AXI manager ──► host memory
                 │ payload buffer ─────────────────────────────────────────────────►│                 ▲
                 ▼                                                                   ▼                 │
               drops                                          host queues ◄── events (completions) ────┤
                                                       (command ring, completion ring, unsolicited ring)│
                                               APB ──► registers ──► login commands                     │

.. list-table:: Units
   :header-rows: 1

   * - Unit
     - Folder
     - Top module
     - Owns
   * - RX ingress
     - ``rtl/rx``
     - ``cfx_rx_ingress``
     - classification, hashes, frame numbering, payload buffer RAM
   * - Login table
     - ``rtl/login``
     - ``cfx_login_table``
     - login index RAM and CAM, login RAM, liveness flops, per-login sequence counters, login commands
   * - Exchange lookup
     - ``rtl/lookup``
     - ``cfx_xlookup``
     - tag RAM, overflow CAM, ESB index free list, pending inserts
   * - Sequence tracker
     - ``rtl/tracker``
     - ``cfx_seq_tracker``
     - context pipeline, ESB RAM, SSB RAM, SSB free list, error policy, abort
   * - Placement engine
     - ``rtl/place``
     - ``cfx_place``
     - scatter RAM, realignment, data and ring write trackers
   * - AXI manager
     - ``rtl/axi``
     - ``cfx_axi_manager``
     - arbitration, IDs, response routing
   * - Host queues
     - ``rtl/host``
     - ``cfx_host_queues``
     - command fetch, completion writer, unsolicited slot allocation
   * - Registers
     - ``rtl/host``
     - ``cfx_regs``
     - APB, register file, drop counters, interrupt
   * - Login reclaim
     - ``rtl/reclaim``
     - ``cfx_reclaim``
     - login map RAM, map update queue, reclaim pass
   * - Timer wheel
     - ``rtl/timer``
     - ``cfx_timer_wheel``, ``cfx_timer_tick``
     - tick prescaler, tick counter, wheel RAM, nonempty flags, drain row
   * - Common
     - ``rtl/common``
     - ``cfx_ram_sp``, ``cfx_clock_gate``, ``cfx_fifo``
     - wrappers

2 Operation Records
===================

RX ingress turns every frame that it does not drop into two operations: a
header pass at the header transfer and an end pass at the last transfer. A
frame without payload gives both from its one transfer, in two cycles. Each
operation is one ``CFX_RXOP`` record. The login table adds a ``CFX_LKL``
result and the exchange lookup a ``CFX_XLU`` result beside it, so the sequence
tracker sees the record and both results. No unit removes an operation from
the chain: a unit that decides to drop a frame writes the drop reason into its
result, later units pass it through, and the sequence tracker tells the
placement engine to release the frame's payload. This keeps the payload
buffer, which is freed in frame order, consistent with the chain.

Frame numbers count the frames that RX ingress forwards, from zero after
reset, and travel in the record so that monitors can attribute RAM accesses to
frames. The end pass carries the handle, length, CRC result and oversize flag.
Its header fields are not used.

3 Unit Interfaces
=================

Every valid/ready interface transfers in a cycle where both are high. A valid
never falls and its data never changes before the transfer. Widths in the
tables are given with the default build. Ports named ``busy`` are high while
the unit holds any work or state that needs its clock.

3.1 RX ingress
--------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_rx_*``
     - in/out
     - 
     - MAC receive stream, as at the top level
   * - ``cfg_rx_enable``, ``cfg_port_id``, ``cfg_fcp_type``
     - in
     - 1, 24, 8
     - register fields
   * - ``init_done``
     - in
     - 1
     - every unit has finished initialising; ``s_rx_ready`` is low until then
   * - ``m_op_valid``, ``m_op_ready``, ``m_op_data``
     - out/in/out
     - 1, 1, ``CFX_RXOP_W``
     - operation records to the login table
   * - ``s_pbuf_rd_valid``, ``s_pbuf_rd_ready``, ``s_pbuf_rd_row``
     - in/out/in
     - 1, 1, 8
     - payload row read request from the placement engine
   * - ``m_pbuf_rd_valid``, ``m_pbuf_rd_data``
     - out
     - 1, 512
     - read data, the cycle after the request is accepted, beat 0 in bits 255:0
   * - ``pbuf_write_row``
     - out
     - 9
     - row pointer with wrap bit: every row before it holds its final data
   * - ``pbuf_write_frame``
     - out
     - 16
     - count of forwarded frames whose last transfer is stored; it moves with ``pbuf_write_row`` when a frame's final row is written, and at the header of a frame without payload
   * - ``s_pbuf_release_row``
     - in
     - 9
     - row pointer with wrap bit: the first row still in use by the placement engine
   * - ``m_drop_valid``, ``m_drop_reason``
     - out
     - 1, 4
     - a frame dropped here, at its last transfer (``CRC``, ``D_ID``, ``OX_ID``)
   * - ``busy``
     - out
     - 1
     - 

A frame's payload starts at a new 512-bit row, so its handle (the start row
with the wrap bit) locates every beat: beat ``k`` is in row ``handle + k/2``,
half ``k mod 2``. Rows are written whole; the final row of a frame is written
at its last beat. Ingress takes no new payload beat when the row it would fill
is still in use by the placement engine. A payload longer than ``MAX_PAYLOAD``
is stored up to ``MAX_PAYLOAD`` bytes and the rest is discarded, and the end
pass has the oversize flag set.

The ``D_ID`` and ``OX_ID`` filters act at the header transfer, so a frame that
fails them gives no record and stores no payload. Its drop is reported two
cycles after its last transfer, because the CRC flag arrives only there. The
reason is ``CRC`` when that flag is bad and the filter's reason otherwise. A
frame without payload carries its CRC flag on the header transfer.

3.2 Login table
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_op_*``
     - in
     - 
     - records from RX ingress
   * - ``m_op_valid``, ``m_op_ready``, ``m_op_data``, ``m_op_login``
     - out/in/out/out
     - 1, 1, ``CFX_RXOP_W``, ``CFX_LKL_W``
     - records with the login result to the exchange lookup
   * - ``s_cmd_valid``, ``s_cmd_ready``, ``s_cmd_op``, ``s_cmd_slot``, ``s_cmd_s_id``, ``s_cmd_param``
     - in/out/in/in/in/in
     - 1, 1, 2, 9, 24, 64
     - login command from the registers
   * - ``m_cmd_done``, ``m_cmd_error``
     - out
     - 1, 3
     - one-cycle pulse with the error code when a command finishes
   * - ``live_valid``, ``live_gen``
     - out
     - 512, 2048
     - liveness flops: valid bit and generation of every slot (slot ``i`` in ``live_gen[4i+3:4i]``)
   * - ``s_param_rd_valid``, ``s_param_rd_slot``, ``m_param_rd_data``
     - in/in/out
     - 1, 9, 64
     - login RAM read for the sequence tracker, always accepted, data the next cycle
   * - ``s_seq_inc_valid``, ``s_seq_inc_slot``, ``s_seq_dec_valid``, ``s_seq_dec_slot``
     - in
     - 1, 9, 1, 9
     - open-sequence counter updates (both may occur in one cycle)
   * - ``s_seq_query_slot``, ``m_seq_query_count``
     - in/out
     - 9, 8
     - counter read, data the next cycle, updates of that cycle included
   * - ``m_stale_valid``, ``m_stale_slot``
     - out
     - 1, 9
     - a re-login or remove was accepted: start the reclaim pass of the slot
   * - ``s_pass_done``
     - in
     - 1
     - the reclaim pass has ended; the waiting re-login or remove reports done in the next cycle
   * - ``init_done``, ``busy``
     - out
     - 1, 1
     - 

The login result of a header pass of class context or ABTS gives the slot and
its current generation when the S_ID is installed (``HIT``), or the drop reason
``NO_LOGIN``. Other records pass with a zero result. A login command is
accepted only in a cycle when no header pass is in the index stage, and takes
effect for every header pass that enters the index stage after it.

3.3 Exchange lookup
-------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_op_*``, ``s_op_login``
     - in
     - 
     - records from the login table
   * - ``m_op_valid``, ``m_op_ready``, ``m_op_data``, ``m_op_login``, ``m_op_lookup``
     - out
     - 
     - records with both results to the sequence tracker
   * - ``live_valid``, ``live_gen``
     - in
     - 512, 2048
     - from the login table
   * - ``s_commit_valid``, ``s_commit_keep``
     - in
     - 1, 1
     - resolves the oldest unresolved open or replace: keep (1) writes the tag, abandon (0) returns the ESB index
   * - ``s_delete_valid``, ``s_delete_esb``, ``s_delete_set``, ``s_delete_way``, ``s_delete_in_cam``
     - in
     - 1, 12, 11, 4, 1
     - delete the tag at this place if it still names this ESB
   * - ``s_free_valid``, ``s_free_esb``
     - in
     - 1, 12
     - return an ESB index to the free list
   * - ``init_done``, ``busy``
     - out
     - 1, 1
     - 

The lookup result is ``BY_RX_ID`` for a frame with RX_ID other than FFFFh (the
ESB index is the RX_ID, or the drop reason is ``RX_ID`` when it is out of
range), ``HIT`` with the ESB index, ``OPEN`` with a provisional ESB index and
the set and way (or CAM entry) reserved for the tag, ``REPLACE`` as ``OPEN``
plus the old ESB index, or ``NONE`` with a drop reason (``NO_EXCHANGE``,
``REFUSED``, ``NO_LOGIN``). A header pass whose set has an unresolved open or
replace waits in the lookup until that one is resolved. Resolved inserts and
deletes wait in a write buffer that later lookups read first.

3.4 Sequence tracker
--------------------

The sequence tracker receives the records with both results, host operations,
timer checks from the wheel, terminations from the reclaim unit and the
unsolicited slot reservation. It drives the placement records, the lookup
commits, deletes and frees, the login RAM reads and sequence counter updates,
the wheel arms and disarms, the login map updates and the drop events. Its
ports are listed in the table of section 3.7.

The context pipeline issues one operation per cycle through the stages E (ESB
read), S (SSB read), D (decide) and W (write and side effects). Its modules
are listed below.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``cfx_seq_tracker``
     - stage registers, held register of the frame between its passes, free list and queues
   * - ``cfx_tracker_issue``
     - operation sources and the issue choice
   * - ``cfx_tracker_operands``
     - read network: held register, write leaving W, write buffers, RAM; refresh of read operands up to D
   * - ``cfx_tracker_store``
     - ESB and SSB RAMs, their one-entry write buffers, ESB clearing after reset
   * - ``cfx_tracker_decide``
     - decision stage; picks the result of the module for the operation
   * - ``cfx_tracker_header``, ``cfx_tracker_end``
     - header pass plan and end pass decision of a received frame
   * - ``cfx_tracker_host``, ``cfx_tracker_terminate``, ``cfx_tracker_timer``
     - host commands, terminations, timer checks
   * - ``cfx_tracker_events``
     - stage W: placement records in entry order, free-list returns, counter updates, wheel and map requests
   * - ``cfx_tracker_free_list``
     - SSB free list

RX operations have priority. The other sources share one issue slot in four
while RX operations wait, in this order: the second pass of a close, the
second pass of a timer check, terminations of replaced exchanges, new timer
checks, host commands and reclaim terminations. A close is issued as two
back-to-back passes. One timer check at a time is between its passes, and
its second pass is issued once its first pass has left D with the exchange
found in the SSB.

A header pass waits at issue while the end pass of the frame before it, which
moves the sequence pointers of the same exchange, is in E, S or D. A header
pass or a host command of an exchange also waits while the second pass of a
check of that exchange is in E, S or D, because a timeout ends a sequence
without writing its SSB, so the refresh of a later operation's operands could
not bring the row of the sequence that becomes the youngest.

The wheel slot of an open sequence is kept in its sequence place of the ESB,
in the bits that hold the next SEQ_CNT of an ended sequence, so that a
decision that releases both sequences of an exchange knows both slots. The
decide stage turns every SSB it returns to the free list into a disarm when
the SSB was open in the row before the operation, and the end pass that opens
a sequence and a check that finds it alive each add one arm. W sends them in
that order, at most three per operation.

3.5 Placement engine
--------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_plop_valid``, ``s_plop_ready``, ``s_plop_data``
     - in
     - 1, 1, ``CFX_PLOP_W``
     - frame commands, verdicts and events from the sequence tracker, in order
   * - ``m_pbuf_rd_*``, ``s_pbuf_rd_*``, ``pbuf_write_row``, ``pbuf_write_frame``, ``m_pbuf_release_row``
     - 
     - 
     - payload buffer side, the other end of section 3.1
   * - ``s_load_valid``, ``s_load_ready``, ``s_load_list_addr``, ``s_load_count``, ``s_load_base``
     - in
     - 1, 1, 64, 16, 13
     - scatter load for a posted buffer
   * - ``m_load_done``, ``m_load_error``
     - out
     - 1, 1
     - pulse when the load finished; error on a read response error
   * - ``m_dw_*``, ``m_rw_*``
     - 
     - 
     - data and ring write requesters of the AXI manager (section 3.6)
   * - ``m_sr_*``
     - 
     - 
     - page list read requester
   * - ``m_event_valid``, ``m_event_ready``, ``m_event_data``
     - out/in/out
     - 1, 1, 256
     - completion entries, released after every earlier data write has its response
   * - ``m_uns_filled_valid``, ``m_uns_filled_error``
     - out
     - 1, 1
     - a ring slot is complete (descriptor written and acknowledged), in slot order
   * - ``cfg_uns_base``
     - in
     - 64
     - unsolicited ring base
   * - ``busy``
     - out
     - 1
     - 

A frame command of mode cut-through starts writing as soon as rows of its
payload are in the buffer. A held frame waits for its verdict. Frames are
written in order. An event is released to the host queues only after every
data and ring write issued before it has its response, and it carries the
write error flag of its exchange when one of those responses was an error.

The engine is a chain of modules, one for each step, listed below in the
order a frame passes through them.

.. list-table:: Placement modules
   :header-rows: 1

   * - Module
     - Step
   * - ``cfx_place_intake``
     - record queue, split into frame commands, verdicts and events; verdict queue; tags each event with the number of verdicts before it
   * - ``cfx_place_addr``
     - six-stage address pipeline: buffer position, scatter entry, scatter RAM read, first page segment, start address; frame context queue
   * - ``cfx_place_load``
     - page list reads into the scatter RAM
   * - ``cfx_place_plan``
     - current frame: rows known to be stored, burst size at 512-byte and page boundaries, verdict, ring slot, discarded cut-through frames
   * - ``cfx_place_command``
     - burst stage, then row fetch, beat and write address commands and data burst owners
   * - ``cfx_place_aw``
     - write address issue to the data requester and the ring path, at most 32 data bursts in flight
   * - ``cfx_place_wgen``
     - row fetch, two-row window, beat pair select and byte rotation into the output queue, strobes cleared for discarded cut-through frames
   * - ``cfx_place_ring``
     - unsolicited slot payload and descriptor writes
   * - ``cfx_place_event``
     - event release order and write error marks

Every event carries a tag, the number of verdicts received before it, and
every frame gets an index, the number of frames planned before it. An event
leaves once every frame with a lower index has completed planning, every data
burst of those frames has its response applied to the marks, and every ring
slot of those frames is filled. Indexes are 10 bits wide and compared as
wrapped differences, which is exact only while every index in use lies less
than 512 behind the next index to be given. The intake therefore holds
verdicts while the oldest frame in planning, data burst owner, event or ring
slot is 508 or more behind. The hold is registered and the next index grows by
at most one a cycle, so the distance never exceeds 509. Older work never waits
for a newer verdict, so the hold always ends once the oldest write responses
return.

The storage of the default build is listed below. Tables of 4,096 bits or
more are RAM macros through ``cfx_ram_sp``, and the rest are flops.

.. list-table:: Placement storage
   :header-rows: 1

   * - Store
     - Module
     - Entries x bits
     - Kept in
   * - scatter table, even and odd banks
     - ``cfx_place_addr``
     - 2 x 4,096 x 52
     - RAM
   * - events with their tags
     - ``cfx_place_event``
     - 128 x 266
     - RAM
   * - data burst owners (ESB index, frame index)
     - ``cfx_place_event``
     - 256 x 22
     - RAM
   * - write error marks, one bit per exchange
     - ``cfx_place_event``
     - 64 x 64
     - RAM
   * - unsolicited slot descriptor beats
     - ``cfx_place_ring``
     - 16 x 256
     - RAM
   * - row queue
     - ``cfx_place_wgen``
     - 4 x 512
     - flops
   * - row window
     - ``cfx_place_wgen``
     - 2 x 512
     - flops
   * - write beat output queue
     - ``cfx_place_wgen``
     - 2 x 306
     - flops
   * - record queue
     - ``cfx_place_intake``
     - 2 x 300
     - flops
   * - verdict queue
     - ``cfx_place_intake``
     - 2 x 248
     - flops
   * - frame context queue
     - ``cfx_place_addr``
     - 2 x 185
     - flops

The event queue, the burst owner table and the slot descriptors are read one
entry ahead and hold the entry in use on the RAM output. Writes take the port
first, and a read waits for a cycle without one. The burst owner at the apply
pointer is read in the cycle the pointer moves, while the next event and the
next descriptor are read in the cycle after the previous one has left. Slot
descriptors are stored as the
beat that is written to the ring, and their status field is set from the
payload responses as the beat leaves.

3.6 AXI manager and requesters
------------------------------

A write requester has ``aw_valid aw_ready aw_addr[63:0] aw_len[7:0]``,
``w_valid w_ready w_data[255:0] w_strb[31:0] w_last`` and ``b_valid b_ready
b_resp[1:0]``. A read requester has ``ar_valid ar_ready ar_addr[63:0]
ar_len[7:0]`` and ``r_valid r_ready r_data[255:0] r_resp[1:0] r_last``. The
manager gives each requester the fixed ID of the interface specification,
arbitrates write and read addresses round-robin, sends W beats in the order of
the granted addresses, and routes responses by ID. Write requesters are data
(prefix ``dw``), ring (``rw``) and completion (``cw``). Read requesters are
command (``cr``), scatter (``sr``) and transmit (``tr``).

3.7 Sequence tracker ports
--------------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_op_valid``, ``s_op_ready``, ``s_op_data``, ``s_op_login``, ``s_op_lookup``
     - in
     - 
     - records from the exchange lookup
   * - ``live_valid``, ``live_gen``
     - in
     - 
     - liveness from the login table
   * - ``m_param_rd_valid``, ``m_param_rd_slot``, ``s_param_rd_data``
     - out/out/in
     - 1, 9, 64
     - login RAM read
   * - ``m_seq_inc_*``, ``m_seq_dec_*``, ``m_seq_query_slot``, ``s_seq_query_count``
     - 
     - 
     - per-login open-sequence counters
   * - ``m_commit_*``, ``m_delete_*``, ``m_free_*``
     - out
     - 
     - to the exchange lookup
   * - ``s_host_valid``, ``s_host_ready``, ``s_host_opcode``, ``s_host_rx_id``, ``s_host_tag``, ``s_host_bufd``
     - in
     - 1, 1, 8, 12, 32, ``CFX_BUFD_W``
     - host commands (post buffer, abort, close) in ring order
   * - ``m_uns_reserve_valid``, ``s_uns_reserve_ready``, ``s_uns_slot``
     - out/in/in
     - 1, 1, 13
     - reserve the next unsolicited slot; ready is low when the ring is full; the slot reference (index in bits 11:0, phase in bit 12) is valid with ready. The valid is a one-cycle probe made at the end pass, and it falls without a transfer when the ring is full
   * - ``timer_now``
     - in
     - 16
     - current timer tick, kept in the SSB as the time of the last frame
   * - ``s_check_valid``, ``s_check_ready``, ``s_check_ssb``, ``s_check_slot``
     - in/out/in/in
     - 1, 1, 10, 6
     - a set bit of a due wheel slot; the check is acted on only when the slot equals the sequence's latest arm
   * - ``m_arm_valid``, ``m_arm_ready``, ``m_arm_set``, ``m_arm_ssb``, ``m_arm_slot``
     - out/in/out/out/out
     - 1, 1, 1, 10, 6
     - arm (set 1) or disarm (set 0) of an SSB's bit in a wheel slot, in decision order
   * - ``s_term_valid``, ``s_term_ready``, ``s_term_esb``
     - in/out/in
     - 1, 1, 12
     - termination of an exchange if its login is stale, from the reclaim pass
   * - ``m_map_valid``, ``m_map_ready``, ``m_map_esb``, ``m_map_slot``, ``m_map_set``
     - out/in/out/out/out
     - 1, 1, 12, 9, 1
     - login map update: set 1 when an opening end pass commits, set 0 when an ESB index is freed
   * - ``m_plop_valid``, ``m_plop_ready``, ``m_plop_data``
     - out
     - 
     - to the placement engine
   * - ``m_seq_query_slot``
     - out
     - 9
     - the per-login counter query has no valid, so the login table is clocked whenever the tracker is
   * - ``m_drop_valid``, ``m_drop_reason``, ``m_accept_valid``
     - out
     - 1, 4, 1
     - one drop or accept event per frame, at its end pass
   * - ``busy``, ``init_done``
     - out
     - 
     - 

3.8 Host queues and registers
-----------------------------

``cfx_regs`` decodes APB and holds every register of the interface
specification. It drives the configuration fields (``cfg_*``), starts login
commands on the login table, counts drop events from RX ingress and the
sequence tracker (two increments can arrive in one cycle), and raises ``irq``.
``cfx_host_queues`` reads commands through the ``cr`` requester, forwards
exchange commands to the sequence tracker and scatter loads to the placement
engine, writes completion entries through the ``cw`` requester, and keeps the
unsolicited ring's reserved, filled and consumer indices. Commands it rejects
itself (unknown opcode, range, read error) get their ``COMMAND_ERROR`` entry
directly.

3.9 Login reclaim
-----------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_stale_valid``, ``s_stale_slot``
     - in
     - 1, 9
     - from the login table: start a pass for the slot (no ready; at most two passes wait)
   * - ``m_pass_done``
     - out
     - 1
     - one-cycle pulse when a pass has read every row and every request it made was accepted
   * - ``s_map_valid``, ``s_map_ready``, ``s_map_esb``, ``s_map_slot``, ``s_map_set``
     - in/out/in/in/in
     - 1, 1, 12, 9, 1
     - map update from the sequence tracker: set 1 when an exchange opens for the slot, 0 when its ESB index is freed
   * - ``m_term_valid``, ``m_term_ready``, ``m_term_esb``
     - out/in/out
     - 1, 1, 12
     - terminate request to the sequence tracker, acted on only when the exchange's login is stale
   * - ``busy``
     - out
     - 1
     - 

The login map is one ``cfx_ram_sp`` of ``EXCHANGES/16`` rows, each holding 16
entries of a valid bit and a slot (256 x 160 bits at the default build). ESB
index ``e`` is entry ``e mod 16`` of row ``e/16``. The RAM has one port and no
write mask, so a map update is a read of the row in one cycle and its write in
the next, with no other access between them. Back-to-back updates of one row
therefore need no forwarding. After reset the rows are cleared one per cycle
before any update or walk read is served.

Updates wait in an eight-entry flop queue, and ``s_map_ready`` is low only
while it is full. The queue is kept in flops so that the row of every entry can
be compared with the row the walk is about to read. The port goes to
initialisation, then to the write half of an update, then to either the read of
the next update or a walk read. A walk read is granted only when no update of
its row is queued, being written or offered at ``s_map``, so a row read sees
every update offered up to that cycle. When both wait, updates and walk reads
take turns, so neither stops the other for long.

A pass is taken from a two-entry queue of stale events. It waits 8 cycles
(``CFX_RECLAIM_HOLDOFF``) before its first row read, which covers the cycles
between the liveness check of an opening end pass and its map update. The walk
then reads rows 0 to ``EXCHANGES/16 - 1`` in order. The row data is compared
with the slot in the cycle after the read (16 comparators), and a row with a
match is queued as its row number and a 16-bit match mask in a four-entry
match queue. A row is read only when the match queue has room for it and for
every row still in the compare stages, so the walk stalls and the compare never
does. The head of the match queue sends its entries lowest first into the
``m_term`` output register. The pass ends, and ``m_pass_done`` is pulsed, when
the last row has been read and the compare stages, the match queue and the
output register are empty. The ESB RAM is never read.

``busy`` is high while initialisation runs, a stale event or update waits, a
pass runs or its done pulse is being sent. The clock enable of the unit is
``rst | busy | s_stale_valid | s_map_valid``.

3.10 Timer wheel
----------------

The tick prescaler ``cfx_timer_tick`` runs on the ungated clock and drives a
one-cycle ``tick`` every ``TICK_PERIOD`` cycles. It is the only logic that
runs in every cycle. The wheel ``cfx_timer_wheel`` runs on its own gated
clock. Its ports are listed below.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``tick``
     - in
     - 1
     - from the prescaler
   * - ``timer_now``
     - out
     - 16
     - tick count, to the sequence tracker and the registers
   * - ``s_arm_valid``, ``s_arm_ready``, ``s_arm_set``, ``s_arm_ssb``, ``s_arm_slot``
     - in/out/in/in/in
     - 1, 1, 1, 10, 6
     - set (1) or clear (0) the bit of an SSB in a slot
   * - ``m_check_valid``, ``m_check_ready``, ``m_check_ssb``, ``m_check_slot``
     - out/in/out/out
     - 1, 1, 10, 6
     - a set bit of a due slot, with the slot it was found in
   * - ``busy``
     - out
     - 1
     - 

The wheel RAM holds one row per slot, with one bit per SSB (64 x 1,024 at the
default build, four fakeram7_64x256 macros on ASAP7). A 64-bit vector of
nonempty flags in flops tells which rows hold a set bit. A row whose flag is
clear is taken as zero whatever the RAM holds, so the RAM is never cleared,
neither after reset nor after a drain. Arms and disarms wait in a four-entry
FIFO and are applied one at a time in arrival order. An arm on a nonempty row
reads the row and writes it back in the next cycle, and nothing else uses the
RAM port between the two. An arm on an empty row is one write, and a disarm on
an empty row needs no access. The flag of a written row is the OR of its new
value, so a row emptied by disarms is skipped again.

Ticks whose slot has not yet been taken are counted in a lag register, and
slots are taken oldest first. An empty slot is skipped without a RAM read, two
in a cycle, so the wheel keeps up with a tick in every cycle. A nonempty slot
is read once, its flag is cleared, and the row is captured in a 1,024-bit
drain register in the next cycle. A slot that comes due again while it waits
is taken once, so the lag never exceeds 64. Drain reads have priority on the
RAM port. The next one waits at least two cycles for the capture and the
scan, so an arm is applied within three cycles of reaching the head of the
FIFO.

The drain register is scanned at one set bit per cycle, lowest index first:
the lowest nonempty 64-bit segment is chosen, then the lowest bit in it, and
that bit is cleared. The checks pass through a two-entry FIFO, so the scan runs
at full rate against a registered ready. A full row of 1,024 bits leaves in
1,024 cycles when the tracker is always ready. The next nonempty slot is read
once the drain register is empty, and arms go on during the scan, so the
tracker can re-arm the checks it receives. An arm to the slot being drained
lands in the RAM row and is found one revolution later. An arm that is still
in the FIFO when its slot is taken is also found one revolution later.

``busy`` is high while an arm is queued or being written, a slot is due and
not yet taken, a row is being captured or scanned, or a check is queued. An
empty wheel takes a tick in the tick cycle itself, so its ``busy`` stays low
and its clock runs for that one cycle.

4 Clock Gating
==============

Every unit runs on its own gated clock from a ``cfx_clock_gate`` in
``cfx_top``. Its enable is the unit's ``busy`` output, or a valid on any of its
inputs, or ``rst``, so a unit never needs its own clock to wake up and resets
with the block. The timer wheel's enable is ``rst``, its ``busy``, the
prescaler's ``tick`` or ``s_arm_valid``. The enables are collected in the
``cfx_top`` wire ``unit_clock_enable`` in the order below, which the testbench
reads to check the idle target.

.. list-table::
   :header-rows: 1

   * - Bit
     - Unit
   * - 0
     - RX ingress
   * - 1
     - login table
   * - 2
     - exchange lookup
   * - 3
     - sequence tracker
   * - 4
     - placement engine
   * - 5
     - AXI manager
   * - 6
     - host queues
   * - 7
     - registers
   * - 8
     - timer wheel
   * - 9
     - transmit sequencer (not built)
   * - 10
     - login reclaim

5 Verification Observation Points
=================================

The sequence tracker reports every context access it makes on the signals
``monitor_valid[2:0]``, ``monitor_ram[5:0]``, ``monitor_write[2:0]`` and
``monitor_frame[47:0]`` inside ``cfx_seq_tracker``. They have one lane per
RAM, because the three RAMs can be accessed in one cycle: lane 0 is the ESB
RAM, lane 1 the SSB RAM and lane 2 the login RAM. Lane ``i`` carries its RAM
number in ``monitor_ram[2i+1:2i]`` and the frame number of the operation in
``monitor_frame[16i+15:16i]``, or FFFFh when the access was not made for a
received frame. A bound
monitor counts them per frame. Every ``cfx_ram_sp`` instance can be observed by
a bound monitor for the accesses of the other RAMs.
