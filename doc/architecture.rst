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
     - 1, 1, 10
     - payload read request from the placement engine, by slot
   * - ``m_pbuf_rd_valid``, ``m_pbuf_rd_data``
     - out
     - 1, 512
     - read data, the cycle after the request is accepted, beat 0 in bits 255:0
   * - ``pbuf_write_row``
     - out
     - 11
     - slot pointer with wrap bit: every slot before it holds its final data
   * - ``pbuf_write_frame``
     - out
     - 16
     - count of forwarded frames whose last transfer is stored; it moves with ``pbuf_write_row`` when a frame's final row is written, and at the header of a frame without payload
   * - ``s_pbuf_release_row``
     - in
     - 11
     - slot pointer with wrap bit: the first slot still in use by the placement engine
   * - ``s_free_valid``, ``s_free_start``, ``s_free_end``
     - in
     - 1, 11, 11
     - slots from start up to, not including, end, of one frame, whose rows return ahead of the release pointer
   * - ``free_room``
     - out
     - 1
     - room for three more such ranges
   * - ``free_go``
     - in
     - 1
     - pulse: the oldest range not yet allowed has been read and its rows may return
   * - ``rows_in_use``
     - out
     - 9
     - the larger of the rows taken and a quarter of the slots taken, registered
   * - ``m_drop_valid``, ``m_drop_reason``
     - out
     - 1, 4
     - a frame dropped here, at its last transfer (``CRC``, ``D_ID``, ``OX_ID``)
   * - ``busy``
     - out
     - 1
     - 

A frame's payload starts at a new 512-bit row of the 256-row buffer. Rows are
named through a ring of 1,024 slots: a frame takes consecutive slots, so its
handle (the start slot with the wrap bit) locates every beat, beat ``k`` in
slot ``handle + k/2``, half ``k mod 2``. As a slot is taken, ingress takes a
row from the free list and writes the row number into the row map at the slot.
Rows are written whole, and the final row of a frame is written at its last
beat. A read names a slot, which the row map (a 1,024 by 8-bit register file
with two read ports) turns into a row in the same cycle. Ingress takes no new
payload beat when no row is free or every slot is in use.

The slot ring is released in frame order by ``s_pbuf_release_row``, and the
rows follow in two ways, so that each row returns exactly once. A frame that
the placement engine has read completely, which is every cut-through frame,
is sent as a range of slots. The range is queued at the burst that ends the
frame, at least two cycles before the release pointer can pass it, which
relies on the fetch FIFO of the write generator having no fall-through. Its
rows return at one a cycle once ``free_go`` allows it. A release walk follows
the release pointer at one slot a cycle, returns the row of every slot it
passes and steps over each queued range once that range has returned. A held
frame therefore keeps only its own rows, and the frames behind it keep their
slots but not their rows. The ingress does not check the walk before it takes
a slot again. The walk stays ahead of the ingress because at most about 800
of the 1,024 slots are in use (a held frame, the 14 frames that can complete
behind it and the frames not yet placed), the walk needs about 60 cycles after
the release pointer jumps, and the ingress takes at most half a slot per
cycle. The row checker (Coalinga-FC2 Verification, section 3) fails a slot
taken again before its row was returned. The free list is a 256-entry FIFO
that holds only returned rows, because every row above a fresh count is free
from reset. A payload longer than ``MAX_PAYLOAD`` is stored up to
``MAX_PAYLOAD`` bytes and the rest is discarded, and the end pass has the
oversize flag set.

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
   * - ``s_seq_inc_valid``, ``s_seq_inc_slot``, ``s_seq_inc_gen``, ``s_seq_dec_valid``, ``s_seq_dec_slot``, ``s_seq_dec_gen``
     - in
     - 1, 9, 4, 1, 9, 4
     - open-sequence counter updates with the generation of the exchange's login (both may occur in one cycle)
   * - ``s_seq_query_valid``, ``s_seq_query_slot``, ``m_seq_query_count``
     - in/in/out
     - 1, 9, 8
     - counter read, data the next cycle, updates of that cycle included; the result is held while the valid is low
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

Each slot has an 8-bit count of the open sequences of its current login. A
counter update counts only when its generation equals the slot's current
one. Every install, re-login and remove clears the count in the cycle its
generation advances, ahead of any update of that cycle. The sequences of the
old login therefore leave the count when the command is accepted, and their
later increments and decrements are dropped, so the count never goes below
zero. The login table is clocked for a query only while
``s_seq_query_valid`` is set.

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
   * - ``s_end_valid``, ``s_end_frame``
     - in
     - 1, 16
     - the tracker's write stage holds the end pass of this frame, with its commit and delete if it has them
   * - ``s_update_ready``
     - out
     - 1
     - commits, deletes, frees and end passes are taken in this cycle
   * - ``s_close_ahead``
     - in
     - 1
     - a close or abort command is offered to the tracker or has not left its write stage
   * - ``s_tx_end_valid``, ``s_tx_end_esb``, ``s_tx_end_set``
     - in
     - 2, 2 x 12, 2 x 11
     - transmit ends listed by the tracker (section 3.4): ESB index and tag set of each, one slot each
   * - ``meet_ahead``
     - out
     - 1
     - registered: in the previous cycle a header pass issued and not yet taken by the tracker could meet a listed end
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

A context frame that ends the last sequence, and an ABTS frame, can delete the
tag of its exchange, but only at its end pass in the tracker's write stage. A
key header pass of the same set that follows such a frame waits until the
tracker reports that frame's end pass, which comes with the delete if there
is one, however long the tracker stalls before it. Up to four such frames are
watched, and a fifth waits at issue.

A ``CLOSE_EXCHANGE`` or ``ABORT_EXCHANGE`` command can delete a tag too, at its
write stage. Every key header pass waits while such a command is offered to
the tracker or has not left the write stage (``s_close_ahead``). A command
that was offered before a frame's lookup thus comes first in pipeline order,
even when the tracker stalls and received frames would overtake it at issue.

A transmit end of a sequence sent with ``LAST_SEQ`` (status 0, not a
``SEND_FRAME``) ends its exchange and deletes the tag at its write stage. The
tracker lists such an end from the cycle after it is first offered until it
leaves the write stage, with its ESB index and its tag set, the hash of the
end's D_ID and OX_ID (``s_tx_end_*``). A header pass can meet a listed end
when it looks up the end's tag set by key or names the end's ESB index by
RX_ID, and only such a pass waits at issue. Passes of other sets and other
RX_IDs go on. The lookup keeps the set and RX_ID of each record between issue
and the tracker, and ``meet_ahead`` reports, one cycle late, whether any of
them could meet a listed end. The tracker holds the end at issue in the cycle
in which it is first offered, in the cycle after it is listed, while ``meet_ahead`` is high, and while a frame of its
exchange is between its header and end passes. A frame is thus looked up and
handled in the pipeline on the same side of the end: a frame ahead of it is
handled in the old exchange, and a first-sequence frame behind it misses and
opens a new exchange. The late report is safe, because no pass that could
meet the end is issued once it is listed.

The tracker offers the commit, delete, free and end pass report of one
operation together and holds its write stage until ``s_update_ready`` takes
them. The ready is low until initialisation ends, while more than four of the
eight write buffer rows were in use in the previous cycle, and while the free
list's staging queue could not take two more returns. One offer adds at most
two rows (an insert and a delete) and two staged returns (a free and an
abandoned open), so neither queue can overflow at any update rate. The ready
drives the tracker's stall, so it is an AND of three registers.

3.4 Sequence tracker
--------------------

The sequence tracker receives the records with both results, host operations,
timer checks from the wheel, terminations from the reclaim unit, transmit
starts and ends from the transmit sequencer and the unsolicited slot
reservation. It drives the placement records, the lookup commits, deletes and
frees, the login RAM reads and sequence counter updates, the wheel arms and
disarms, the login map updates, the drop events, the answers to transmit
starts and the transmit stops. Its ports are listed in the table of section
3.7.

The context pipeline issues one operation per cycle through the stages E (ESB
read), S (SSB read), D (decide) and W (write and side effects). A sequence that
a frame opens while it ends another is parked in the ESB until its next frame
(section 3.11). Its modules are listed below.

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
   * - ``cfx_tracker_fence``
     - record of accepted buffer bytes and the cut-through check against it
   * - ``cfx_tracker_host``, ``cfx_tracker_terminate``, ``cfx_tracker_timer``
     - host commands, terminations, timer checks
   * - ``cfx_tracker_transmit``
     - transmit start and end decisions, start answers and stops
   * - ``cfx_tracker_events``
     - stage W: placement records in entry order, free-list returns, counter updates, wheel and map requests
   * - ``cfx_tracker_free_list``
     - SSB free list

RX operations have priority. The other sources share one issue slot in four
while RX operations wait, in this order: the second pass of a close, the
second pass of a timer check, terminations of replaced exchanges, new timer
checks, host commands, transmit starts and ends, and reclaim terminations. A
transmit request that has waited 8 cycles moves up to just behind the second
passes, so it is issued within a bounded time whatever the other sources do.
An end goes before a start, so a start that the transmit sequencer sends after
the end of its exchange's previous sequence finds the row that end left. An
end of a last sequence, and the starts behind it, also wait while a header
pass on its way from the lookup could meet it or a frame of its exchange is
between its passes (section 3.3). Two such ends can be listed at a time, and
a third waits until the oldest has left W. A
close and an ``ABORT_EXCHANGE`` are each issued as two back-to-back passes,
and an ABTS header pass that reads its exchange is preceded by one pass of
the same kind issued in its place. The first pass takes the older open
sequence's highest SEQ_CNT into the ESB (``CFX_ESB_HIGH_SEQ_CNT``, followed
along a sequence's own SEQ_CNTs by ``CFX_SSB_LEADS``), so the ``ABORTED``
entry counts every frame received. With no sequence open, the first pass
reads the unread record of slot 0 and the second pass that of slot 1 (see
below). One timer check at a time is
between its passes, and its second pass is issued once its first pass has left
D with the exchange found in the SSB.

A middle frame writes only its SSB, so the ESB value falls behind the
sequence that leads. The leading sequence keeps the ESB value that its last
frame ahead of it found (``CFX_SSB_ANCHOR``, bits 165:150 of the 232-bit SSB
row). A frame that also writes the ESB sets the anchor to its own SEQ_CNT.
While the ESB value still equals the anchor, the highest SEQ_CNT is the
sequence's expected SEQ_CNT less one, so a sequence that runs on for more
than half the counter range past a value that another event left in the ESB
is never compared with it directly. A frame that writes the ESB moves the
value to its own SEQ_CNT when its sequence still holds the value at its
anchor, and otherwise only when the frame is ahead of it, so of two leading
sequences the one that ends last cannot lower it. A parked sequence's
anchor is ``PARK_EXPECTED - 1``.

