==============================================
Coalinga-FC2 Protocol and Pipeline Models
==============================================

1 Design of the Models
======================

Two Murphi models check the receive rules of the engine before the sequence
tracker is written. The sequence rules model (``model/sequence_rules.m``)
follows the messages of one exchange between an initiator, a faulty fabric,
the engine and the host. The context pipeline model
(``model/context_pipeline.m``) follows the context pipeline cycle by cycle,
with its tables, its write buffers and its held register. Both are run with
rumur, and each switch named in a model's header selects either an
assumption or a proposed rule, so that every counterexample below can be
brought back by setting one switch to false.

1.1 Sequence Rules Model
------------------------

The initiator sends three sequences on one exchange, in order, with a fresh
SEQ_ID each. The first sequence has one to three frames and the others one
or two, so that the first sequence can have a middle frame, which writes
only its SSB. The first sequence carries the
first-sequence flag and the third the last-sequence flag. SEQ_CNT is counted
modulo 16, and in continuously increasing mode the exchange starts at 13, so
the count wraps inside every run. The policy (Process, Discard Sequence,
Discard Exchange), the SEQ_CNT mode and the negotiated open sequences per
exchange (1 or 2) are chosen at the start of each run.

The fabric holds two frames in order. It can lose, corrupt (CRC bad),
duplicate or delay a frame, at most twice in a run. A delayed frame waits in
one extra slot and arrives later, after any number of other frames. The
initiator can send one frame over the negotiated size, which counts as one
of the two faults.

The engine side holds the ESB of the exchange with two sequence slots. A
slot is open (an SSB pointer with SEQ_ID, expected SEQ_CNT, loss and
discarding state) or keeps the record of the sequence that ended in it
(SEQ_ID and next SEQ_CNT). The ESB also holds the exchange's next SEQ_CNT,
one held Discard Exchange delivery, one refused SEQ_ID, and the exchange
state (open, ended, discarding, aborting, terminated, closed). With the
switch ``RULE_CI_START_ENDS`` set, which is the default, a frame that starts a
sequence in continuously increasing mode ends the open one, with or without
the start flag, and in normal mode a flagged frame of an open SEQ_ID is a
copy.

The ESB keeps the value that the ``ABORTED`` entry reports as the highest
SEQ_CNT, and every open sequence keeps its anchor. Frames that write the ESB
move the value by the anchor rule of the sequence tracker (Coalinga-FC2
Microarchitecture, section 3.4), and a middle frame moves only its anchor. A
sequence that Discard Exchange closes without reading its SSB leaves an
unread record with its next SEQ_CNT and anchor, and an abort folds the ESB
value, the open sequences and the unread records together. The ESB also
holds the sequence initiative, which the end frame of the first sequence
carries. After a timeout in continuously increasing mode the gap up to the
next start of a sequence is covered by the timeout's ``LOSS`` entry and is
not reported again.

The host sees ``LOSS`` and ``LIMIT`` entries and one result per sequence
(``SEQ_DELIVERED``, with or without the ``LOSS`` flag, or
``SEQ_DISCARDED``). Under Process the model writes the first ``LOSS`` entry
of a sequence and leaves out the entries of its later losses. In continuously
increasing mode an unflagged frame refused at a limit writes
``FIRST_MISSING`` and then ``LIMIT``, or under Discard Exchange only
``FIRST_MISSING``. A discarding sequence writes one further ``LOSS`` entry
when it times out or a start ends it. The switches ``FIX_HOLD_NEW_SEQUENCE``
and ``FIX_INITIATIVE_ACCEPTED`` select the rules of cases S14 and S15, and
the assumption ``UNREAD_ROWS_KEPT`` keeps other exchanges from taking an SSB
that Discard Exchange closed unread, as the design does (case S16).

The model's actions are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Action
     - Effect
   * - Initiator sends a frame
     - Starts the next sequence or continues the current one, optionally
       over the negotiated size
   * - Initiator sends ABTS
     - Once per run; later initiator frames stop
   * - Fabric
     - Delivers, loses, corrupts, duplicates or delays the oldest frame, or
       delivers the delayed frame
   * - E_D_TOV expires
     - For an open sequence whose frames have all been sent and none of
       which is still in order in the fabric
   * - Shared resources run out or return
     - Stands for the per-login sequence counter or the free SSB list being
       used up by other exchanges
   * - Host aborts, login removed, host closes
     - Host abort and login removal end the exchange at once; close frees
       it after the host has seen it end. An abort, like an ABTS, forms
       the highest SEQ_CNT of its ``ABORTED`` entry
   * - Another exchange takes an unread SSB
     - Only with ``UNREAD_ROWS_KEPT`` clear; the abort then skips that row

