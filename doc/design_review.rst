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
     - top_r1_stale_writeback (fails while the timer wheel is not built); context pipeline model (make model)
   * - R2
     - A sequence times out and frees its SSB, then its delayed last frame opens a phantom sequence that is delivered twice or written after a discard.
     - high
     - The ESB records the last ended sequence; its frames that are not a legal start are dropped and never written. The start of a sequence is marked by the start flag (SOFi3).
     - top_r2_late_frame (fails while the timer wheel is not built); sequence rules model (make model)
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
     - not built; the transmit sequencer is listed in the known issues
   * - R8
     - With the header riding on the first payload beat, a 128-byte frame arrives in four cycles but needs five or six W beats.
     - high
     - The header is its own transfer, so a 128-byte frame takes five cycles; ring writes have their own tracker; payload buffers use 512-bit rows.
     - top_r8_axi_headroom, top_rate (passes)
   * - R9
     - The initiator reuses an OX_ID after the response with the last-sequence flag but before the host's close; the new command hits the old ESB and is written over delivered data.
     - high
     - The exchange ends and its tag is deleted when a last-sequence sequence completes; the index is freed by the host's close.
     - top_r9_oxid_reuse (passes)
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
     - top_r12_reclaim_idle checks the idle target after a removal (passes); the reclaim pass itself is not built and is listed in the known issues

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
     - top_c3_boundary_loss (fails while the timer wheel is not built)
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
     - reclaim_default, reclaim_small (updates racing the walk, passes); the tracker side is not yet covered at the top level