An open sequence that Discard Exchange closes without reading its SSB (the
other open sequence of a frame or of a timeout that discards the exchange,
or both open sequences of a frame refused at a limit) holds SEQ_CNTs that
reached only its SSB. Reading that row on the frame's path would be a
fourth context access, so the row is read by the abort instead. The ended
record keeps the SSB index, and the slot's bit of ``CFX_ESB_UNREAD`` (bits
474:473) is set. The two passes of an ABTS or ``ABORT_EXCHANGE`` read those
rows as they read open sequences, and fold a row only while its valid bit is
set and it names the exchange. The discard releases such an SSB as kept,
which disarms it but leaves it out of the free list, so no other exchange
can take the row before the abort reads it. The abort, the second pass of a
close and a termination return the SSB of every unread record to the free
list and clear both bits, at most two SSBs per operation, because a slot is
either open or unread. The exchange is discarding until then, so no new
sequence takes the slot. Each kept SSB counts as taken in the limit check
(Interface Specification, section 8.1).

The record of accepted bytes of the Interface Specification (section 10.2) is
kept in the ESB, in the fields listed below. An SSB keeps the span of the
bytes that its sequence's middle frames accepted (``CFX_SSB_SPAN_START`` and
``CFX_SSB_SPAN_END``, bits 199:168 and 231:200), because a middle frame
normally writes only its SSB. The end pass takes the span of a sequence that
ends into the record, then the frame's own bytes when the frame opens or ends
its sequence. Both results are computed from the held registers, so the late
acceptance only selects between them. A middle frame of a marked place whose
offset lies below the start of the island, or that finds no island, clears the
mark and writes the ESB as a fourth context access, unless its plan does not
write it, its offset failed the check, or the exchange is in random offset
mode or counts SEQ_CNT continuously (one open sequence, so the mark is never
read). Its test compares held registers only, so the decision gains a bit
select on the record and a term of the ESB write enable. That write keeps the
highest SEQ_CNT and the SSB's anchor as a middle frame leaves them, because
the other sequence may hold a chain of gaps in its SSB only. A timeout takes
the span of the SSB it read. The header pass
compares the frame's offset candidates (the Parameter, the SSB's byte count
and zero) with the record and the SSB's span in parallel with the sequence
lookup, and a failed check turns the frame command into a held one after the
header plan. The other place of the check is the one that does not hold the
frame's SEQ_ID. A frame that opens a sequence while another is open is held by
the header plan in any case, so the check of zero for a first frame without
relative offset leaves the other place out. The rebuilt row of a parked
sequence has an empty span, because its first frame's bytes entered the record
when it opened.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``CFX_ESB_ABOVE``
     - 476:475
     - per sequence place, the open sequence's bytes lie at or above the start of the island
   * - ``CFX_ESB_LOW_END``
     - 508:477
     - end of the low span, which starts at offset 0
   * - ``CFX_ESB_ISLE_START``
     - 540:509
     - start of the island
   * - ``CFX_ESB_ISLE_END``
     - 572:541
     - end of the island, zero while there is none

A header pass waits at issue while the end pass of the frame before it, which
moves the sequence pointers of the same exchange, is in E, S or D. A header
pass or a host command of an exchange also waits while the second pass of a
check of that exchange is in E, S or D, because a timeout ends a sequence
without writing its SSB, so the refresh of a later operation's operands could
not bring the row of the sequence that becomes the youngest.

The end pass checks its exchange again before it decides, in the order of
the drop precedence: a stale login (``NO_LOGIN``), a freed index
(``RX_ID``), an aborting or terminated exchange (``ABORTING``) and a
discarding or ended one (``DISCARD``). A frame whose exchange a reclaim visit
terminated in its window is therefore counted ``NO_LOGIN``, and one whose
exchange a tag replacement terminated while its login is live is counted
``ABORTING``. A close keeps the login slot and generation in the row, so the
login check also holds after a close. The held register keeps that slot and
generation beside the row, and for an ABTS that names no exchange
(``CFX_PLAN_OWN_LOGIN``) it keeps the frame's own login instead, so such an
ABTS whose login goes stale in its window is dropped (``NO_LOGIN``). The
held row of that ABTS is not forwarded to other operations.

A timeout and a close end an open sequence in the same way. The
``LOSS`` entry (reason 4) gives the sequence's next expected SEQ_CNT as its
first and last SEQ_CNT, and the policy's result follows it. Under Discard
Sequence a timeout writes the ``LOSS`` entry also for a sequence that is
already discarding, and a close of such a sequence writes only
``SEQ_DISCARDED``.

The wheel slot of an open sequence is kept in its sequence place of the ESB,
in the bits that hold the next SEQ_CNT of an ended sequence, so that a
decision that releases both sequences of an exchange knows both slots. The
decide stage turns every SSB it releases into a disarm when the SSB was open
in the row before the operation, and the end pass that opens a sequence and
a check that finds it alive each add one arm. A frame that
parks a new sequence on the SSB of the sequence it ends (section 3.11)
disarms that SSB at the ended sequence's slot without returning it. W sends
them in that order, at most three per operation. The loss and result
entries of a sequence that a frame ends go out ahead of that frame's verdict,
so that a write error on the frame's own payload is charged to its own
sequence.

In continuously increasing mode an open sequence holds the exchange's next
SEQ_CNT as its expected SEQ_CNT, because a middle frame writes only the SSB
and a counted frame of another SEQ_ID ends the sequence (Interface
Specification, section 8.3). The header pass of a frame of another SEQ_ID
takes the value from the SSB, and the sequence's end and timeout copy it to
the ESB, without comparing it with the ESB's older copy, so a chain of gaps
longer than half the counter range is followed. A marked sequence that times
out copies its value only when it is ahead of the ESB's, because a transmit
end may have set the ESB's value behind frames counted before it. Two events leave the value in
the ESB instead. A sequence that opens behind the ESB's value (a later frame
of the refused SEQ_ID) has its place marked (``CFX_SQ_BEHIND``, the high cause
bit of an open place). A transmit end sets the ESB's value and marks an open
received sequence with ``CFX_SQ_BEHIND`` and ``CFX_SQ_TX_SET`` (bit 26 of the
place). The ESB's value counts for a marked sequence until the end pass of one
of its frames finds the frame not behind it. That frame sets the bit of
``CFX_SSB_REACHED`` (bits 167:166 of the SSB row) that ``CFX_SQ_TX_SET``
selects, in the SSB write it makes anyway, and from then on the sequence's
expected SEQ_CNT is the value again. The two marks have separate bits because
a transmit end writes no SSB, so it cannot clear a bit that a frame set before
it. A transmit start fails while a received sequence is open, so no sequence
meets two transmit ends. The header pass, the end pass, the timeout and the
end of a sequence read the value from the SSB when the place is unmarked or
its bit is set, and from the ESB otherwise, and compare the two only at the
timeout of a marked sequence. Each
counted frame is compared only with the value that holds before it, so the
value follows the rule of the Interface Specification (section 8.2) frame by
frame. A frame that opens a sequence and ends another takes the ended one's
value into the ESB and marks the new sequence when it is behind that value.

Transmit operations read the ESB at E, read no SSB and decide at D. They
travel in the operation record with their request fields in the bits of the
frame header, which no other field of a transmit operation uses. The ESB
fields they keep are listed below, above the parked record's time (section
3.11.1). With ``CFX_ESB_UNREAD`` and the record of accepted bytes above them
the row is 573 bits.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``TX_INITIATIVE``
     - 462
     - the port holds the sequence initiative
   * - ``TX_ACTIVE``
     - 463
     - a transmit sequence of the exchange is started and not ended
   * - ``TX_WAIT``
     - 464
     - an abort or a termination waits for the transmit sequence to end
   * - ``TX_SEQ_ID``
     - 472:465
     - SEQ_ID of the last transmitted sequence

The decisions of the transmit operations and the changes that other
operations make for them are listed below.

.. list-table::
   :header-rows: 1

   * - Operation
     - Decision
   * - transmit start
     - refused with ``COMMAND_ERROR`` when the index is out of range or the ESB is not valid (``RX_ID``), the exchange is terminated (``TERMINATED``), it is not open or ``TX_ACTIVE`` is set (``STATE``), or ``TX_INITIATIVE`` is clear (``INITIATIVE``); otherwise sets ``TX_ACTIVE``, advances ``TX_SEQ_ID`` and answers with it, the first SEQ_CNT (0, or ``NEXT_SEQ_CNT`` in continuously increasing mode), the OX_ID, the peer, ``RX_SIZE``, the login slot and its concurrent-sequence limit. A refusal for ``RX_ID`` carries only RX_ID, tag and opcode
   * - transmit end of a sequence
     - clears ``TX_ACTIVE``; with status 0, clears ``TX_INITIATIVE`` when ``SEQ_INIT`` was asked and ends an open exchange when ``LAST_SEQ`` was asked (state ENDED, tag deleted); sets ``NEXT_SEQ_CNT`` to the last SEQ_CNT plus one in continuously increasing mode and marks an open received sequence (``CFX_SQ_BEHIND`` and ``CFX_SQ_TX_SET``); writes ``TX_DONE``; when ``TX_WAIT`` is set, clears it and writes the waiting ``ABORTED`` or ``TERMINATED`` after ``TX_DONE``
   * - transmit end of a ``SEND_FRAME``
     - reads no ESB and writes ``TX_DONE`` from the request
   * - end pass that completes a sequence
     - sets ``TX_INITIATIVE`` when the frame is accepted and has the sequence initiative flag
   * - ABTS, ``ABORT_EXCHANGE``, termination
     - when ``TX_ACTIVE`` is set, sets ``TX_WAIT``, keeps the entry's last SEQ_CNT in ``HIGH_SEQ_CNT`` and writes no ``ABORTED`` or ``TERMINATED``; the stop is sent
   * - ``CLOSE_EXCHANGE``
     - when ``TX_ACTIVE`` is set, both passes change nothing, the second fails with ``BUSY`` and the stop is sent

The waiting entry is built at the transmit end from the ESB: the type from the
state (``TERMINATED`` when terminated, else ``ABORTED``), the delivered
sequence fields as an abort writes them, and ``HIGH_SEQ_CNT`` as the last
SEQ_CNT. A termination that meets an abort already waiting replaces it, so only
``TERMINATED`` is written for that exchange, at the transmit end where
``ABORTED`` would have been written. An abort that finds no active transmit
sequence puts its ``ABORTED`` into the placement records at once, and the
placement engine holds it there behind the earlier writes of the exchange. A
termination decided after that abort finds the entry already issued and writes
``TERMINATED`` after it, even while ``ABORTED`` still waits for those writes. The exchange cannot be freed
while ``TX_ACTIVE`` is set, because a close fails, so the end always finds its
ESB.