1.2 Context Pipeline Model
--------------------------

The pipeline has the stages L (tag set read), E (ESB read), S (SSB read), D
(decide) and W (write), one operation per cycle, in issue order. Two
exchange keys hash to one tag set of one way, and a one-entry CAM takes the
overflow. There are two ESB indices and two SSBs with their free lists. The
ESB and SSB RAMs are single-port with a one-entry write buffer each, which
drains when no read uses the port. When W must write into an occupied
buffer the pipeline stops for a cycle and the buffer drains.

Each received frame issues a header pass and, at its last payload beat, an
end pass. The end pass can follow the header pass in the next cycle (a frame
of one payload beat) or any number of cycles later, and the next frame's
header pass comes only after it. A frame either opens an exchange (first
frame, looked up by key), continues a sequence, ends a sequence or ends the
exchange (looked up by RX_ID). The end pass brings the CRC result.

Other sources enter in any free cycle: a timer check of an open SSB, host
post buffer, close and abort, reclaim of an exchange after a login removal,
and the login removal itself (a change of the liveness flops, not a pipeline
operation). The login generation changes at most once in a frame's window,
because the design's generation does not come round again that fast. A
timer check is two pipeline operations, as in the RTL. The first reads the
SSB at S and, at D, records its owner. The second is issued later from that
record, reads the owner's ESB and the SSB, and decides. One check at a time
is between its passes. The model stops issuing after seven operations plus
the end pass of the frame in its window.

A further frame kind starts a sequence while the exchange's sequence is open.
It ends that sequence and parks the new one in the ESB row under the same SSB
index, without an SSB write (switch ``FIX_PARKED_OPEN``). The frame kind is
sent only with the switch ``RULE_CI_START_ENDS`` set, which is the default.
With it clear the model checks a pipeline that never parks. The parked state
is a flag, the data token and the activity bit in the ESB row. The next frame
of a parked sequence reads no SSB and writes the SSB row and the ESB row. Timer checks, closes and reclaims of a
parked sequence take its state from the ESB.

An ABTS is a frame with a header pass and an end pass. It names the
exchange at its RX_ID when that exchange is open or ended under the live
login, and otherwise names none. The held register keeps the ABTS's own
login generation, and holds its row only when it names the exchange, so
that no other row is forwarded (switch ``FIX_ABTS_OWN_LOGIN``).
The end pass marks the exchange aborting, or writes an ABTS that names no
exchange to the unsolicited ring. The end pass of a frame dropped for its
exchange takes the first reason of the drop precedence from the held row and
the held login (``NO_LOGIN``, ``RX_ID``, ``ABORTING``, ``DISCARD``). The model
records what happened in the window (login removed, exchange closed, aborted
or terminated) as the reference for that reason.

Each header pass counts the ESB and SSB reads it makes, and its end pass adds
its writes (and the login read of an opening frame). A header pass of an
exchange waits at issue while the end pass of the frame before it, which
moves a sequence pointer, or the second pass of a timer check of the same
exchange is at L, E or S.

Reads search, newest first, the held register, the write leaving W, the
write buffer and the RAM. A reference copy of every table is updated when an
operation passes D, in issue order, and is the specification that the
pipeline is checked against.

2 What the Models Check
=======================

