=================================
Coalinga-FC2 Design Review Record
=================================

1 Method
========

The plan was reviewed before design work by reviewers who had no part in it
and who received only the requirements and the plan. Each finding is a
concrete case worked through the plan. A second set of cases came from a later
reading of the plan and the requirements. The tables below keep every finding
that held, the change it caused, and the test or run that covers it, with the
test's result in ``make test``. A row whose part is not built says so.

2 Findings on the Plan
======================

The findings of the first review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A long frame reads its ESB and SSB at its header pass. A timeout, post buffer, abort or close lands in its window, and the end pass writes back its stale copy, so the update is lost or an SSB is freed twice.
     - high
     - The in-window frame's rows sit in a held register that every other operation reads and updates; the end pass merges into it. A timer check counts the in-window frame as activity.
     - top_r1_stale_writeback (passes); context pipeline model (make model)
   * - R2
     - A sequence times out and frees its SSB, then its delayed last frame opens a phantom sequence that is delivered twice or written after a discard.
     - high
     - The ESB records the last ended sequence; its frames that are not a legal start are dropped and never written. The start of a sequence is marked by the start flag (SOFi3).
     - top_r2_late_frame (passes); sequence rules model (make model)
   * - R3
     - A CRC-bad frame with a corrupt offset is written cut-through over accepted bytes, or a corrupt SEQ_CNT moves the expected value.
     - high
     - A CRC-bad frame changes no state. Cut-through only when SEQ_CNT and offset match; other frames are held until the CRC result. WSTRB masks bytes past the negotiated size.
     - top_r3_crc_header (passes)
   * - R4
     - Under Discard Exchange an older sequence waits for its timeout while many one-frame sequences complete and are held without bound.
     - high
     - One held delivery per ESB, and a held sequence counts as open, so the open-sequence limits bound it.
     - top_r4_held_bound (passes); sequence rules model (make model)
   * - R5
     - A login slot is reused before reclaim, or an OX_ID is reused after re-login while its old tag is still present.
     - high
     - Generations advance on every login command; tags carry slot and generation; a first-sequence frame on a stale tag replaces it and the old exchange is terminated.
     - top_r5_slot_reuse (passes)
   * - R6
     - A command opens an exchange and its first-burst frame looks the key up before the tag is written, or two opens in one set lose a way.
     - high
     - A header pass whose set has an unresolved open waits for it; resolved inserts and deletes are forwarded from a write buffer.
     - top_r6_tag_forwarding, top_model_p1, lookup_default (passes); context pipeline model (make model)
   * - R7
     - Two transmit sequences of one exchange are interleaved and reuse SEQ_CNT values.
     - high
     - One active transmit sequence per exchange; SEQ_ID and SEQ_CNT range reserved in the ESB at transmit start.
     - top_tx_second_waiting, top_tx_seqcnt, top_r7_tx_interleave, top_tx_random (pass); tx_order (passes)
   * - R8
     - With the header riding on the first payload beat, a 128-byte frame arrives in four cycles but needs five or six W beats.
     - high
     - The header is its own transfer, so a 128-byte frame takes five cycles; ring writes have their own tracker; payload buffers use 512-bit rows.
     - top_r8_axi_headroom, top_rate (passes)
   * - R9
     - The initiator reuses an OX_ID after the response with the last-sequence flag but before the host's close; the new command hits the old ESB and is written over delivered data.
     - high
     - The exchange ends and its tag is deleted when a last-sequence sequence completes; the index is freed by the host's close.
     - top_r9_oxid_reuse, top_last_seq_tx_key_sweep (a first-sequence frame of the key swept across the last-sequence transmit end) (pass)
   * - R10
     - Counting every per-exchange RAM as context gives four accesses for a middle frame.
     - accepted
     - Context means login, ESB and SSB rows; the other RAMs are counted and reported beside it.
     - top_r10_ram_access, top_ctx_access (passes)
   * - R11
     - Completion writes share the 32 data bursts and halve the write-response latency that full rate tolerates.
     - medium
     - Completion and ring writes have their own trackers; the specification states the supported latency.
     - top_r11_write_latency, top_rate (passes)
   * - R12
     - A reclaim walk of 4,096 ESBs after a login removal keeps units busy past the idle window.
     - medium
     - A login map packs 16 slots a row, so a pass takes 256 row reads.
     - top_r12_reclaim_idle checks the idle target after a removal (passes), top_reclaim_remove, top_reclaim_relogin and top_model_p3 (pass)