The start answer and the stop are registered at the cycle where the operation
leaves D, so each is a one-cycle pulse in the cycle after. ``TX_DONE``,
``COMMAND_ERROR`` and the waiting entries go through the placement records
like every other entry, so they follow the earlier writes of their exchange.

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
   * - ``m_pbuf_rd_*``, ``s_pbuf_rd_*``, ``pbuf_write_row``, ``pbuf_write_frame``, ``m_pbuf_release_row``, ``m_free_*``, ``free_room``, ``free_go``, ``rows_in_use``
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
payload are in the buffer. A held frame waits for its verdict. The planner has
two frame slots and a queue of one frame beside the held slot. Cut-through
data frames enter the cut slot, and every other frame (held, ring or dropped)
enters the held slot. Such a frame that finds the held slot busy waits in the
queue, where it takes its verdict and, for a ring frame, its ring slot. It
enters the held slot when the slot's frame has completed planning. Frames
enter the slots and the queue in index order, so a cut-through frame can be
planned and written while one or two older held frames wait for their
verdicts or for the write channel. A third such frame waits at the entry of
the planner, and the frames behind it wait with it. An event is
released to the host queues only after every data and ring write of the
frames before it has its response. A sequence result
carries the write error flag when a data write of its own sequence failed,
so the other sequence of the same exchange, open at the same time, is not
affected. A frame command names its ESB index and the frame's SEQ_ID, and
every data burst keeps both until its response is applied.

The cut slot has the burst path first. While a cut-through frame is in the cut
slot or on its way through the intake and the address pipeline, and for 15
cycles after the cut slot empties or a held or queued frame takes its
verdict, the held slot is throttled, unless the cut slot is empty and the
next frame in line waits for the queue or for the held frame (below). It is
also throttled while the queued frame waits for its verdict. The record of
the next frame reaches the placement about as late as the verdict of the
frame before it, which the 15 cycles cover. A throttled held data or ring frame sends
bursts of at most two beats, and each only into an empty write path. The
planner counts the write bursts that it has planned and that have not yet
sent their last W beat, and the path is empty when the count is zero. A
throttled held burst therefore starts a busy period of the write path alone.
When only the 15 cycles hold the throttle, with the cut slot empty, no
cut-through frame on its way and no queued frame waiting for its verdict, a
held burst may also join a path of up to three bursts, so a short held frame is written at nearly one beat per cycle
after its verdict. A cut-through frame whose record arrives then waits at
most for those four bursts, eight beats and the row fetch again at the two
changes of slot.
With AWREADY and WREADY high, the cut-through bursts planned behind it wait at
most for its two beats and for the row fetch again at the two changes of slot
(below), four cycles in all. A held ring burst also keeps the address of the
next data burst back until its own last beat, because the manager sends W
beats in the order of the addresses it grants (section 3.6), which adds the
few cycles from an address to its first W beat. An empty path also means that every cut-through
frame has been written as far as its rows and its verdict allow, so these
delays do not add up along a stream of frames. Back-to-back cut-through frames
keep the path busy, and the held frame is then written after them, or ahead
of them once the buffer is three quarters full (below). A ring slot ends at
the response of its last payload burst, so its bursts can have any size.

Otherwise a held frame sends full bursts. Its slots are released only after it
is written, but the rows of the cut-through frames behind it return as soon as
they have been read (section 3.1), so it holds the rows of the buffer only for
itself. A stream of cut-through frames that leaves too few free cycles fills
the slot ring behind it instead. Once three quarters of the buffer's rows or
of the slot ring are in use (``rows_in_use`` of 192 or more), or the waiting
count (below) is full, the held frame is no longer throttled and takes the
burst path ahead of the cut slot. The last quarter takes the payload that
arrives while it is written, so the link does not stall, and the cut-through
frames behind it are delayed by its bursts until the write channel catches up.

The return of a cut-through frame's rows is found on the burst path, where
the bursts pass from the planner to the command stage. The cut slot plans one
frame at a time, so a new handle on its lane, or a completion whose release
row passes the frame, ends the frame. Its slots up to the last row that its
bursts fetch go to ingress as a range, with the number of the last burst
taken. Fetches follow the bursts one for one, so the range's ``free_go`` is
given once the write generator has finished that many fetches. A burst that
would end two frames at once, and every burst while fewer than three ranges
fit, waits a cycle. Rows of a frame that no burst fetched, such as fill-only
rows and the rows of a discarded frame, return with the release walk.

A held frame that is younger than the cut slot's frame waits until that frame
has completed planning. Bursts of the two slots interleave on the W channel.
A burst that follows one of the other slot fetches its rows again from its
own first row, because the row window then holds rows of another frame.

Every frame carries its buffer range from the address pipeline, from its
buffer position up to the position plus its write limit. A cut-through frame
of the exchange of the held or queued frame and another SEQ_ID waits until
that frame has completed planning when the two ranges meet, so the writes of two sequences of
one exchange keep frame order where they can share bytes. With disjoint
ranges it is written ahead of the held frame like any other cut-through
frame. A cut-through frame never meets the bytes of a frame accepted before it,
because the sequence tracker holds every frame whose range meets the
exchange's record of accepted bytes (section 3.4).

The engine is a chain of modules, one for each step, listed below in the
order a frame passes through them.

.. list-table:: Placement modules
   :header-rows: 1

   * - Module
     - Step
   * - ``cfx_place_intake``
     - record queue, split into frame commands, verdicts and events; verdict queue; tags each event with the number of frames resolved before it; stops of the frame in its window
   * - ``cfx_place_addr``
     - six-stage address pipeline: buffer position and range, scatter entry, scatter RAM read, first page segment, start address; frame context queue
   * - ``cfx_place_load``
     - page list reads into the scatter RAM
   * - ``cfx_place_plan``
     - held and cut slots, held frame queue, verdict routing, burst path order, completion order, stops
   * - ``cfx_place_frame``
     - one slot's frame: rows known to be stored, burst size at 512-byte and page boundaries, verdict, ring slot, discarded cut-through frames
   * - ``cfx_place_rows``
     - ranges of slots read by cut-through frames, returned ahead of the release pointer
   * - ``cfx_place_command``
     - burst stage, then row fetch, beat and write address commands and data burst owners; a fetch again from a burst's first row when the slot changes
   * - ``cfx_place_aw``
     - write address issue to the data requester and the ring path, at most 32 data bursts in flight
   * - ``cfx_place_wgen``
     - row fetch, two-row window, beat pair select and byte rotation into the output queue, strobes cleared for discarded cut-through frames
   * - ``cfx_place_ring``
     - unsolicited slot payload and descriptor writes
   * - ``cfx_place_event``
     - event release order, data burst owner queues of both slots and write error marks

Every event carries a tag, the number of frames resolved before it, and
every frame gets an index, the number of frames that entered a slot before it.
A frame is resolved by its verdict, or earlier by a stop (below). Verdicts come
in index order, so each belongs to the older of the two slot frames still
without one. An event leaves once every frame with a lower index has completed
planning, every data burst of those frames has its response applied to the
marks, and every ring slot of those frames is filled.

Completions go down the burst path in index order, because the slot ring is
released in frame order and the events count completed frames. A
cut-through frame that completes planning, or is stopped, while an older held
or queued frame is still in planning adds to the waiting count of the
youngest such frame and leaves its release row with the planner, so
completion entries and row releases stay in index order. The frames counted
with a frame directly follow it in index order, and the count of the queued
frame becomes the held slot's when that frame enters the slot. The held
frame's completion then counts them all and releases their slots. A count of
14 holds the cut slot until the held frame completes.

Each slot keeps its own queue of data burst owners, in index order, in one
half of the owner RAM. Write responses return in issue order, and a 64-entry
issue queue names the slot of each burst from planning to its response and
whether any of its strobes was set. The mark processor applies the head of
either queue, so an event checks the heads of both queues. A data response is
applied to the marks only once every event ahead of its frame has left, so
the marks change in record order and an event sees exactly the failed writes
of the frames before it, however long it waits for the completion ring.
Indexes are 10 bits wide and compared as wrapped differences, which is exact
only while every index in use lies less than 512 behind the next index to be
given. The intake therefore holds verdicts while the oldest frame in
planning, data burst owner, event or ring slot is 508 or more behind. The
hold is registered and the next index grows by at most one a cycle, so the
distance never exceeds 509. Older work never waits for a newer verdict, so
the hold always ends once the oldest write responses return.

The context pipeline takes the end pass of a frame before the header pass of
the next, so at most one frame record is without its verdict at the intake.
When the ``COMMAND_DONE`` of a close, an ``ABORTED`` or a ``TERMINATED`` entry
of that frame's exchange reaches the intake and the frame is a data frame
written cut-through, the intake stops the frame. It holds the entry for one
cycle, counts the frame as resolved, so the entry's tag includes it, and
sends the frame's index to the planner. The planner emits no further burst of
a stopped frame and sends a mark down the burst path that counts the frame as
planned. The entry therefore follows the responses of every burst the frame
had planned, and never waits for the rest of its payload, which the MAC can
hold. The frame's own verdict, which drops it, is taken later to release its
rows and is not counted again.

The event queue also paces the timer checks. A check is offered to the
context pipeline only while the queue has 32 free entries, which covers the
four entries a check can give and those of the operations already in the
pipeline. While the completion ring drains slower than the checks arrive,
the checks wait, and the queue never fills and stalls the received frames
behind it.

The write error marks keep, for each exchange, the SEQ_IDs of up to two
sequences with a failed data write and an overflow bit. Their effect on the
events is listed below.

.. list-table:: Write error marks
   :header-rows: 1

   * - Operation
     - Flag on the event
     - Marks afterwards
   * - failed data burst with a byte strobe set
     - 
     - its SEQ_ID added; a third SEQ_ID sets the overflow bit
   * - ``SEQ_DELIVERED``, ``SEQ_DISCARDED``
     - set when its SEQ_ID is marked or the overflow bit is set
     - its SEQ_ID removed
   * - ``ABORTED``, ``TERMINATED``
     - set when any mark or the overflow bit is set
     - emptied
   * - ``COMMAND_DONE`` of ``CLOSE_EXCHANGE``
     - unchanged
     - emptied

A discarded cut-through frame can send bursts with every byte strobe off.
Such a burst writes nothing, so its response marks no sequence. The W beats
of each burst are followed in issue order and leave before its response.