The properties of each model are listed below. Every assertion is checked in
every reachable state or transition, and a deadlock is a state with no
enabled rule that is not a finished run.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Model
     - Property
   * - Sequence rules
     - A sequence is delivered complete only when every one of its SEQ_CNTs
       was written
   * - Sequence rules
     - Under Discard Exchange a sequence is delivered only when every earlier
       sequence was delivered complete
   * - Sequence rules
     - A loss of a sequence is reported at most once, never for a sequence
       delivered complete, and at the end of a run every sequence the engine
       saw is delivered, reported or covered by an exchange discard, abort or
       termination
   * - Sequence rules
     - In continuously increasing mode every sequence lost whole before a
       sequence the engine saw is reported, or covered by the ``LOSS`` entry
       of a timeout before it
   * - Sequence rules
     - No sequence is delivered twice or opened twice, no frame is written
       twice, into another sequence or after its sequence ended
   * - Sequence rules
     - Open sequences plus the held delivery never exceed the negotiated
       limit, and at most one delivery is held
   * - Sequence rules
     - In continuously increasing mode an exchange has one open sequence at
       most and no held delivery (with ``RULE_CI_START_ENDS`` set)
   * - Sequence rules
     - The highest SEQ_CNT of ``ABORTED``, formed from the ESB value, the
       open sequences at their anchors and the unread records, equals the
       highest SEQ_CNT counted as received
   * - Sequence rules
     - Every opened sequence gets exactly one result unless its exchange is
       aborted or terminated, and no ``LOSS`` or ``LIMIT`` entry follows the
       result
   * - Sequence rules
     - A second ``LOSS`` entry of a sequence is written only for a
       discarding sequence under Discard Sequence, a ``LIMIT`` entry at most
       once, and a gap covered by a timeout is never reported
   * - Sequence rules
     - The sequence initiative passes exactly when the end frame that
       carries it is accepted
   * - Sequence rules
     - The exchange can always reach the closed state (liveness)
   * - Context pipeline
     - Data and order: at D every ESB, SSB and tag set operand equals the
       reference row, and an SSB operand is the row the current ESB points
       to
   * - Context pipeline
     - The end pass writes back a held copy that carries every update made
       in the frame's window
   * - Context pipeline
     - Ownership: no ESB index is in two tag entries, no tag points at a free
       index, a free ESB index or SSB is not in use, every SSB pointer names
       an open SSB owned by its exchange, and no SSB belongs to two exchanges
   * - Context pipeline
     - A queued host command acts only on the exchange it was written for
   * - Context pipeline
     - A frame dropped at its end pass for its exchange is counted for the
       first reason of the drop precedence, and an ABTS that names no
       exchange reaches the unsolicited ring only when its login is live at
       its end pass
   * - Context pipeline
     - No frame commits after its exchange's abort was reported, and no
       exchange is opened by a frame of a removed login
   * - Context pipeline
     - With the pipeline empty the RAMs equal the reference
   * - Context pipeline
     - Every received frame makes at most three context accesses, counted as
       ESB and SSB reads of its header pass, ESB and SSB writes of its end pass
       and the login read of an opening frame
   * - Context pipeline
     - Progress: no stage waits more than four cycles, and no state is stuck

3 What the Models Leave Out
===========================

The parts of the design that neither model covers are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Left out
     - Reason or cover
   * - Relative offset, placement, fill bytes and cut-through
     - Payload is not modelled. The offset rules need their own directed
       tests.
   * - More than three sequences, more than three frames in the first
       sequence or two in the others, more than two faults per run
     - Size cut to keep each run under five minutes. A second sequence of
       three frames took the run past seven minutes at two threads.
   * - Later ``LOSS`` entries of a sequence under Process, and the SEQ_CNT
       ranges of every entry
     - The model counts entries per sequence. The split of section 8.3 of
       the Interface Specification and the ranges are covered by the
       reference model and the directed top-level tests.
   * - Frame classification and the D_ID filter
     - Not part of the sequence rules
   * - Transmit sequences and sequence initiative
     - The exchange's SEQ_CNT is started at 13 to stand for a range already
       used by the transmit side
   * - The marks of the exchange's next SEQ_CNT
     - The sequence rules model keeps the next SEQ_CNT as one ESB value
       that every counted frame moves. The design keeps it in the open
       sequence's SSB and marks a sequence that opened behind the ESB's value
       or met a transmit end (Coalinga-FC2 Microarchitecture, section 3.4).
       The marks are covered by ``tracker_seqcnt`` and the ``top_seqcnt_``
       tests
   * - Timer wheel slots and ticks
     - A timeout is an event allowed once the sequence's frames are all
       delivered or lost (sequence rules model). In the pipeline model a
       check times out a sequence that had no frame since the check before,
       and the wheel slot of the latest arm, which makes a late check act
       or do nothing, is left to the unit tests
   * - Two open sequences per exchange in the pipeline model
     - The model's ESB points to one SSB. With the ABTS frame it already
       needs most of its five minutes at two threads, and a second pointer
       was not added. The case where a timeout makes the
       older open sequence the youngest one, behind which the RTL holds
       header passes and host commands of the exchange, is covered by a unit
       test of the sequence tracker
   * - The rule that a frame between its passes counts as activity
     - A specification rule, not a safety property: with it removed the
       pipeline model still finds no error, because the end pass merges into
       the copy that the timeout updated. The unit tests cover it
   * - The per-login counter and free SSBs across exchanges (sequence rules
       model)
     - One flag that other exchanges raise and drop
   * - A full tag set and CAM, login index, login RAM, scatter RAM
     - The pipeline model keeps both keys resident (one way plus one CAM
       entry). A refused exchange is only checked for the free lists.
   * - Completion ring, abort quiesce of payload and write tracker
     - The abort report waits only for the frame in its window
   * - Pipeline runs longer than seven operations
     - Cut for run time. The hazards found need at most seven.
   * - Write buffers deeper than one entry
     - One entry is the worst case for stalls and drains
   * - Two sequences of one exchange in the pipeline model
     - The pipeline model keeps one sequence per exchange. Two open sequences
       occur only in normal mode, which never parks.
   * - SSB writes that clear a freed row (pipeline model)
     - The model clears a freed SSB row by a write, where the design only
       returns the index to the free list. These writes are not counted as
       accesses.
   * - SEQ_CNT state of a parked sequence
     - Only the first sequence of the sequence rules model has three frames,
       and a parked sequence is never the first, so a frame that opens a
       sequence while another is open is its sequence's last and nothing is
       parked after it. That model keeps no parked record either. The split ranges and ``FIRST_BACK`` are
       never reached there, and the pipeline model has no SEQ_CNT. The worked
       cases of the parked opening (Coalinga-FC2 Microarchitecture, section
       3.11.5) are covered by the reference model's self-test and the directed
       top-level tests named ``top_park_*``.
   * - The SSB reads of an ABTS or an abort in the pipeline model
     - The pipeline model's ABTS reads no SSB. The highest SEQ_CNT of
       ``ABORTED`` is checked in the sequence rules model, with the abort's
       passes taken as one step.
   * - Wheel slots, the per-login counter and the free SSB list of a parked
       sequence
     - The pipeline model has no wheel and no per-login counter, and it
       always frees the SSB of a reclaimed sequence. The limit check of a
       parked opening and the release of a parked sequence at a close, an
       abort and a termination are covered by the directed top-level tests
       named ``top_park_*``.