3 Later Cases
=============

The cases found by the later reading are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - A first-burst frame is dropped on a full unsolicited ring, yet the tracker counts it as received, so an incomplete sequence is delivered.
     - high
     - The ring slot is reserved at the end pass. Without a slot the frame is rejected and its SEQ_CNT counts as lost, or the exchange is refused.
     - top_c1_ring_full_loss (passes)
   * - C2
     - A queued host command acts on a new exchange that reuses the index of a terminated one.
     - high
     - A terminated exchange's index stays reserved until the host's close for it is read from the in-order command ring.
     - top_c2_command_reuse (passes)
   * - C3
     - Two frames lost at a sequence boundary in continuously increasing mode let an incomplete sequence be delivered, or a complete one be discarded.
     - high
     - The MAC delivers a start flag from SOFi3; a gap before a flagged frame is charged to the earlier sequence.
     - top_c3_boundary_loss (passes)
   * - C4
     - Name-server replies and the fabric login accept are dropped by classification and the D_ID filter before firmware sees them.
     - high
     - Only FCP frames and ABTS of remotely originated exchanges go to the context pipeline, and only they are filtered by D_ID.
     - top_c4_firmware_frames (passes)
   * - C5
     - The first frame of a sequence with a corrupt offset is cut through over accepted bytes of an earlier sequence.
     - high
     - The ESB keeps the next offset; a first frame is cut through only if it matches it and no other sequence is open, and is held otherwise.
     - top_c5_first_frame_offset (passes)
   * - C6
     - Host closes free ESB indices one per cycle, faster than the login map takes updates (one per two cycles), so the tracker's map updates queue behind ``s_map_ready``. An exchange of slot 5 opens at the end pass in the cycle a re-login of slot 5 is accepted, and its map update reaches the reclaim unit after the walk has read its row. The exchange keeps the old generation and is not terminated until the next pass of slot 5 or the host's close.
     - medium
     - The reclaim unit reads no row before 9 cycles after the pass starts and sees every update of a row offered up to its read. The specification bounds the other side: the map update of an opening exchange is offered no later than 8 cycles after the pass starts, so the tracker must not queue it behind other updates.
     - reclaim_default, reclaim_small (updates racing the walk, passes); top_reclaim_open_window (a re-login or remove swept across a first-sequence frame's passes, passes)
   * - C7
     - The parked opening of a sequence (Coalinga-FC2 Microarchitecture, section 3.11) and the three outcomes it changes in the Interface Specification (sections 8.2 and 8.3) were reviewed. These cases were worked frame by frame and access by access with SEQ_CNT values: the last frame of A lost, two frames lost across the boundary, A's last frame arriving after B's first, a timeout of A, a timeout of a parked sequence, a timer check in the window of a parked opening, Discard Sequence and Discard Exchange with a held delivery, a close, an abort and a reclaim terminate that find a parked sequence, a CRC-bad middle frame, a rejected next frame (oversize, offset), wrap across FFFFh at the boundary, the per-login count and the SSB free list across park and unpark, and back-to-back frames with a header pass behind an end pass that parks. Every class of the access table (Interface Specification, section 14) was recomputed and holds, and the classes it leaves out (dropped, refused, a Discard Exchange loss, a held release) stay at three or fewer.
     - none
     - The three changed outcomes are accepted, and each is needed for the access limit. A start in continuously increasing mode that finds no SEQ_CNT missing, and so writes an empty ``LOSS`` range, only follows a broken initiator assumption. Under Process an unflagged start that ends the open sequence reports every lost SEQ_CNT once, where the earlier rule reported the open sequence's tail twice (first missing, then timeout). C9 gives the exception under Discard Sequence. The normal-mode copy rule follows from the SEQ_ID assumption. The scheme can be built once C8 to C10 are fixed. C11 and C12 are document changes.
     - make model (both models, no error, state counts as in the Protocol and Pipeline Models document); top_park_last_lost, top_park_boundary_lost, top_park_timeout, top_park_held, top_park_close, top_park_crc, top_park_second_loss, top_ctx_access with the new classes, tracker_park (pass)
   * - C8
     - The Interface Specification counts only a frame of the sequence as activity (sections 9.3 and 13). Continuously increasing mode, Process, ``E_D_TOV`` 10 ticks. A (SEQ_ID 1) takes frame 2 at tick 100 and loses frame 3. Frame 4 (flagged, SEQ_ID 2, 2,112 bytes) reads the ESB and A's SSB at its header pass, and A's check reaches the pipeline at tick 111, before frame 4's end pass. By the specification A times out (``LOSS`` timeout, 1, 3 to 3), and frame 4 then opens B with a new SSB, which is four accesses. The context pipeline model counts frame 4 as activity of A because the held frame read A's SSB, so A ends by frame 4's gap loss (reason 1, not 4). The reference model suspends every timeout of an exchange while any frame of it is in its window, so in normal mode a middle frame of B also keeps A from timing out.
     - high
     - The parked opening states for sections 9.3 and 13 of the Interface Specification that a frame counts as activity of every sequence whose SSB or parked record its header pass read, from its header pass to its end pass, and of none when its header pass drops it for its login or its exchange. The timer check of the Coalinga-FC2 Microarchitecture (section 3.11.2) states the same rule. The context pipeline model and the reference model apply the same rule.
     - the reference model counts a start frame in its window as activity of the open sequence; no top-level race test
   * - C9
     - Under Discard Sequence a gap charged to a discarding open sequence is not reported (Interface Specification, section 12.2), and the range can hold whole sequences. Continuously increasing mode: A (SEQ_ID 1) is 0 to 3, Z (SEQ_ID 2) is 4, B (SEQ_ID 3) is 5 to 7. Frame 1 is oversize and rejected, so A is discarding and frame 2 is dropped. Frames 3, 4 and 5 are lost. Frame 6 arrives without the start flag, so ``b`` is 5. A's range 3 to 4 is not reported, A gets ``SEQ_DISCARDED`` and B reports ``LOSS`` (first missing, 3, 5 to 5). SEQ_CNT 4, all of Z, is in no ``LOSS`` entry, against the requirement that a missing frame is always reported. The earlier rule reported 3 to 5 as B's first missing loss. With frame 5 arriving flagged the same gap was already hidden before the scheme. The sequence rules model cannot find it, because it reports a sequence lost whole whatever the policy and allows two faults.
     - high
     - The parked opening has section 8.3 of the Interface Specification write the gap charged at a sequence start in a ``LOSS`` entry with the charged sequence's SEQ_ID and the whole range, also when that sequence is discarding. Its text for section 12.2 names this as the one loss a discarding sequence still reports, and the end pass of the Coalinga-FC2 Microarchitecture (section 3.11.2) writes it.
     - top_park_boundary_lost (discarding A, range 3 to 4 reported), top_park_second_loss (discarding parked B) (pass)
   * - C10
     - Continuously increasing mode, Process, ``CONCURRENT_SEQ`` 1 (or all SSBs open across the exchanges). A is open on SSB k and its last frame 3 is lost. Frame 4 (flagged, good) starts B. Section 8.1 of the Interface Specification refuses B, because the login already has ``CONCURRENT_SEQ`` open sequences (or no SSB is free), so a good frame is lost and B is later delivered with ``LOSS``. The microarchitecture parks B on k with no free-list pop, and the completion order of section 11.2 puts A's result before ``LIMIT``. The sequence tracker of the plan counts the ended sequence for the login and free-SSB checks but not for the exchange's own limit. The outcome is not specified.
     - medium
     - The parked opening states for section 8.1 of the Interface Specification that a sequence ended by the same frame gives up its place in all three limits (exchange, ``CONCURRENT_SEQ``, free SSBs) before the check, so the sequence the frame opens is never refused, and that the park leaves the login's count unchanged. The Coalinga-FC2 Microarchitecture (sections 3.11 and 3.11.2) counts the ended sequence as gone in the exchange's limit too and lists no refused parked opening.
     - top_park_limit (CONCURRENT_SEQ 1, exchange limit 1, no free SSB) (passes)
   * - C11
     - ABTS or ``ABORT_EXCHANGE`` finds B parked on SSB k with ``PARK_WHEEL`` 17, while row k still holds A's wheel slot 9. The operation table (Coalinga-FC2 Microarchitecture, section 3.11.2) gives only the highest SEQ_CNT for a parked sequence. An abort that disarms at the wheel slot of the SSB row, as it does for an unparked sequence, clears slot 9 and leaves bit 17 set. That bit's check later wakes the wheel and the tracker after traffic has stopped. The return of k to the free list and the per-login decrement are not stated either.
     - low
     - The parked opening has section 9.4 of the Interface Specification release every open sequence at an abort, parked ones included, as a close does, and a termination follows it through section 9.5. The operation table of the Coalinga-FC2 Microarchitecture (section 3.11.2) releases a parked sequence at a close, an abort and a reclaim terminate with k returned to the free list, the login's counter decremented and the wheel disarmed at ``PARK_WHEEL``, and section 3.11.5 gives the reason for that slot.
     - top_park_close (close, ABORT_EXCHANGE, ABTS and re-login with B parked; TIMER_CHECKS with no sequence open, login count free again) (passes). As built, the wheel slot of every open sequence is kept in its ESB slot, so a parked slot holds its own wheel slot and no PARK_WHEEL field is needed
   * - C12
     - No model checks the SEQ_CNT state of a parked sequence. In the sequence rules model a sequence has at most two frames, so a frame that opens a sequence without the start flag is its last and nothing is parked after it, and the split ranges and ``FIRST_BACK`` are never reached. The context pipeline model has no SEQ_CNT, so the SEQ_CNT fields of the parked record are checked in neither model, and the case of the Coalinga-FC2 Microarchitecture, section 3.11.5, is reachable in neither.
     - low
     - The Protocol and Pipeline Models document (section 3) lists the SEQ_CNT state of a parked sequence among what the models leave out, together with its wheel slot, per-login count and free-list use, and names the tests that cover them.
     - the reference model self-test works the cases of the Coalinga-FC2 Microarchitecture, section 3.11.5, and top_park_* runs them under each policy (pass)

4 Architecture Changes
======================

The later changes to the exchange lookup, timer wheel, login reclaim,
placement engine, transmit sequencer and command intake were reviewed in the
same way, from the requirements, the Interface Specification and the
Coalinga-FC2 Microarchitecture alone. The findings and the changes found sound
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - Set 9 and the overflow CAM are full, and CAM entry 3 holds the tag of exchange X, whose key falls in set 4. X's last frame (end of sequence, last sequence) is followed at once by an FCP command whose key falls in set 9. The command's header pass is in another set, so it is not held behind X's end pass (Coalinga-FC2 Microarchitecture, section 3.3). It finds set 9 and the CAM full and is refused (``REFUSED``, table full), although X's end pass reaches the context pipeline first and frees CAM entry 3. By the pipeline order of the Interface Specification (section 13) the command opens in that entry. Section 7.2 does not say when a deleted way or CAM entry can be taken by a key of another set.
     - medium
     - The Interface Specification (sections 7.2 and 13) states the window. A deleted way or CAM entry is free for lookups after the delete is written to the tag table, and an open of another key that meets it before that may take the entry or be refused. No change to the block.
     - none; no test forces the window
   * - A2
     - The timer wheel changes (Interface Specification, section 9.3, and Coalinga-FC2 Microarchitecture, section 3.10) were worked through these cases: ``TICK_PERIOD`` 1 with ``E_D_TOV`` 1, where every arm is late and marked and the loss comes within 67 + 8n cycles, an arm compared in the cycle its empty slot comes due, an arm's read and write against a drain read of the same row, a lag past 64 with a full 1,024-bit row in the drain register, the step of the lag from 128 to 65 with arms due between the old and new take position, a marked row that also holds arms due one revolution later (read early and armed again), and a disarm that empties a marked row. No arm was lost or checked later than the bound.
     - none
     - No change needed.
     - timer wheel proof (lag under one revolution); a lag past one revolution is covered only by the cases worked here
   * - A3
     - The merged walk read of the login reclaim (Interface Specification, section 9.5) was worked through these cases: an update offered at ``s_map`` in the cycle of the walk read while the queue is full, a set and then a clear of one entry both queued, a close and a reopen of one ESB index for another slot, an update written in the cycle before the read, eight queued updates against 256 row reads, and the opening map update 8 cycles after the pass starts against the first read at 9. Every row read saw every update offered up to its cycle, and each update cost at most 2 cycles.
     - none
     - No change needed.
     - reclaim_default, reclaim_small (updates racing the walk, as for C6)
   * - A4
     - Process, normal mode, completion ring full. A (SEQ_ID 1) completes with every write good, and its ``SEQ_DELIVERED`` waits in the event queue for ``m_event_ready``. B (SEQ_ID 2) follows, then C starts with SEQ_ID 1 again (start flag), and a data burst of C returns SLVERR. Only events wait for earlier bursts, so the response of C's burst is applied while A's event still waits, and SEQ_ID 1 is marked. When the ring drains, A's event finds SEQ_ID 1 marked, carries ``WRITE_ERROR`` and removes the mark, and C is delivered without ``WRITE_ERROR``. The failed write is charged to A, and C is reported good with data missing from its buffer (Interface Specification, section 4.4).
     - high
     - Does not occur. A data response is applied to the marks only after every event ahead of its frame has left, so the failed burst of C waits until the ``SEQ_DELIVERED`` of A has left without ``WRITE_ERROR``, and C carries it. Responses of later frames wait while the ring is full, which the suggested fix would avoid. The Coalinga-FC2 Microarchitecture (section 3.5) states this order.
     - place_ring_errors and place_small_ring_errors, a SEQ_ID used again behind a full ring with early, late and mixed responses (pass). place_ring_errors fails when responses are applied ahead of a waiting event.
   * - A5
     - The Coalinga-FC2 Microarchitecture (section 3.5) holds that a third marked SEQ_ID needs a cut-through frame dropped for a bad CRC. With the completion ring full, A (SEQ_ID 1) and B (SEQ_ID 2) each complete with a failed burst, and their results wait in the event queue with their marks still set. A failed burst of C (SEQ_ID 3) then sets the overflow bit. After the ring drains, every later result of the exchange carries ``WRITE_ERROR`` until an abort, termination or close, although its own writes were good.
     - medium
     - Does not occur. The failed bursts of B and C are applied only after the results before them have left, so A's mark is removed before B's is set and the overflow bit is not reached. The Coalinga-FC2 Microarchitecture (section 3.5) states that the bound of two SEQ_IDs holds while results wait for a full ring.
     - place_ring_errors and place_small_ring_errors, three failed sequences in turn behind a full ring, then two good results without ``WRITE_ERROR`` (pass)
   * - A6
     - Exchanges 6 and 7 share row 3 of the write error marks. The ``SEQ_DELIVERED`` of exchange 6 reads row 3 for its flag and is offered while the completion ring is full, and its data cannot change before the transfer. A data burst of exchange 7 (SEQ_ID 2) fails, and its mark update reads row 3 and writes it back with SEQ_ID 2 marked. When the ring drains, the event leaves and writes row 3 from its earlier read, because the RAM has no write mask, so the mark of exchange 7 is lost and its sequence is delivered without ``WRITE_ERROR``. The Coalinga-FC2 Microarchitecture (section 3.5) states no stall or merge of a mark update between the read and the write of a release. The same holds for a later sequence of exchange 6 itself.
     - high
     - Does not occur, because the mark processor stalls. The release reads the row as it leaves the idle state and keeps the read on the RAM output, and no mark update starts until the event is accepted, so the row it writes is the row it read. The failed burst of exchange 7 is then applied after the event of exchange 6 has left. The Coalinga-FC2 Microarchitecture (section 3.5) states the stall, and that later responses wait in the 256-entry data burst table while the ring is full.
     - place_ring_errors and place_small_ring_errors, results of both exchanges of a row waiting behind a full ring with failed bursts of one of them between (pass); place_seq_errors (neighbouring exchange, ring not full)
   * - A7
     - Exchange W sends a long sequence of 128-byte frames (``RX_SIZE`` 128), which alone keeps the MAC at one transfer per cycle. Exchange Z has single-frame 128-byte ``SEND_SEQUENCE`` commands queued. Each Z command is handed over early as soon as the one before has chosen its frame, so its frame is chosen one or two W frames behind the previous Z frame. At the head of the frame queue it is held for the end of that sequence and its own start, and the W frames behind it wait too, because frames leave in the order they are chosen. The stages the Coalinga-FC2 Microarchitecture lists (end register, end issue, parked hand-over, start issue, E, S and D, answer, header queue) take about 13 cycles with an idle pipeline, more when transmit operations wait for issue, against 5 to 10 cycles of W frames between. The MAC idles for the difference at every Z frame, where without the read ahead W filled those cycles. The transmit rate target (Interface Specification, section 15) is missed for this load, and the measured rates of section 3.12.7 cover only loads in which every exchange reads ahead.
     - medium
     - not fixed; listed as a known issue of the release
     - none; the measured transmit rates cover loads where every exchange reads ahead
   * - A8
     - The Interface Specification (section 11.1) says that command reading stalls while the transmit sequencer holds 32 commands. With 32 commands held and 40 more ``SEND_SEQUENCE`` entries posted, that sentence reads no entry and leaves ``CMD_CONSUMER`` unchanged, and the read ahead of the same section reads all 40 and advances ``CMD_CONSUMER`` by 40. A test written from the specification cannot tell which is right. The rest of the intake was worked through and holds: one-entry bursts as ``CMD_PRODUCER`` moves by one, bursts at the ring end and at a 512-byte boundary with a ring base aligned only to 64 bytes, 64 credits against a read latency of 128 cycles with the executor at one entry in three cycles (about 43 in flight needed), entry writes every other cycle against reads, and a read error on the second beat of one entry of an eight-entry burst.
     - low
     - Reading is bounded by the read ahead alone, and execution stalls while the sequencer is full. The commands that the sequencer holds count against the 64 entries read ahead, down to a floor of 16 (Interface Specification, section 11.1).
     - none; the read ahead with a full sequencer is not tested on its own
   * - A9
     - The hold of a last-sequence transmit end, which covers only the header passes of its tag set and RX_ID, was worked through these cases: a pass issued in the cycle the end is first offered, the one-cycle-late report of passes in flight, two ends listed with a third waiting, two exchanges whose tags share a set, and a close while the sequence is active. Each frame was handled on one side of the end. The other changes held as well: byte ranges of two sequences of one exchange that meet in part or lie near the buffer end, a ring frame during a stop, the entry width of the frame context queue (Coalinga-FC2 Microarchitecture, section 3.5), and the command read-ahead at its floor of 16 with the transmit sequencer full (up to 80 commands held).
     - none
     - No change needed. The Interface Specification (sections 10.2 and 11.1) and the Coalinga-FC2 Microarchitecture (section 3.3) state the first cycle of the hold, the half-open byte ranges with the assumption of section 16 they rest on, and the count of held transmit commands.
     - top_rx_rate_tx_last, top_last_seq_tx_key_sweep, lookup phase tx_end_other, top_order_overlap, top_tx_rate_256
   * - A10
     - Continuously increasing mode. Sequence A is open with expected SEQ_CNT 1000 when a transmit sequence ends with SEQ_CNT 999, so the exchange's next SEQ_CNT is 1000 and A is marked. A then receives 1000 to 34000 in order and ends. A marked sequence's end moves the value only to a SEQ_CNT ahead of it, and 34001 lies more than half the range past 1000, so the value stays 1000. The peer's next sequence, flagged at 34001, is behind it and dropped as stale with no loss reported. Gaps that span more than half the range, and a sequence marked because it opened behind the value, do the same.
     - low
     - A marked sequence counts the ESB's value until a frame of it is not behind that value. That frame sets a bit of ``CFX_SSB_REACHED`` in the SSB write it makes anyway, and from then on the sequence's expected SEQ_CNT is the value. A transmit end marks the place with its own bit (``CFX_SQ_TX_SET``), which selects the second bit, because it writes no SSB. Every counted frame is thus compared only with the value before it (Coalinga-FC2 Microarchitecture, section 3.4). Anchoring the value in the SSB was rejected: a transmit end that sets the ESB to the anchored value would look reached.
     - tracker_seqcnt, top_seqcnt_gap_pass, top_seqcnt_gap_orders and their ``top_min_`` forms (pass)
   * - A11
     - The loss range of a sequence split by a frame behind its expected value, the later of two values exactly 32,768 apart, and the six-cycle delay bound of a throttled held frame (the bubble at a change of slot is not given a length) cannot be recomputed from the documents.
     - low
     - The first is stated in the Interface Specification (section 8.3). The second does not arise in the header pass, which reads one value (row A10), and the compare at exactly 32,768 past the highest SEQ_CNT is a known issue. For the third, a throttled held burst enters only an empty write path and delays the cut-through bursts behind it by at most its two beats and one row fetch again at each of the two changes of slot, once per busy period of the path (Coalinga-FC2 Microarchitecture, section 3.5).
     - place_held_tail (unit) and top_order_latency_held_own for the third
   * - A12
     - The out-of-order return of payload rows (Coalinga-FC2 Microarchitecture, sections 3.1 and 3.5) was worked through these cases: a cut-through frame stopped by a quiesce, a discarded frame, a burst with a write error, ring frames, held and dropped frames, frames with no payload that share a handle, a last burst cut at the known-row bound, and two frames ended by one record. Each row returned exactly once. Nothing in the RTL stops the ingress from taking a slot again before the release walk has read its row, which would return a row in use and lose another. By count this cannot happen (Coalinga-FC2 Microarchitecture, section 3.1). The row map is read in the cycle of the fetch, through a 1,024:1 multiplexer on the payload read address.
     - low
     - The row checker fails a slot taken again before its row was returned and a row returned twice for one slot (Coalinga-FC2 Verification, section 3). The bound rests on the 14-frame waiting limit and is not enforced in the RTL. Before placement the map read stays within the 2.6 ns aim (``make synth``).
     - rx_default, rx_small, rx_asap7 (early-return phase) and every top-level test, with the row checker bound
   * - A13
     - The record of accepted bytes (Interface Specification, section 10.2) was worked through every rejection of a cut-through frame (too long, past the buffer, bad CRC, offset, ring full), overlapping and adjacent spans, offsets near the top of the 32-bit range, a timeout, a parked sequence and an ESB row taken by a new exchange. One case let a rejected frame write a byte accepted before it: with two sequences of an exchange open, a frame of one placed below that sequence's first frame (without relative offset, or at its Parameter after a SEQ_CNT gap) stayed out of the record, and a rejected cut-through frame of the other wrote over it. The record adds 98 bits to the ESB row and 64 to the SSB row, and its update adds load to the accept decision of the end pass, which is the worst path of the tracker.
     - high
     - A middle frame of a place marked as lying above the island whose offset lies below the island clears the mark and writes the ESB, so the other sequence's frames are held while it stays open. The test compares held registers only. The write is a fourth context access of that frame, over the target of three, and is listed as a known issue. The wider ESB row is built from fakeram7_2048x39 macros. Before placement the tracker meets the period with 234 endpoints past the 2.6 ns aim (``make synth``), which is listed as a known issue.
     - top_fence_below_first, top_fence_reject_over_accepted, top_cut_reject_overwrite and its ``top_mid_`` and ``top_min_`` forms, top_order_overlap, tracker_directed
   * - A14
     - The lead of the transmit frame builder was checked for a frame that never leaves: reserved rows are written even when their read returns an error, a dropped frame waits for its own rows, and a reset context leaves both counts consistent, so the lead is reached or the reads drain. The lead is armed again after any cycle with no frame record queued, so a one-frame response that follows a stream of other exchanges waits for the whole lead (Coalinga-FC2 Microarchitecture, section 3.12.5).
     - low
     - No change. No transmit latency is specified, and the wait is listed as a known issue.
     - tx_rate_mixed, top_tx_rate_sizes, top_tx_rate_mixed
   * - A15
     - The ESB write of a middle frame that clears its mark in the record of accepted bytes, with the other sequence of the exchange running a chain of SEQ_CNT gaps (0, 20000, 40000, 45000) held only in its SSB, and with continuously increasing SEQ_CNT.
     - medium
     - The write keeps the highest SEQ_CNT as read and the frame's SSB anchor as a middle frame leaves it, so an abort reports 45000. Exchanges with continuously increasing SEQ_CNT open one sequence at a time and never read the mark, so their frames make no such write. A cheaper rule, a write only while the other place is open and otherwise the clear of the other place's mark by the next opening frame, was not built.
     - tracker_directed (highest SEQ_CNT over a mark clear, frame below the island with continuously increasing SEQ_CNT), top_fence_below_first
   * - A16
     - The timeout of a sequence marked by a transmit end, whose frames counted before that end lie ahead of the value the end set, and of a sequence marked because it opened behind the value, through chains of gaps longer than half the counter range.
     - medium
     - A marked sequence that times out moves the next SEQ_CNT to its own expected SEQ_CNT only when that is ahead of the ESB's value (Interface Specification, sections 8.2 and 9.3), and the reference model does the same. A sequence opened behind the value cannot meet the condition. The end of such a sequence by a flagged frame of another SEQ_ID hands on the ESB's value without that compare. No case where that differs from the specification was found, and it was not worked through in full.
     - top_rand_seqcnt_next and its seeds and ``top_min_`` forms, tracker_seqcnt