An exchange has at most two open sequences, and the results of both precede
the frames of any later sequence in the record stream, so two SEQ_IDs cover
every marked sequence. This holds while results wait for a full completion
ring, because the failed bursts of a later sequence are not applied before
those results leave. A third SEQ_ID appears only when a frame that was written
cut-through is then dropped without opening its sequence (a bad CRC) and a
write of it failed. Such a mark stays until a result of the same SEQ_ID or
until the exchange is emptied. A further SEQ_ID then sets the overflow bit,
which reports a write error on every later result of the exchange, so no
failed write goes unreported. A mark update reads and writes its row in two
cycles, and a release reads the row of its event and writes it when the event
leaves. Two exchanges share a row, and the RAM has no write mask, so no mark
update starts while an event is offered. The row written at the release is
then the one it read. While an event waits for the completion ring, the
responses of later frames are kept in the data burst table, and planning stops
when the 256 entries of a slot's queue are in use. After reset the rows are cleared one a cycle, and no event leaves before
the clear ends.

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
   * - data burst owners (ESB index, SEQ_ID, frame index), two queues
     - ``cfx_place_event``
     - 512 x 30
     - RAM
   * - data burst issue queue (slot, strobes set)
     - ``cfx_place_event``
     - 64 x 2
     - flops
   * - write error marks, two exchanges per row
     - ``cfx_place_event``
     - 2,048 x 38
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
     - 2 x 259
     - flops

The event queue and the slot descriptors are read one entry ahead and hold
the entry in use on the RAM output. Writes take the port first, and a read
waits for a cycle without one. The burst owner at each queue's apply pointer
is read in the cycle the pointer moves and kept in a head register, while the
next event and the next descriptor are read in the cycle after the previous
one has left. Slot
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
   * - ``m_seq_inc_*``, ``m_seq_dec_*``, ``m_seq_query_valid``, ``m_seq_query_slot``, ``s_seq_query_count``
     - 
     - 
     - per-login open-sequence counters; updates carry the generation of the exchange's login, and the query is valid while a header pass is in S
   * - ``m_commit_*``, ``m_delete_*``, ``m_free_*``, ``m_end_valid``, ``m_end_frame``, ``m_update_ready``
     - out/in
     - 
     - to the exchange lookup, held in the write stage until ready; the end pass of every frame is reported with its frame number
   * - ``m_close_ahead``
     - out
     - 1
     - a close or abort command is at the host port or in E, S, D or W; key lookups wait
   * - ``m_tx_end_valid``, ``m_tx_end_esb``, ``m_tx_end_set``, ``s_meet_ahead``
     - out/out/out/in
     - 2, 2 x 12, 2 x 11, 1
     - listed transmit ends of last sequences, from the cycle after the offer until W, with ESB index and tag set, so header passes that could meet them wait in the lookup; a header pass in the lookup could meet a listed end, so the end not yet issued waits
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
   * - ``m_drop_valid``, ``m_drop_reason``, ``m_accept_valid``
     - out
     - 1, 4, 1
     - one drop or accept event per frame, at its end pass
   * - ``s_start_valid``, ``s_start_ready``, ``s_start_slot``, ``s_start_rx_id``, ``s_start_tag``
     - in/out/in/in/in
     - 1, 1, 4, 12, 32
     - transmit start of a ``SEND_SEQUENCE``
   * - ``m_started_valid``, ``m_started_slot``, ``m_started_ok``, ``m_started_seq_id``, ``m_started_seq_cnt``, ``m_started_ox_id``, ``m_started_d_id``, ``m_started_frame_size``, ``m_started_login_slot``, ``m_started_concurrent``
     - out
     - 1, 4, 1, 8, 16, 16, 24, 12, 9, 8
     - one answer per start, no ready; with ok 0 the refusal entry is already on its way
   * - ``m_stop_valid``, ``m_stop_rx_id``, ``m_stop_seq_id``
     - out
     - 1, 12, 8
     - one-cycle pulse: stop the active transmit sequence of the exchange at its next frame boundary; the SEQ_ID is ``TX_SEQ_ID`` as the stopping operation read it, so a stop that arrives after that sequence ended leaves the next one alone
   * - ``s_end_valid``, ``s_end_ready``, ``s_end_frame_only``, ``s_end_rx_id``, ``s_end_tag``, ``s_end_opcode``, ``s_end_status``, ``s_end_flags``
     - in/out/in/in/in/in/in/in
     - 1, 1, 1, 16, 32, 8, 8, 4
     - transmit end of a sequence or of a ``SEND_FRAME`` (frame only); status 0 sent, 1 read error, 2 stopped; the RX_ID is the exchange of a sequence or the header RX_ID of a frame, and ``cfx_top`` fills its upper 4 bits with zeros because the sequencer gives 12
   * - ``s_end_seq_id``, ``s_end_first_seq_cnt``, ``s_end_last_seq_cnt``, ``s_end_bytes``, ``s_end_ox_id``, ``s_end_d_id``, ``s_end_login_slot``
     - in
     - 8, 16, 16, 32, 16, 24, 9
     - the ``TX_DONE`` fields of the end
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
directly. The fetcher passes the whole 64-byte entry on. Transmit commands that
pass their checks go whole to the transmit sequencer on ``m_send_valid``,
``m_send_ready`` and ``m_send_data[511:0]``, and the executor stalls while the
sequencer holds them back. They are not counted among the commands whose
completion an error entry waits for, and the completion writer does not count
a ``COMMAND_DONE`` or ``COMMAND_ERROR`` of a transmit opcode as the completion
of such a command. ``TX_FRAMES`` counts the sequencer's ``tx_frame`` pulses
after one register stage, and ``TX_STATUS`` reads ``tx_active_count`` and
``tx_waiting_count`` directly.

The command fetcher ``cfx_cmd_fetch`` keeps the fetch index, the next entry
to request, and a credit count of the entries in flight and buffered. A burst
is planned when the read address register is free, fetching is enabled and
the count of posted entries is fresh. That count is registered from
``CMD_PRODUCER`` and the fetch index, and it is trusted only in the second
cycle after the index moved, so at most one burst is planned every other
cycle. The burst is the smallest of the posted entries, the free credits, the
entries to the ring end and the entries to the next 512-byte boundary, which
caps it at eight entries (16 beats) inside one 4 KB page. Its credits are
taken at the plan, so read data is never refused and ``m_cr_r_ready`` is
always high. Responses of the one ``cr`` ID return in request order, and a
beat counter marks each entry end, so bursts need no record of their own.

The entry buffer is one ``cfx_ram_sp`` of 64 x 513 bits, the entry with its
read error flag. An entry is written in the cycle of its second beat, which
comes at most every other cycle, and the next entry is read in a cycle
without a write. The RAM output holds the entry offered to the executor, and
a credit is returned when an entry is read from the RAM. With 64 credits a
read latency of 128 cycles still leaves the executor as the limit.

The commands that the transmit sequencer holds count against the 64 credits.
The sequencer reports them on ``tx_held_count``, and the fetcher registers
its credit limit as 64 less that count, but never below 16. When many
transmit commands are queued at once, the first 64 entries are read before
any payload, and the sequencer takes its commands from them. An entry behind
them is read only as a command leaves the sequencer, about one per sequence.
An entry read while the executor fills the sequencer would instead come back
among the first payload beats, which use the whole read channel (a 256-byte
frame leaves one spare read cycle in 9 transfers), and the MAC would wait.
While the sequencer holds 48 commands or more, the commands behind them are
read 16 entries ahead, which gives one entry per 8 cycles at a ring read
latency of 128 cycles.

The executor ``cfx_cmd_exec`` takes an entry in its idle state and registers
the first stage of the range checks from the entry as it is taken. It decides
in the next cycle and offers the command to the sequence tracker, the
placement engine, the transmit sequencer or the completion writer in the
cycle after, so a transmit command passes every three cycles when the
sequencer is ready.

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
while it is full. The port goes to initialisation, then to the write half of
an update, then to either the read of the next update or a walk read. When
both wait, updates and walk reads take turns, so a walk read waits at most
for the read and the write of one update.

A walk read never waits for the updates of its own row. The queue is kept in
flops so that every entry can be compared with the row being read. In the
cycle of the read, the newest queued update of each of the 16 entries, with
the update offered at ``s_map`` on top, is captured in a 16-bit mask and a
160-bit value register, and in the next cycle it replaces the RAM entry in the
data the walk compares. No walk read is granted while an update is written, so
the RAM already holds every update popped before the read. A row read thus
sees every update offered up to its cycle, and the updates themselves are
written later in queue order.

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
   * - ``s_arm_valid``, ``s_arm_ready``, ``s_arm_set``, ``s_arm_ssb``, ``s_arm_slot``, ``s_arm_now``
     - in/out/in/in/in/in
     - 1, 1, 1, 10, 6, 16
     - set (1) or clear (0) the bit of an SSB in a slot; ``s_arm_now`` is the ``timer_now`` the slot was chosen from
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
slots are taken oldest first, so the take position is ``timer_now`` minus
the lag. An empty slot is skipped without a RAM read, two in a cycle, so the
wheel keeps up with a tick in every cycle. A nonempty slot is read once, its
flag is cleared, and the row is captured in a 1,024-bit drain register in the
next cycle. Past one revolution of lag every slot is due, and the take
position stays where it is while ticks go on. The lag register counts to 128,
and a tick at 128 sets it to 65, which names the same next slot, so the slots
are always taken in the order they came due. Drain reads have priority on the
RAM port. The next one waits at least two cycles for the capture and the
scan, so an arm is applied within three cycles of reaching the head of the
FIFO.

An arm can reach the wheel after its slot has been taken, because the
sequence tracker chooses the slot several cycles before the arm is applied,
and at a short ``TICK_PERIOD`` several ticks pass meanwhile. The FIFO keeps
with each arm the count at which its slot comes due, ``s_arm_now`` plus the
distance from its low six bits to the slot. When the arm gets the RAM port,
the due count is compared with the take position. An arm whose count was
already taken is written to its row as usual, and the row is marked in a
64-bit vector. A marked row is read ahead of the due slots as soon as the
drain register is free, lowest slot first, and its mark is cleared by any read
of the row or by a write that empties it. An empty slot that the arm at the
head of the FIFO sets is not skipped in that cycle, so no take falls between
the comparison and the write. The timer wheel proof shows that an armed bit
in an unmarked row is always due after the take position, with the lag kept
under one revolution.