4 Decisions
===========

The points below were not settled by the plan. Each was decided in the
model, and each has to go into the specification.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - No.
     - Decision
   * - D1
     - Loss, duplicate and wrap are decided in modular arithmetic with half
       the SEQ_CNT space as the window: a SEQ_CNT 1 to 32,767 ahead of the
       expected value is a loss, and 32,768 to 65,535 ahead is behind (a
       duplicate). The window must exceed the largest reorder distance, which
       is why the model counts modulo 16 rather than 8.
   * - D2
     - A flagged frame whose SEQ_ID is open is a copy of that sequence's
       first frame when its SEQ_CNT is behind the expected value, which in
       normal mode it always is, and it is dropped. Otherwise the open
       sequence has lost its tail, gets the loss and ends under its policy,
       and the frame starts a new sequence. This narrows the rule that a
       flagged frame always starts a sequence, and it relies on the SEQ_ID
       rule of case S9.
   * - D3
     - In continuously increasing mode a flagged frame ahead of the
       exchange's next SEQ_CNT charges the gap to the youngest open
       sequence, which ends with a loss. With no open sequence the gap is a
       whole sequence lost, reported once as a gap, and under Discard
       Exchange it discards the exchange.
   * - D4
     - A frame behind the exchange's next SEQ_CNT, in continuously increasing
       mode, that matches no open sequence is stale and is dropped.
   * - D5
     - A loss report names a SEQ_CNT range, so one report covers the tail of
       one sequence and any whole sequences after it.
   * - D6
     - Under Discard Sequence a sequence with a loss stays open, discarding,
       until its end-of-sequence frame or its timeout, so that its later
       frames are known and dropped. It counts against the limits until
       then.
   * - D7
     - Under Process a timed-out sequence is delivered with the loss flagged.
   * - D8
     - After Discard Exchange no further loss of the exchange is reported.
       The discard report covers every later sequence.
   * - D9
     - An exchange ends, and its tag is deleted, when its last sequence
       completes, even while that sequence is held. An older sequence that is
       still open then ends by its timeout, because its later frames are
       dropped.
   * - D10
     - The host sees an exchange end when its last sequence is delivered, or
       by a discard, abort or termination report. A close that finds an open
       sequence reports its loss and applies the policy.
   * - D11
     - An exchange with no open sequence has no timer. If its last sequence
       is lost whole, only a host abort ends it.
   * - D12
     - Every frame of the first sequence carries the policy bits, so an
       exchange opened by a later frame of that sequence takes its policy
       from that frame.
   * - D13
     - A timer check is two passes. The first reads the SSB and its owner,
       and the second reads ESB and SSB in pipeline order and decides, so a
       frame that arrives between them is seen.
   * - D14
     - Login liveness is checked again at the end pass. A frame whose login
       was removed in its window changes nothing, and an exchange it was
       opening is abandoned.
   * - D15
     - In continuously increasing mode a frame that starts a sequence while
       another is open ends the open one with the loss before it, with or
       without the start flag and also when no SEQ_CNT is missing. An
       unflagged frame splits the missing range, the last SEQ_CNT going to its
       own sequence (``FIRST_MISSING``) and the rest to the open sequence.
       Under Discard Exchange an unflagged frame reports the whole range as
       its own ``FIRST_MISSING`` loss (Interface Specification, section 8.3).
   * - D16
     - In normal mode a flagged frame whose SEQ_ID is open is a copy of that
       sequence's first frame.
   * - D17
     - The sequence opened by a frame that ends another is parked in the ESB
       under the ended sequence's SSB index, whose row still names the
       exchange for the timer, and its next frame writes the SSB row.
   * - D18
     - A header pass waits behind an end pass of its exchange that moves a
       sequence pointer, taking the plan of the frame before from D while its
       header pass is still there, and behind the second pass of a timer
       check of its exchange.
   * - D19
     - Every operation that reads an open SSB and ends its sequence (a
       timeout, a close, a frame that starts the next sequence) folds that
       sequence's highest SEQ_CNT into the ESB value by the anchor rule. A
       frame that discards the exchange is counted in the ESB value, and so
       is a frame refused at a limit.
   * - D20
     - In normal mode an unflagged frame refused at a limit is reported by its
       ``LIMIT`` entry alone, also under Discard Exchange. The Interface
       Specification gives this in section 12.2, while section 9.2 says that
       no ``LIMIT`` is written when a sequence opened with its first frames
       missing is refused under Discard Exchange. The two sections disagree
       for normal mode and need one rule.

Decision D19 is the model's reading of the anchor rule, which the
microarchitecture states for frames only.
Decisions D15 to D17 describe the parked opening of the sequence tracker
(Coalinga-FC2 Microarchitecture, section 3.11). Decisions D15 and D16 replace
decision D2 in normal mode and decision D3 where a sequence is open, and they
are given in the Interface Specification, sections 8.1 to 8.3.
``RULE_CI_START_ENDS`` is set by default in both models, and so are the
switches of decision D18.

5 Counterexamples and Rules
===========================

5.1 Sequence Rules
------------------

The counterexamples of the sequence rules model are listed below with the
rule each produced. Cases S1 to S7, S14 and S15 changed the engine's rules,
and case S16 is a limit of the design. Cases S8 to
S11 show limits that no engine rule removes, and they became assumptions of
the model and requirements on the initiator or the fabric. Case S13 led to a
rule of the parked opening, which keeps every frame within three context
accesses. The directed test
named after S12 covers SEQ_CNT wrap (decision D1).

.. list-table::
   :header-rows: 1
   :widths: 6 44 50

   * - No.
     - Counterexample
     - Rule
   * - S1
     - The first frame of an exchange is over the negotiated size, so the
       open is abandoned and the loss reported. A copy of that frame, or the
       next frame of the first sequence, finds no exchange again and reports
       the same loss a second time.
     - A first frame rejected at its end pass for size (or for a full
       unsolicited ring) still opens the exchange, with the loss recorded in
       the sequence. An open is abandoned only for a refusal (no index, tag
       set and CAM full, no login, unsupported policy) or a bad CRC.
   * - S2
     - A first frame is refused at a limit and reported. The older open
       sequence then times out and overwrites the ended record. The refused
       sequence's next frame opens it with its first frames lost and reports
       it a second time.
     - The ESB keeps one refused SEQ_ID. A later frame of it opens the
       sequence with the loss already counted and no second report. A
       flagged frame of that SEQ_ID clears the record.
   * - S3
     - In continuously increasing mode a refused first frame is duplicated.
       The copy arrives when resources are back, opens the sequence and
       delivers it, after its loss was reported.
     - A refused frame advances the exchange's next SEQ_CNT like a received
       one.
   * - S4
     - Under Discard Exchange a refused sequence is reported but the
       exchange goes on and delivers the next sequence.
     - A refusal is a loss and applies the policy.
   * - S5
     - Two sequences are open. The younger completes, then the older times
       out and replaces the single ended record. A duplicate of the younger
       one's last frame then opens a phantom sequence and reports a loss for
       a sequence delivered complete.
     - Each of the two sequence slots of the ESB keeps its ended sequence's
       SEQ_ID and next SEQ_CNT until a new sequence takes the slot, and the
       older record is replaced first.
   * - S6
     - In continuously increasing mode a whole sequence is lost and the next
       sequence's first frame too. Its second frame is refused for lack of
       an SSB and the whole lost sequence is never reported.
     - The gap check against the exchange's next SEQ_CNT is made before the
       limit check, and a refused frame still reports the gap.
   * - S7
     - Under Discard Exchange the last sequence completes and is held behind
       an older one. The host closes the ended exchange and the held
       sequence disappears without a report.
     - Decision D10: the end is visible to the host only with the delivery
       of the last sequence, and a close reports open sequences.
   * - S8
     - Under Discard Exchange in normal SEQ_CNT mode a whole sequence is
       lost, and the next one is delivered. Nothing in normal mode shows the
       loss.
     - The specification states that in normal mode the Discard Exchange
       guarantee covers only sequences of which at least one frame arrived.
       Continuously increasing mode detects whole lost sequences. Refusing
       Discard Exchange without continuously increasing SEQ_CNT is the
       alternative, at the cost of interoperability.
   * - S9
     - The initiator reuses SEQ_ID 0 while the earlier sequence with it is
       still open here, because its last frame was lost. The new sequence's
       first frame is taken for a copy of the old one's first frame, and its
       second frame continues the old sequence and is written into it.
     - The initiator must not reuse a SEQ_ID within an exchange while a
       sequence with it can still be open at the recipient (E_D_TOV), nor at
       all while its frames can still arrive out of order (R_A_TOV). The
       testbench never reuses a SEQ_ID within an exchange.
   * - S10
     - In normal mode a duplicated or delayed frame arrives after a newer
       sequence has taken the slot that recorded its own sequence. It opens a
       phantom sequence, or is written into a newer one.
     - Normal SEQ_CNT mode assumes in-order delivery without duplicates. The
       engine detects reordered and duplicated frames only in continuously
       increasing mode.
   * - S11
     - A duplicate of a first-sequence frame arrives after its exchange was
       closed. It opens a new exchange, which cannot be told from a new
       exchange reusing the OX_ID.
     - The engine relies on the fabric's R_A_TOV. Such a frame is reported
       as a new exchange and firmware resolves it.
   * - S13
     - In continuously increasing mode under Process the last frame of
       sequence 0 and the first frame of sequence 1 are lost. The second
       frame of sequence 1 opens it without the flag while sequence 0 stays
       open, so two sequences are open and the frame would need the open
       sequence's SSB read, its own SSB write and the ESB write.
     - Decision D15. The frame ends sequence 0, and the exchange keeps one
       open sequence (switch ``RULE_CI_START_ENDS``).
   * - S14
     - Under Discard Exchange sequence 0 completes, sequence 1 opens and
       loses its second frame, and sequence 2 of one frame arrives. Its
       sequence opens and ends in one frame, so it never writes OLDER, which
       still names the slot of sequence 0. It is delivered at once, ahead of
       the open sequence 1.
     - A sequence that opens and ends in one frame is the younger one and is
       held (switch ``FIX_HOLD_NEW_SEQUENCE``).
   * - S15
     - Under Process the only frame of sequence 0 is over the negotiated
       size. It is rejected, ends its sequence and passes the sequence
       initiative.
     - Only an accepted end frame passes the initiative (switch
       ``FIX_INITIATIVE_ACCEPTED``).
   * - S16
     - Under Discard Exchange in normal mode with one open sequence allowed,
       sequence 0 accepts SEQ_CNTs 0 and 1, the second a middle frame that
       writes only its SSB. Its third frame is lost, and the first frame of
       sequence 1 is refused at the limit and discards the exchange, which
       closes sequence 0 unread. Another exchange takes that SSB, and the
       host's abort reports 0 as the highest SEQ_CNT instead of 1.
     - An SSB that Discard Exchange closes unread is kept out of the free
       list until the abort, close or termination of its exchange
       (Interface Specification, section 8.1), which is what
       ``UNREAD_ROWS_KEPT`` assumes.