The drain register is scanned at one set bit per cycle, lowest index first:
the lowest nonempty 64-bit segment is chosen, then the lowest bit in it, and
that bit is cleared. The checks pass through a two-entry FIFO, so the scan runs
at full rate against a registered ready. A full row of 1,024 bits leaves in
1,024 cycles when the tracker is always ready. The next nonempty slot is read
once the drain register is empty, and arms go on during the scan, so the
tracker can re-arm the checks it receives. An arm to the slot being drained
lands in the RAM row. It is found when the slot next comes due, or at once
after the scan if its due count was the one just taken.

``busy`` is high while an arm is queued or being written, a slot is due and
not yet taken, a row is marked, a row is being captured or scanned, or a
check is queued. An
empty wheel takes a tick in the tick cycle itself, so its ``busy`` stays low
and its clock runs for that one cycle.

3.11 Parked opening of a sequence
---------------------------------

The sequence tracker keeps one ESB row per exchange and one SSB row per open
sequence that continues past its first frame. Each ESB row has two sequence
slots. A slot holds an open sequence (its SEQ_ID, SSB index and wheel slot) or
the record of the sequence that ended in it. A received frame reads its ESB at
the header pass, reads the SSB that the ESB points to when it needs one, and
writes at the end pass what it changed.

In continuously increasing SEQ_CNT mode a frame that starts a sequence while
another sequence of its exchange is open ends that sequence (Interface
Specification, section 8.3). The frame reads the open sequence's SSB for its
expected SEQ_CNT and its byte count, and writes the ESB. A new sequence that
continues would need its own SSB write as a fourth access. The new sequence is
therefore parked. Its state after the opening frame is kept in the ESB write
that the frame makes anyway, and it takes the SSB index of the sequence that
the frame ended, without an SSB write. The next frame of the parked sequence
reads only the ESB, and its end pass writes the SSB row and clears the park,
which is three accesses. Every operation takes the state of a parked sequence
from the ESB.

The inherited index lets the timer find a parked sequence. The row under that
index was last written by a sequence of the same exchange, so its valid bit is
set and its ESB field names the right exchange. The first pass of a timer check
therefore finds the owner as for any SSB. An SSB taken from the free list
would hold another exchange's row and could not be parked.

The limit check of the header pass counts the sequence that the frame ends as
gone in all three limits (open sequences of the exchange, ``CONCURRENT_SEQ`` of
the login and free SSBs), so a parked opening is never refused. The park needs
no free-list pop, and neither the park nor the later move into the SSB row
changes the login's open-sequence counter. Under Discard Exchange the start
never opens a sequence while another is open, because the loss discards the
exchange, so nothing is parked. Normal mode never parks.

3.11.1 ESB row
^^^^^^^^^^^^^^

The parked record adds bits 461:446 to the ESB row and shares bits 320:234
with the held delivery.
The held delivery exists only under Discard Exchange and a parked sequence only
under Process and Discard Sequence, and the policy of an exchange never
changes. ``CFX_ESB_HELD_VALID`` (bit 233) stays clear under Process and Discard
Sequence. Bits 320:312 are spare. The fields are listed below, bit 0 first as in
``cfx_tracker_defs.vh``.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Width
     - Meaning
   * - ``CFX_SQ_PARKED``
     - 36 of a slot
     - 1
     - the open sequence of the slot is parked; shares the low cause bit of an ended record and is read only with ``CFX_SQ_OPEN``
   * - ``CFX_ESB_PARK_EXPECTED``
     - 249:234
     - 16
     - expected SEQ_CNT
   * - ``CFX_ESB_PARK_OFFSET``
     - 281:250
     - 32
     - expected relative offset
   * - ``CFX_ESB_PARK_BYTES``
     - 293:282
     - 12
     - bytes written, at most one frame
   * - ``CFX_ESB_PARK_UNS_SLOT``
     - 305:294
     - 12
     - unsolicited slot of the last frame
   * - ``CFX_ESB_PARK_RING``
     - 306
     - 1
     - the sequence goes to the unsolicited ring
   * - ``CFX_ESB_PARK_LOSS``
     - 307
     - 1
     - the sequence has a loss
   * - ``CFX_ESB_PARK_DISCARDING``
     - 308
     - 1
     - Discard Sequence has marked the sequence discarding
   * - ``CFX_ESB_PARK_OFFSET_UNKNOWN``
     - 309
     - 1
     - the next offset is not known (saturated oversize length)
   * - ``CFX_ESB_PARK_FIRST_BACK``
     - 310
     - 1
     - first SEQ_CNT is ``EXPECTED - 2`` (opened without the flag after a gap) instead of ``EXPECTED - 1``
   * - ``CFX_ESB_PARK_LEADS``
     - 311
     - 1
     - the sequence holds the exchange's highest SEQ_CNT (``CFX_SSB_LEADS``)
   * - ``CFX_ESB_PARK_TIME``
     - 461:446
     - 16
     - tick of the last accepted frame

The wheel slot of the latest arm of a parked sequence is kept in its slot
(``CFX_SQ_WHEEL``), as for every open sequence. A disarm of a parked sequence
therefore names its own slot, never the slot of the sequence whose SSB it
inherited.

The read network rebuilds the SSB row of a parked sequence at stage S from the
ESB as it is in that cycle, and again at stage D when the write leaving W
changes that ESB. The rebuilt row has the valid bit set, the SEQ_ID of the
slot, the ESB index of the operation, the first SEQ_CNT from ``EXPECTED`` and
``FIRST_BACK``, the anchor ``EXPECTED - 1``, both bits of ``CFX_SSB_REACHED``
clear, because only the frame that opened the sequence has been counted, and
every other field from the record of the same name. The
decision modules see the rebuilt row as the operand SSB, so a parked sequence
needs no case of its own in them beyond the park and the move into the row.

3.11.2 Operations
^^^^^^^^^^^^^^^^^

The accesses of each operation are listed below. A read of the SSB that a
parked slot points to is never made.

.. list-table::
   :header-rows: 1

   * - Operation
     - Reads
     - Writes
     - Decision
   * - header pass, frame of an open, unparked sequence
     - ESB, its SSB
     -
     - the checks of the Interface Specification, sections 8.2 to 8.5
   * - header pass, frame of a parked sequence
     - ESB
     -
     - the same checks on the rebuilt row
   * - header pass, frame that starts a sequence while another is open (continuously increasing)
     - ESB, the open sequence's SSB unless parked
     -
     - stale check, then the loss of the open sequence; the limit check counts the open sequence as gone in all three limits; the new sequence takes a slot as any new sequence does and is planned parked on the open sequence's SSB index, unless it ends in the same frame
   * - header pass, any other context frame
     - ESB
     -
     - as the specification gives; an exchange-opening frame reads the login row instead
   * - end pass, middle frame of an unparked sequence
     -
     - SSB
     -
   * - end pass, middle frame of a parked sequence
     -
     - SSB, ESB
     - the SSB row is built from the rebuilt row and the frame; the slot's park bit is cleared
   * - end pass, frame that ends a sequence (parked or not)
     -
     - ESB
     - result from the SSB row or the rebuilt row; the SSB index returns to the free list
   * - end pass, frame that starts a sequence while another is open
     -
     - ESB
     - loss and result of the ended sequence, its ``LOSS`` entry written also when it is discarding; the new sequence's slot gets the SSB index and the park bit, and the record gets the new sequence's state; the wheel disarms the ended sequence's slot and arms the new one under the same index; no free-list pop or return and no change of the login's counter. When the new sequence ends in the same frame, or under Discard Exchange, nothing is parked, the index returns to the free list and the counter drops by one
   * - end pass, frame that opens a sequence with no other open
     -
     - ESB, SSB
     - SSB from the free list
   * - end pass, dropped frame (CRC, stale, duplicate, window checks)
     -
     -
     - nothing changes
   * - timer check, pass 1
     - SSB
     -
     - owner ESB from the row; a row whose valid bit is clear ends the check
   * - timer check, pass 2
     - ESB, SSB unless parked
     - ESB or SSB
     - when the slot that points to the SSB is parked, expiry comes from the rebuilt row, and a timeout or a re-arm writes the ESB only. A frame in its window whose header pass read the SSB, or the parked record that points to it, counts as activity
   * - ``CLOSE_EXCHANGE``, each pass
     - ESB, the SSB of the pass unless parked
     - ESB
     - the loss entry of a parked sequence takes ``PARK_EXPECTED``; a parked sequence is released with its SSB index returned to the free list, the login's counter decremented and the wheel disarmed at the slot's wheel slot; the second pass returns the SSBs of unread records
   * - ABTS, ``ABORT_EXCHANGE``
     - ESB, the youngest SSB unless parked, or with no sequence open the SSB of an unread record
     - ESB
     - highest SEQ_CNT is ``PARK_EXPECTED - 1`` for a parked youngest sequence; a parked sequence is released as at a close; the SSBs of unread records return to the free list
   * - terminate
     - ESB
     - ESB
     - a parked sequence is released as at a close; the SSBs of unread records return to the free list
   * - ``POST_BUFFER``
     - ESB
     - ESB
     - the parked record is carried along

A frame of a parked sequence that does not end it is written through to the
SSB, including a dropped frame of a discarding sequence that advances the
expected SEQ_CNT. A parked sequence therefore never sees two frames in the
ESB. The header pass plans both cases in two bits of the frame plan
(``CFX_PLAN_PARK`` for a frame that parks its sequence, ``CFX_PLAN_PARKED`` for
a frame of a parked sequence). For an unflagged start the plan keeps the
frame's own first missing SEQ_CNT in ``LOSS_FIRST``, and the end pass reports
the ended sequence's range from its expected SEQ_CNT to ``LOSS_FIRST - 1``.

The end pass sends the ``LOSS`` and result entries of the sequence that the
frame ends ahead of the frame's ``VERDICT`` record. The placement engine tags
each entry with the count of verdicts before it, so these entries are
released before the frame's own write responses are applied, and a write
error of the frame is reported with the frame's sequence.

3.11.3 Accesses per frame class
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The context accesses of every class of accepted data frame are given in the
access table of the Interface Specification, section 14. The header pass
makes the reads and the end pass the writes (section 3.11.2). A frame that
changes no state makes at most two (ESB read and SSB read). A dropped frame of
a discarding sequence, which advances the expected SEQ_CNT, makes the
accesses of the class it would have without the drop. A frame that finds a
loss under Discard Exchange writes the ESB instead of the SSB, so its total
stays at three or below. A frame refused at a limit writes the ESB only. A
middle frame that clears its place's mark in the record of accepted bytes
also writes the ESB and makes four.

3.11.4 Pipeline hazards
^^^^^^^^^^^^^^^^^^^^^^^

Two waits keep a header pass from reading an SSB that its own decision will
not use. Such a read would be a fourth access of a frame that then opens a
sequence. They are listed below.