5.2 Context Pipeline
--------------------

The counterexamples of the context pipeline model are listed below with the
rule each produced. The model passes with every rule in place, and it also
passes with the planned stall at L, which the first rule makes unnecessary.

.. list-table::
   :header-rows: 1
   :widths: 6 44 50

   * - No.
     - Counterexample
     - Rule
   * - P1
     - A first frame of key A with one payload beat is followed at once by
       another first-sequence frame of key A (RX_ID FFFF). The second header
       pass reads the tag set at L while the first header pass is at D, so
       no provisional insert exists yet and the stall does not apply. It
       misses and would open a second exchange for key A. Without the stall
       the same happens with the end pass between L and D.
     - Every operand read at L, E or S is refreshed from the write leaving W
       in each later stage up to D. The L stall on an unresolved insert is
       then not needed, and dropping it avoids three cycles of stall per
       opening frame.
   * - P2
     - A sequence ends. The next frame starts a new sequence, and the frame
       after it, one cycle behind its end pass, reads the ESB before the new
       SSB pointer is written. At D the refreshed ESB points to an
       SSB that the operation never read.
     - An operation that changes an SSB pointer always writes the row it
       points to in the same write, and a refresh that changes the pointer
       takes the SSB row from that write.
   * - P3
     - Key B opens an exchange in the set where key A lives. In B's window a
       login removal reclaims A and deletes A's tag. B's end pass writes back
       the tag row read at its header pass and brings A's tag back, pointing
       at a terminated exchange.
     - Confirms the held tag row of the plan: other operations read and
       update it, and the end pass merges its insert into it.
   * - P4
     - A first frame has a bad CRC. In the cycle its end pass abandons the
       insert, the retransmitted first frame reads the held tag row with the
       provisional entry, takes it for a live exchange and is dropped as a
       duplicate.
     - The held tag row holds only committed entries. The provisional insert
       is kept beside it and is merged only by the end pass that commits it.
   * - P5
     - A first frame opens an exchange, and the login is removed in its
       window. The end pass commits the exchange under the new login
       generation.
     - The end pass checks login liveness again (decision D14).
   * - P6
     - A frame starts a sequence while the exchange's sequence is open. It
       reads the ESB and the open SSB, writes the ESB and writes the new
       SSB, four accesses.
     - Decision D17 (switch ``FIX_PARKED_OPEN``).
   * - P7
     - A frame of one payload beat ends a sequence, its end pass following
       its header pass at once, and the next frame opens a sequence. Its
       header pass issues before the header pass before it has reached D, so
       the held register has no plan and the wait does not apply. It reads the
       SSB of the ended sequence and then opens a new one, four accesses.
     - The wait takes the plan of the frame before from D (decision D18,
       switch ``FIX_WAIT_PLAN_AT_D``).
   * - P8
     - A timer check at D times a sequence out while the header pass of the
       next frame of its exchange is at S. That frame has read the SSB, finds
       no sequence at D and opens one, four accesses.
     - The header pass waits behind the check (decision D18, switch
       ``FIX_WAIT_BEHIND_TIMER``).
   * - P9
     - An ABTS names an index that holds no exchange, and the login is
       removed in its window. The held row carries no login, so the end pass
       finds nothing stale and writes the ABTS to the unsolicited ring.
     - The held register keeps the ABTS's own login, and the end pass drops
       it (``NO_LOGIN``, switch ``FIX_ABTS_OWN_LOGIN``).