.. list-table::
   :header-rows: 1

   * - Hazard
     - Rule
   * - The end pass of the frame before, which moves a sequence pointer of the same exchange (opens, ends, parks a sequence or moves a parked one into its SSB row), is ahead of the header pass in the pipeline.
     - The header pass waits at issue. While the header pass of the frame before is still in E, S or D, the next header pass of that exchange waits too, because the held register has not been loaded yet (a frame without payload gives its end pass the cycle after its header pass).
   * - The second pass of a timer check of the same exchange is ahead of the header pass, and can time out the sequence whose SSB the header pass reads.
     - The header pass waits at issue while the check is in E, S or D. A check comes once per arm of a sequence, so the wait is rare and lasts at most three cycles.

The end pass of a parked sequence's middle frame writes the ESB and the SSB
row in one W stage, so an operation behind it that read the parked ESB takes
the row from that write (a changed pointer comes with its row). An operation
that read an unparked SSB and finds the slot parked at S or D, because an end
pass that parked it reached W in between, takes the rebuilt row instead.

The decide stage gains one more select of the operand SSB at its input (the
row rebuilt from the write leaving W, whose fields come from a register) and,
in the limit check, a choice between two comparisons of the login's count that
depends on whether the frame ends a sequence. The park record written by the
end pass is a select on data that the SSB write already computes, under a plan
bit held in a register.

3.11.5 Worked cases
^^^^^^^^^^^^^^^^^^^

The cases below use one exchange in continuously increasing mode under
Process, with sequence A (SEQ_ID 1, SEQ_CNT 0 to 3, frame 3 ends it),
sequence B (SEQ_ID 2, SEQ_CNT 4 to 6) and sequence C (SEQ_ID 3, SEQ_CNT 7 to
8). Frames 0 to 2 have arrived, so A is open in slot 0 with SSB index k and
expected SEQ_CNT 3, and slot 1 is unused. Accesses are given as ESB read,
ESB write, SSB read, SSB write. The directed tests of the sequence tracker run
each case under every policy that it names, shifted by one SEQ_CNT and SEQ_ID
because their command frame opens the exchange with SEQ_CNT 0.

Last frame of A lost. Frame 3 is lost and frame 4 (flagged) arrives. The
header pass reads the ESB and SSB k, finds 4 ahead of 3, and plans the loss of
A and a parked B. The end pass writes ``LOSS`` (gap, SEQ_ID 1, 3 to 3) and
``SEQ_DELIVERED`` (SEQ_ID 1, 0 to 2, flag ``LOSS``), and writes the ESB with
slot 0 as the ended record of A, slot 1 open and parked with SSB index k,
``PARK_EXPECTED`` 5 and ``FIRST_BACK`` clear. The wheel disarms k at A's slot
and arms k at B's slot. Frame 4 made 1, 1, 1, 0. Frame 5 reads the ESB only,
finds 5 equal to ``PARK_EXPECTED``, and its end pass writes SSB k (expected 6,
first 4) and the ESB with the park bit clear (1, 1, 0, 1). Frame 6 reads the
ESB and SSB k and delivers B, 4 to 6 (1, 1, 1, 0).

Frames 3 and 4 lost. Frame 5 arrives without the start flag and SEQ_ID 2 is
not open. The header pass reads the ESB and SSB k (expected 3). Because 5 is
ahead of 3 the split point is 4, so A's ``LOSS`` names 3 to 3 and B's
``FIRST_MISSING`` loss names 4 to 4. The end pass writes ``LOSS`` (gap, 1, 3
to 3), ``SEQ_DELIVERED`` (1, 0 to 2, ``LOSS``), ``LOSS`` (first missing, 2, 4
to 4), and parks B with ``PARK_EXPECTED`` 6, ``FIRST_BACK`` set and
``PARK_LOSS`` set (1, 1, 1, 0). Under Discard Sequence A's result is
``SEQ_DISCARDED``, and B is parked discarding with frame 5 dropped. Under
Discard Exchange nothing is parked. The frame writes ``LOSS`` (first missing,
2, 3 to 4), ``SEQ_DISCARDED`` for 2 and for 1, and the exchange is discarding,
which is 1, 1, 1, 0 as before.

Timeout of a parked sequence. After the first case, frames 5 and 6 are lost.
The check for k at B's deadline reads SSB k in pass 1. The row is A's last
row, valid and naming this ESB. Pass 2 reads the ESB, sees slot 1 parked on k,
and takes expiry from ``PARK_TIME``. The timeout writes ``LOSS`` (timeout, 2,
5 to 5) and ``SEQ_DELIVERED`` (2, 4 to 4, ``LOSS``), ends slot 1 with next
SEQ_CNT 5, returns k to the free list and writes the ESB. A check that finds B
not expired re-arms and writes the new wheel slot into slot 1. When A's
deadline check and frame 4 meet, their order in the pipeline decides. Frame
4's header pass waits behind the check, so it either finds A open and ends it
with the gap loss 3 to 3, or finds A timed out and reads no SSB.

Discard Exchange with a held delivery. A held delivery needs two open
sequences, which continuously increasing mode never has, so the case arises
only in normal mode, where no sequence is parked. In continuously increasing
mode under Discard Exchange, B's first frame (4) reads SSB k, finds the gap 3
to 3, and discards the exchange at once with ``LOSS`` (gap, 1, 3 to 3) and
``SEQ_DISCARDED`` for 1 (1, 1, 1, 0).

Close that finds a parked sequence. After the first case the host closes the
exchange while B is parked. The first pass reads the ESB, finds B as the only
open sequence and parked, and reads no SSB. It writes ``LOSS`` (timeout, 2, 5
to 5) from ``PARK_EXPECTED`` and ``SEQ_DELIVERED`` (2, 4 to 4, ``LOSS``),
returns k to the free list, decrements the login's counter, disarms k at B's
wheel slot and writes the ESB. The second pass finds no open sequence, frees
the ESB index and writes ``COMMAND_DONE``. An abort or a reclaim terminate that
finds B parked releases k in the same way, without the entries.

CRC-bad frame in the middle. After the first case, frame 5 arrives with a bad
CRC. Its header pass reads the ESB (1, 0, 0, 0) and its end pass changes
nothing, so B stays parked. Frame 6 (end of sequence) reads the ESB, finds 6
ahead of ``PARK_EXPECTED`` 5, and under Process writes ``LOSS`` (gap, 2, 5 to
5) and ``SEQ_DELIVERED`` (2, 4 to 6, ``LOSS``), returns k and writes the ESB
(1, 1, 0, 0). Under Discard Sequence frame 6 is dropped, and B gets the same
``LOSS`` entry and then ``SEQ_DISCARDED``.

Second boundary loss while parked. After the first case, frames 5 and 6 are
lost and frame 7 (C, flagged) arrives. The header pass reads the ESB only,
because B is parked, and finds 7 ahead of ``PARK_EXPECTED`` 5. The end pass
writes ``LOSS`` (gap, 2, 5 to 6) and ``SEQ_DELIVERED`` (2, 4 to 4, ``LOSS``)
from the record and parks C on the same index k with ``PARK_EXPECTED`` 8 (1,
1, 0, 0).

3.12 Transmit sequencer
-----------------------

The transmit sequencer ``cfx_tx`` takes checked ``SEND_SEQUENCE`` and
``SEND_FRAME`` commands from the command executor, sends their frames on the
MAC transmit stream and reports each command back to the sequence tracker. It
is built from the modules below, in the order a frame passes through them.

.. list-table::
   :header-rows: 1

   * - Module
     - Holds
   * - ``cfx_tx_queue``
     - 32 waiting commands (one ``cfx_ram_sp`` of 32 x 512 bits), exchange order, read-ahead state and the age matrix in flops
   * - ``cfx_tx_sched``
     - 16 slots in flops, start operation, stop match, login limit, frame choice
   * - ``cfx_tx_context``
     - 48 sequence contexts in flops, stop match, frame results, segment of each exchange, end operation
   * - ``cfx_tx_fetch``
     - buffer row reservation, AXI read bursts, frame record and realignment job queues (64 entries each)
   * - ``cfx_tx_align``
     - read data realignment, row assembly and the last read beat of each slot
   * - ``cfx_tx_buffer``
     - payload buffer (one ``cfx_ram_sp`` of 256 x 512 bits)
   * - ``cfx_tx_frame``
     - frame headers, buffer row reads, the lead of written rows and the MAC transmit stream

The ports other than the MAC transmit stream are listed below. Their meaning
is the one given for the start, stop and end operations between the
sequencer and the sequence tracker.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_cmd_valid``, ``s_cmd_ready``, ``s_cmd_data``
     - in/out/in
     - 1, 1, 512
     - command entry as read from the ring; ready is low while 32 commands wait
   * - ``m_start_*``, ``s_started_*``
     - out/in
     - 
     - start operation and its answer, identified by the slot
   * - ``s_stop_valid``, ``s_stop_rx_id``, ``s_stop_seq_id``
     - in
     - 1, 12, 8
     - stop the sequence of an exchange with this SEQ_ID at a frame boundary
   * - ``m_end_*``
     - out
     - 
     - end operation with status, SEQ_CNT range and byte count
   * - ``m_tr_ar_*``, ``m_tr_r_*``
     - out/in
     - 
     - transmit read requester of the AXI manager; ``m_tr_r_ready`` is high outside reset
   * - ``cfg_port_id``
     - in
     - 24
     - S_ID of sequence frames
   * - ``tx_frame``
     - out
     - 1
     - one pulse per frame taken by the MAC
   * - ``tx_active_count``, ``tx_waiting_count``, ``tx_started_count``
     - out
     - 5, 6, 6
     - slots in use, commands held that have not started, and sequences from the accepted start to the accepted end operation
   * - ``tx_held_count``
     - out
     - 7
     - commands taken and not yet ended by an accepted end operation or a refused start
   * - ``busy``
     - out
     - 1
     - 

3.12.1 Command queue
^^^^^^^^^^^^^^^^^^^^

A command waits in the queue until it is handed to a slot. It is written to
the lowest free entry of the queue RAM, and the entry is free again once the
command has been handed over. Beside the RAM each entry has flops for its
valid bit, its RX_ID, a tail bit and a pointer to what it waits behind.

The tail of an exchange is its last command, either a waiting entry or the
sequence context its command was handed to (section 3.12.2). On arrival the
RX_ID of a ``SEND_SEQUENCE`` is compared with every tail entry and every tail
context (32 and 48 comparators). The one match becomes the new entry's
predecessor and loses its tail. When an entry is handed over, its tail bit
passes to its context, and an entry that waits behind it then waits for that
context. A context releases the entry behind it when its end operation is
accepted or its start is refused. An entry can start when it is valid, not
yet chosen and waits for nothing. Sequences of one exchange therefore start in
command order, each only after the end operation of the one before was
accepted, and a waiting entry never blocks the entries of other exchanges.

An entry that waits for a context can be handed over early, to read its frame
ahead, when that context has chosen every frame, is sending and is neither
stopped, failed nor refused. The early hand-over takes a slot and a new
context but sends no start. The slot chooses the single frame of the command,
whose payload is then read while the sequence before it still sends, and the
slot is released again (parked). The entry keeps its place in the queue and
records its context. Once the context ahead has ended, the entry starts: it is
handed to a slot with its own context and nothing left to choose, and its
start operation follows the end before it as without the read ahead. Because
the context of an early entry has chosen all its frames once parked, the next
command of the exchange can go early behind it, so an exchange can have
several frames read ahead. An early hand-over is made only for a command that
fits one frame of the segment of its exchange. The segment is kept in the
context as bits 11:6 of its value, from the start answer or from the context
ahead, so a segment that is not a multiple of 64 bytes is rounded down for
this test. A command that does not fit goes back to its entry and waits for
its start. An early hand-over is made only in a cycle without a start answer,
because both write the same-login flags (section 3.12.3).

Entries are handed over on two paths. The RAM path reads the command for a
start of an entry that read nothing ahead and for an early hand-over, one
entry every three cycles. The start of a parked entry needs no RAM read,
because its tag and RX_ID are in flops, and has a path of its own at one entry
per cycle. Of the entries that either path can take in a cycle, the oldest is
taken, so free slots go to the commands that can start in ring order. The
RAM path is busy for three cycles per entry and waits for the start register,
so the start of a parked entry also waits while an older entry has the slots
and the context of its start, whether or not it has been chosen yet. An age
matrix of 32 by 32 flops keeps the order: on arrival an entry's row is set to
the entries held, and its column is cleared in every row. A command is
eligible only when the resources of its hand-over are free: a slot for the
start of a parked entry, a slot, a context and the start register for any
other start, and two free slots and a context for an early hand-over. While a
frame read ahead waits for its start answer (section 3.12.5), every hand-over
but the start of a parked entry also needs two free slots. The last slot is
kept for those starts, because the frame builder cannot pass the waiting frame
and every other slot may be waiting for room behind it. The chosen entry is
read from the RAM and handed to a slot two cycles later. Commands are not taken
while an entry is being read or handed over, because the RAM has one port.

3.12.2 Slots and sequence contexts
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every command handed over takes a slot and a sequence context. The slot holds
what the frame choice needs and is given back once the last frame of the
sequence has been chosen. The context holds what the frames and the end
operation need and is kept until the end operation is accepted. A sequence is
active while it holds a slot and retired from the release of its slot to its
end operation. At most 16 sequences are active and at most 48 are active,
retired or parked, so up to 32 sequences can have all their frames chosen and
still wait for their read data or for the MAC. ``tx_active_count`` and bits
4:0 of ``TX_STATUS`` count slots in use, an early hand-over included.
``tx_started_count`` (bits 21:16) is a counter that rises with every accepted
start answer and falls when the end operation of a ``SEND_SEQUENCE`` is taken,
so retired sequences stay counted until their end.

A ``SEND_SEQUENCE`` slot sends its start operation and waits for the answer.
A refused start frees the slot, and the context without an end operation once
no frame read ahead for it is left in the pipeline. An
accepted start brings the SEQ_ID, first SEQ_CNT, OX_ID, D_ID, login slot,
concurrent-sequence limit and frame size. The SEQ_CNT of each later frame is
one more than that of the frame before, modulo 65,536, so the normal and the
continuously increasing mode differ only in the tracker's answer. The segment
is the frame size rounded down to a multiple of 4, raised to 256 when
smaller, and limited to ``MAX_PAYLOAD``, so every frame but the last needs no
fill. A ``SEND_FRAME`` needs no start, and its context holds the header of its
command.

The fields of both tables are flops. They are listed below.

.. list-table::
   :header-rows: 1

   * - Table
     - Fields
   * - slot (16)
     - state, context, RX_ID, SEQ_ID, remaining length (24 bits), next host address, next SEQ_CNT, next Parameter, segment, login slot and limit, stop flags, same-login row
   * - context (48)
     - header fields, tag, flags, first and last SEQ_CNT sent, data bytes sent, login slot, segment bits 11:6, frames in the pipeline, sending, stopped, failed, dropped, retired, chosen, held and refused flags

The remaining length is counted down by the length of each frame, so no
divide is needed. Frame records carry the context, not the slot, so a frame
chosen before its slot was released is built from the right fields.

3.12.3 Frame choice
^^^^^^^^^^^^^^^^^^^

A slot is eligible when its start was accepted, it has data left, it is not
stopped or failed and its login allows it to send. A slot handed over early
is eligible for its single frame without these checks. The choice is round-robin
from the slot after the last one chosen. The chosen slot's fields are
registered in the next cycle, and in the third cycle the frame is formed, its
record is queued for fetch and the slot is advanced. A choice is made at most
every second cycle, and the slot being advanced is not chosen again in that
cycle, so a single slot gets a frame every third cycle and several slots one
every second cycle. Frames leave the MAC in the order they are chosen. One
cycle after its last frame is formed, or once it is stopped or failed and has
no frame in the choice stages, the slot is released and its sequence
retired. One slot is released per cycle.

A sequence counts as sending from its first choice until its end operation,
so a retired sequence still counts. Each slot keeps a row of 48 same-login
flags, one per context, written when its start answer arrives. The column of
the answered context is written in every other slot in the same cycle. The
number of sending contexts in the row is registered, and a slot that is not
yet sending is eligible only while that number is below the login's limit (a
limit of 0 counts as 1). A slot answered in a cycle is not eligible in the
next, because its row is written in that cycle. Single frames are not counted.
A context handed over early is marked sending at once and takes the login of
the context ahead, and its column is written in the rows of the other slots in
that cycle. Its exchange therefore counts without a gap from the first choice
of the sequence before it, which is still sending, to the end of the early
one, and its frame reaches the MAC only after that sequence ended. Other slots
of the login see both contexts until the first ends, so they may wait a little
longer than the limit requires, never less.

3.12.4 Fetch and buffer
^^^^^^^^^^^^^^^^^^^^^^^

The payload buffer holds 256 rows of 64 bytes, four frames of 2,112 bytes and
more. Fetch takes a frame only when its rows (length / 64, rounded up) are
free, so read data is never refused and ``m_tr_r_ready`` stays high. The read
covers the 32-byte beats from the first payload byte to the last and is split
into bursts of at most 16 beats that do not cross a 4 KB boundary. Bursts are
issued back to back, and the number outstanding is bounded only by the free
rows and the frame record queue. For every frame
fetch queues a frame record for the frame builder and a realignment job,
each in a 64-entry queue, so the buffer can fill with frames of 256 bytes.

A later frame of a sequence whose first byte is not beat aligned starts in
the beat that ended the frame before it. That beat is not read again. The
realigner keeps the last raw beat of every job in a 256-bit register per slot,
and a job marked shared takes its first raw beat from the register
of its slot and the rest from the read channel. Frames of a slot are fetched
in sequence order and a slot holds one sequence until its last frame is
chosen, so the register holds the beat of the frame before. A read error on
the shared beat has already failed the frame before, which drops every later
frame of the sequence. The mark is not set on a job that follows a job whose
last aligned beat needs the flush cycle described below, because a shared job
emits at its first read beat, and it is not set on a frame that lies within
the shared beat alone. At offset 13 a sequence of 256-byte frames then reads
25 beats per three frames instead of 27.

The realigner takes read beats in order. Aligned beat ``j`` of a frame is the
32 bytes from the buffer offset plus ``32 j``, so it is complete when raw beat
``j + 1`` arrives. A last aligned beat that ends within the last raw beat is
written in the next cycle, which is free, because the next frame's first raw
beat emits nothing unless that frame is shared, and fetch does not mark it so.
Bytes past the frame length are zero, which gives the fill bytes. Aligned
beats are paired into rows, every frame starts on a new row, and the read
error flag of the frame is queued when its last row is written. Row writes
take the single RAM port whenever they come, and row reads take the other
cycles.

3.12.5 Header and transmit
^^^^^^^^^^^^^^^^^^^^^^^^^^

The frame builder takes the frame record at the head of its queue when the
frame is complete in the buffer and its context is not held. A context handed
over early is held until its start answer or refusal, so a frame read ahead
waits at the head of the queue for its start, which follows the end of every
earlier frame of its exchange. The SEQ_CNT of the first frame of a sequence is
taken from the context there, because the slot chose it before the answer. A frame with a read error, and every frame of
a stopped or failed sequence, is dropped there together with its rows. Any
other frame gets its header from the fields of its context. The header is
queued in a two-entry queue, and the rows are read into a four-row queue. The
next record is taken in the cycle of the last row read of the frame before,
because a frame whose last row holds a single beat makes as many buffer
accesses (one write and one read per row) as it has transfers, and an idle
cycle of the port between two frames would be lost on the MAC. The header
fields of sequence frames are set as
listed below.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - R_CTL, TYPE, DF_CTL
     - from the command
   * - D_ID, OX_ID, SEQ_ID
     - from the start answer
   * - S_ID
     - ``cfg_port_id``
   * - CS_CTL
     - 0
   * - RX_ID
     - from the command
   * - SEQ_CNT
     - first SEQ_CNT plus the frame number, modulo 65,536
   * - Parameter
     - base plus the frame's offset in the sequence with ``RO``, otherwise the base
   * - F_CTL
     - exchange context on every frame, first sequence and relative offset on every frame when asked, end of sequence on the last frame, last sequence and sequence initiative on the last frame when asked, fill bytes on the last frame

A ``SEND_FRAME`` goes out with the header of its command, except that the
fill bits of F_CTL are set to ``(4 - L mod 4) mod 4``. The decoded flags are
copies of the F_CTL bits, and ``m_tx_sof_initiate`` is set on the first frame
of a sequence and on every single frame. The MAC stream is driven from the
heads of the header and row queues, so a frame follows the previous one
without an idle cycle. A header is offered only once the first row of its
payload is in the row queue, so the first frame after an idle stream has no
idle cycle after its header either.