5.3 Review Findings
-------------------

The counterexamples P7 and P8 also apply without parking, to any frame that
opens a sequence.

The review findings exercised by the models are listed below.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Finding
     - Result
   * - R1
     - Timer checks, post buffer, ABTS and close in a frame's window update
       the held copy and are never lost (pipeline model). A timer check on
       the held sequence counts the frame as activity.
   * - R2
     - A late frame of a timed-out sequence is dropped by the ended record
       (sequence rules model), with cases S5, S9 and S10 as the limits.
   * - R4
     - The held delivery is bounded by the open-sequence limit, and at most
       one is held (sequence rules model).
   * - R6
     - Case P1 shows that forwarding from pending writes alone is not
       enough, and P3 and P4 refine the held tag row.
   * - C8
     - A timer check counts a frame in its window as activity of the
       sequence whose SSB or parked record its header pass read, and a frame
       dropped at its header pass as activity of none (pipeline model). A
       frame that starts a sequence therefore keeps the open sequence from
       timing out and ends it at its end pass.

Three further cases from a second review of the plan were checked. A queued
host command never acts on a reused ESB index, because a terminated exchange
keeps its index until the host's close (pipeline model, no counterexample).
A rejection at the end pass for a full unsolicited ring takes the same path
as the oversize rejection of case S1. Two frames lost at a sequence boundary
are found with the start-of-sequence flag in continuously increasing mode,
and in normal mode only under the SEQ_ID rule of case S9.

6 Running the Models
====================

``make model`` runs both models outside CI. Each model is translated with
rumur, compiled with ``gcc -O2 -mcx16`` and run with ``MODEL_THREADS``
threads (4 by default), and the verifier exits with a non-zero status on any
error. rumur puts no bound on its set of seen states, so the verifier runs
under a virtual memory limit of ``MODEL_MEMORY_KB`` (3,900,000 KiB), and a
run that reaches it fails. The options per model are in
``model/Makefile.inc``. Running one model by hand:

.. code-block:: sh

   rumur --deadlock-detection stuck --threads 4 -o build/murphi/sequence_rules.c model/sequence_rules.m
   gcc -O2 -mcx16 -o build/murphi/sequence_rules build/murphi/sequence_rules.c -lpthread
   (ulimit -v 3900000 && build/murphi/sequence_rules)

The results are given below. The default rows are the switches as set in the
models, with ``RULE_CI_START_ENDS`` set, and were run by ``make model`` with
four threads on a machine shared with other jobs (a load of about nine on
eight cores). The whole target took 5 min 28 s, compilation included. The
rows with ``RULE_CI_START_ENDS`` clear were run by hand on the same machine
with ``--threads 2`` while other models ran, so their times are not
comparable with the default rows.

.. list-table::
   :header-rows: 1
   :widths: 20 20 12 16 16 16

   * - Model
     - Switches
     - Result
     - States
     - Rules fired
     - Time
   * - Sequence rules
     - default
     - No error
     - 17,817,870
     - 57,070,704
     - 146 s
   * - Sequence rules
     - ``RULE_CI_START_ENDS`` clear
     - No error
     - 18,004,242
     - 57,628,728
     - 348 s
   * - Context pipeline
     - default
     - No error
     - 8,426,635
     - 22,610,081
     - 103 s
   * - Context pipeline
     - ``RULE_CI_START_ENDS`` clear
     - No error
     - 7,053,165
     - 18,908,996
     - 440 s

The sequence rules verifier peaks at about 1.1 GB and the context pipeline
verifier at about 0.9 GB. The switch runs below were made by hand with one
thread each, three at a time, so each trace is a shortest one. Every
switch set to false gives the failure listed.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Model
     - Switch set false
     - Failure, states, time
   * - Sequence rules
     - ``SEQ_ID_NO_REUSE``
     - frame written into another sequence (S9), 2,662,891 states, 77 s
   * - Sequence rules
     - ``NORMAL_IN_ORDER``
     - sequence opened twice (S10), 2,211 states, under 1 s
   * - Sequence rules
     - ``RA_TOV_BOUND``
     - late first-sequence frame opens a new exchange (S11), 20,787 states, under 1 s
   * - Sequence rules
     - ``FIX_OVERSIZE_OPEN``
     - loss reported twice (S1), 2,404 states, under 1 s
   * - Sequence rules
     - ``FIX_REFUSED_RECORD``
     - ``LIMIT`` written twice (S2), 189,815 states, 3 s
   * - Sequence rules
     - ``FIX_DE_NORMAL_MODE``
     - Discard Exchange delivered after a loss (S8), 149,838 states, 4 s
   * - Sequence rules
     - ``FIX_HOLD_NEW_SEQUENCE``
     - Discard Exchange delivered after a loss (S14), 806,055 states, 19 s
   * - Sequence rules
     - ``FIX_INITIATIVE_ACCEPTED``
     - initiative passed without an accepted end frame (S15), 248 states, under 1 s
   * - Sequence rules
     - ``UNREAD_ROWS_KEPT``
     - ``ABORTED`` highest SEQ_CNT is not the highest counted (S16), 2,728,669 states, 74 s
   * - Context pipeline
     - ``FIX_STAGE_REFRESH``
     - stale tag set operand at decide (P1), 4,408 states, under 1 s
   * - Context pipeline
     - ``FIX_POINTER_WITH_ROW``
     - SSB read from a stale pointer (P2), 8,044,896 states, 703 s
   * - Context pipeline
     - ``FIX_HELD_TAG``
     - held tag row lost an update (P3), 1,884,364 states, 86 s
   * - Context pipeline
     - ``FIX_PROVISIONAL_APART``
     - stale tag set operand at decide (P4), 42,230 states, 2 s
   * - Context pipeline
     - ``FIX_END_LOGIN_CHECK``
     - frame of a removed login opened an exchange (P5), 65,724 states, 5 s
   * - Context pipeline
     - ``FIX_PARKED_OPEN``
     - more than three context accesses (P6), 681,301 states, 62 s
   * - Context pipeline
     - ``FIX_WAIT_PLAN_AT_D``
     - more than three context accesses (P7), 3,409,846 states, 247 s
   * - Context pipeline
     - ``FIX_WAIT_BEHIND_TIMER``
     - more than three context accesses (P8), 8,513,864 states, 385 s
   * - Context pipeline
     - ``FIX_ABTS_OWN_LOGIN``
     - ABTS of a stale login written to the unsolicited ring (P9), 80,142 states, 2 s

Case P6 is reached only with ``RULE_CI_START_ENDS`` set. The counterexamples
of cases P2 and P8 are found only after about eight million states, about
the size of the whole state space of the default model.