While frames flow, the read channel delivers the rows of a frame in fewer
cycles than the MAC takes to send it, because the MAC also sends a header. The
rows written ahead of the MAC therefore grow by up to one beat per frame, but
they start from nothing, and a frame of 2,112 bytes behind smaller ones would
wait for its last rows. The frame builder avoids this with a lead. Once its
record queue has run empty, the next frame that is not dropped is taken only
when the rows written and not yet taken hold a frame of ``MAX_PAYLOAD`` and 32
rows more (``CFX_TX_LEAD_MARGIN``, 65 rows on the default build), or when no
reserved row is still to be written. A flop records that the queue has run
empty, and two counters hold the rows reserved by fetch and not yet written
and the rows written and not yet taken. The 32 rows cover the command entries
read on the same channel and the first frames of unaligned sequences, which
read one beat more than they send. The 256 rows of the buffer hold the lead,
64 rows of reads in flight for a read latency of 128 cycles and the frame
being sent. Read data fills at most one row every two cycles, so the lead
delays the first frame of a burst by up to about 120 cycles once that frame is
complete. This figure is counted from the read rate and is not measured by a
test. A burst shorter than the lead is sent once its last row is written.

3.12.6 End, stop and errors
^^^^^^^^^^^^^^^^^^^^^^^^^^^

A retired sequence ends when none of its frames is left in the pipeline, that
is once its last frame was accepted by the MAC or dropped. Ready contexts are
taken round-robin into the end register, one per cycle while the tracker
accepts them. A context whose start was refused after its frame was read
ahead drops that frame like a stopped one, reports no read error, and is freed
without an end operation once the frame has left the pipeline. The status is 1
(read error) when a frame was dropped for a read error, 2 (stopped) when the sequence was stopped while it still had frames to
choose or a frame was dropped after the stop, and 0 otherwise. The last
SEQ_CNT is the one of the last frame sent, or the first minus one when none
was sent, and the byte count is the data bytes sent. A single frame reports
its header's SEQ_CNT as first and last.

A stop is registered in the slot table and in the context table. The context
table compares it with the RX_ID and SEQ_ID of every sequence whose start
answer has arrived, active or retired, and marks a matching context stopped,
because a retired sequence can still hold chosen frames that wait for their
read data or for the MAC. The slot table compares it with the running slots,
and a matching slot chooses no further frame. Every frame of a stopped context
is dropped when it reaches the frame builder, and at most the two frames whose
headers are queued still go out. A frame dropped after the stop reports no
read error. A slot whose start request the tracker has taken but whose answer
has not yet arrived keeps the SEQ_ID of a stop with its RX_ID, and the stop
takes effect when the answer carries the same SEQ_ID. Such a sequence ends
with no frame. Every other stop is ignored. This covers a close that found the sequence active just
before its end operation was processed. Its stop names the ended SEQ_ID, so
it cannot stop the next sequence of the exchange. After a read error the
failing frame and every later frame of its sequence are dropped.

``busy`` is high while a command waits, a slot or a context is in use, a frame
is in any queue or a read is outstanding. The clock enable of the unit is
``rst | busy | s_cmd_valid | s_started_valid | s_stop_valid | m_tr_r_valid``.

3.12.7 Measured rate
^^^^^^^^^^^^^^^^^^^^

``make test-tx_rate`` and ``make test-tx_rate_small`` measure the MAC rate
with a read latency of 128 cycles, an always-ready MAC and AXI port, and the
MAC held while the buffer fills. Multi-frame sequences run on 16 exchanges,
single-frame sequences of 128 bytes on 16 exchanges with 40 queued on each,
and all single-frame sizes on 64 exchanges. The results are listed below.

.. list-table::
   :header-rows: 1

   * - Traffic
     - Buffer alignment
     - Transfers per cycle
   * - sequences of 2,112-byte frames
     - 32-byte aligned
     - 1.000
   * - sequences of 2,112-byte frames
     - offset 13
     - 1.000
   * - sequences of 256-byte frames
     - 32-byte aligned
     - 1.000
   * - sequences of 256-byte frames
     - offset 13
     - 1.000
   * - single-frame sequences of 128 bytes, 16 exchanges
     - 32-byte aligned
     - 1.000
   * - single-frame sequences of 128 bytes, 16 exchanges
     - offset 13
     - 1.000
   * - single-frame sequences of 2,112 bytes
     - 32-byte aligned
     - 1.000
   * - single-frame sequences of 2,112 bytes
     - offset 13
     - 1.000
   * - single-frame sequences of 256 bytes
     - 32-byte aligned
     - 1.000
   * - single-frame sequences of 256 bytes
     - offset 13
     - 1.000
   * - single-frame sequences of 128 bytes
     - 32-byte aligned
     - 1.000
   * - single-frame sequences of 128 bytes
     - offset 13
     - 1.000

At the top level the command entries are read on the same AXI read channel
as the payload, two beats each, and the host queues read ahead 64 entries
less the commands that the sequencer holds, but at least 16 (section 3.8).
``make test-tx_rate_ring`` reads every command entry through the read model
of the testbench in this way. The model serves bursts in order, limits the
entries read ahead by ``tx_held_count`` as the host queues do and offers at
most one command every four cycles, and the start answer follows four cycles
after the request. Six sequences of three 256-byte frames are queued on each
exchange at once, and the rate is taken from the 17th frame to the 17th
before the last. The results are listed below.

.. list-table::
   :header-rows: 1

   * - Exchanges
     - Buffer alignment
     - Transfers per cycle
   * - 16
     - 32-byte aligned
     - 1.000
   * - 16
     - offset 13
     - 1.000
   * - 32
     - 32-byte aligned
     - 1.000

From the first payload beat the read channel is never idle. A 256-byte frame
needs 8 read beats for its 9 transfers aligned, and 25 beats per three frames
at offset 13 once the shared beat is not read again, so the MAC gains one beat
per frame aligned and two per sequence at offset 13. The first 64 entries are
read before any payload. Every later entry is read as a command leaves the
sequencer, one per sequence, which fits within that margin and the lead of
section 3.12.5, so in ``top_tx_rate_256`` the MAC waits for no frame after the
first. The next sequences of the exchanges are started and
fetched long before their frames are due, so the round trip of the end and
start operations does not show in this traffic. Single-frame sequences of 128
bytes read 4 payload beats and one 2-beat entry for 5 transfers, so over a
long run the read channel bounds them to 0.83 transfers per cycle aligned and
0.71 at offset 13.

``make test-tx_rate_mixed`` sends segments of 256, 512, 1,000, 1,024 and
2,112 bytes, four exchanges of each size, with five sequences of three to five
frames queued on every exchange at once. A sequence of n frames is n - 1
segments and 128 bytes to n segments long. The MAC is not held, and the rate
is taken from the end of the 11th frame to the end of the 10th before the
last. Three draws of the lengths, aligned and at offset 13, one draw with the
start answer 80 cycles after the request and two with read bursts of 2 to 128
cycles, served in order, all reach 1.000 transfers per cycle.

An exchange starts its next sequence only after the end operation of the one
before, but the payload of its next sequences is read while the one before
sends (section 3.12.1), so single-frame sequences of 128 bytes reach the full
rate on 16 exchanges. A single exchange is bounded by the round trip of its
end and start operations, because its next frame waits for its start answer.
Frames whose last 64-byte row holds a single 32-byte beat use every cycle of
the single buffer port, and the realigner's write pattern costs an occasional
cycle. With 64 frames of reads outstanding when the MAC is released, the
realigner's row writes also meet the frame builder's row reads on that port.
``make test-tx_rate_small`` measures single-frame sequences of 160 bytes on 16
exchanges at 0.994 transfers per cycle from aligned buffers and those of 200
bytes at 0.988, with the MAC held while the buffer fills.

The unit has been synthesized alone only from an earlier RTL, which lacks the
read ahead, the 64-entry frame queues, the shared beat and the lead of section
3.12.5. That run used the flow of ``make synth`` (``make synth
SYNTH_TOP=cfx_tx``) with the RAMs on fakeram7 macros, and its netlist was
timed with the same timing script. The results at the slow corner, before
placement, are listed below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - cells
     - 197,867 (102,690 in the sequence contexts)
   * - area
     - 33,759 um\ :sup:`2` (27 % in flops, 12,900 um\ :sup:`2` in the sequence contexts)
   * - worst setup slack at 3,125 ps
     - +1,166 ps (start answer port to the context fields)

The frame queues hold 64 entries of 68, 29 and 1 bits, and the slot
registers of the realigner hold 4,096 flops, counted from the widths. The slot
register read is a 16-way multiplexer on the data input of the realigner's
byte shifter, beside the shift selection from the same job queue head, and it
is not timed. The four modules that carry the read ahead were synthesized
each alone by the same flow (``make synth`` with ``SYNTH_TOP`` set to the
module), with the port delays of the constraint file on their own ports, from
an RTL that lacks the frame queues, the shared beat, the lead and the stop
match of ``cfx_tx_context``. Every endpoint meets the period, the worst with 596 ps of
slack (an output of ``cfx_tx_sched``), and ``cfx_tx_context`` maps to 115,991
cells with 13,539 flops. The stop match maps to about 1,600 cells, 21 of them
flops, in a synthesis of that logic alone with Yosys and ABC on the ASAP7
cells. The 48 sequence contexts hold about 13,000 flops. On the rate test a build
with 32 contexts also reaches 1.000 transfers per cycle for 128-byte
sequences, and one with 28 reaches 0.89. The larger table leaves room for
start and end operations that take longer than the one to four cycles of the
testbench.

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
     - transmit sequencer
   * - 10
     - login reclaim

The transmit sequencer ``cfx_tx`` runs on bit 9. Its enable is ``rst``, its
``busy``, a transmit command from the host queues, a start answer or a stop
from the sequence tracker, or read data on the ``tr`` requester. The sequence
tracker's enable also includes the sequencer's start and end valids, the AXI
manager's includes the ``tr`` read address valid, and the registers' includes
the ``tx_frame`` pulse. The sequencer's connections in ``cfx_top`` are listed
below.

.. list-table::
   :header-rows: 1

   * - Ports of ``cfx_tx``
     - Connected to
   * - ``s_cmd_*``
     - ``m_send_*`` of the host queues
   * - ``m_start_*``, ``s_started_*``, ``s_stop_*``, ``m_end_*``
     - the transmit ports of the sequence tracker
   * - ``m_tr_ar_*``, ``m_tr_r_*``
     - the ``tr`` read requester of the AXI manager (ID 2)
   * - ``m_tx_*``
     - the MAC transmit port of ``cfx_top``
   * - ``cfg_port_id``, ``tx_frame``, ``tx_active_count``, ``tx_waiting_count``
     - ``PORT_ID``, ``TX_FRAMES`` and ``TX_STATUS`` of the registers
   * - ``tx_held_count``
     - the command fetcher of the host queues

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
