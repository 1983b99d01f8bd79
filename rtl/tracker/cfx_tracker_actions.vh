// ============================================================================
// cfx_tracker_actions.vh : completion entries and sequence release tasks
// ============================================================================
// Included inside the decision modules. The tasks work on the including
// module's working state: esb, lost_ssb, slot0, slot1, policy, entry_base,
// entry, decrements, the record outputs and the SSB releases.

  function automatic [`CFX_PLOP_W-1:0] event_record;
    input [`CFX_CPL_W-1:0] completion;
    begin
      event_record                  = {`CFX_PLOP_W{1'b0}};
      event_record[`CFX_PLOP_KIND]  = `CFX_PL_EVENT;
      event_record[`CFX_PLOP_EVENT] = completion;
    end
  endfunction

  // ---- Completion entry of the operation's exchange ---------------------------------
  task automatic set_base;
    input [`CFX_ESB_ROW_W-1:0] row;
    input [`CFX_ESB_W-1:0] index;
    begin
      entry_base                      = {`CFX_CPL_W{1'b0}};
      entry_base[`CFX_CPL_RX_ID]      = {4'd0, index};
      entry_base[`CFX_CPL_OX_ID]      = row[`CFX_ESB_OX_ID];
      entry_base[`CFX_CPL_S_ID]       = row[`CFX_ESB_S_ID];
      entry_base[`CFX_CPL_LOGIN_SLOT] = {7'd0, row[`CFX_ESB_SLOT]};
    end
  endtask

  task automatic put;
    input integer slot;
    input [`CFX_CPL_W-1:0] value;
    begin
      rec_valid[slot]                         = 1'b1;
      rec_data[slot*`CFX_PLOP_W+:`CFX_PLOP_W] = event_record(value);
    end
  endtask

  // sequence result entry from an SSB row
  function automatic [`CFX_CPL_W-1:0] result_entry;
    input [`CFX_CPL_W-1:0] start;
    input [7:0] kind;
    input [`CFX_SSB_ROW_W-1:0] row;
    input [15:0] last;
    input last_seq;
    input seq_init;
    begin
      result_entry                           = start;
      result_entry[`CFX_CPL_TYPE]            = kind;
      result_entry[`CFX_CPL_SEQ_ID]          = row[`CFX_SSB_SEQ_ID];
      result_entry[`CFX_CPL_SEQ_CNT_FIRST]   = row[`CFX_SSB_FIRST];
      result_entry[`CFX_CPL_SEQ_CNT_LAST]    = last;
      result_entry[`CFX_CPL_BYTES]           = row[`CFX_SSB_BYTES];
      result_entry[`CFX_CPL_SLOT]            = {4'd0, row[`CFX_SSB_UNS_SLOT]};
      result_entry[`CFX_CPL_FLAG_LOSS]       = row[`CFX_SSB_LOSS];
      result_entry[`CFX_CPL_FLAG_RING]       = row[`CFX_SSB_RING];
      result_entry[`CFX_CPL_FLAG_LAST_SEQ]   = last_seq;
      result_entry[`CFX_CPL_FLAG_SEQ_INIT]   = seq_init;
      result_entry[`CFX_CPL_FLAG_EXCH_ENDED] = last_seq;
    end
  endfunction

  function automatic [`CFX_CPL_W-1:0] loss_entry;
    input [`CFX_CPL_W-1:0] start;
    input [7:0] loss_reason;
    input [7:0] id;
    input [15:0] first;
    input [15:0] last;
    begin
      loss_entry                         = start;
      loss_entry[`CFX_CPL_TYPE]          = `CFX_CPL_LOSS;
      loss_entry[`CFX_CPL_REASON]        = loss_reason;
      loss_entry[`CFX_CPL_SEQ_ID]        = id;
      loss_entry[`CFX_CPL_SEQ_CNT_FIRST] = first;
      loss_entry[`CFX_CPL_SEQ_CNT_LAST]  = last;
    end
  endfunction

  function automatic [`CFX_CPL_W-1:0] discard_entry;
    input [`CFX_CPL_W-1:0] start;
    input [7:0] id;
    begin
      discard_entry                  = start;
      discard_entry[`CFX_CPL_TYPE]   = `CFX_CPL_SEQ_DISCARDED;
      discard_entry[`CFX_CPL_SEQ_ID] = id;
    end
  endfunction

  // Ended record of a sequence slot
  function automatic [`CFX_SQ_W-1:0] ended_slot;
    input [7:0] id;
    input [15:0] next;
    input [1:0] cause;
    begin
      ended_slot                = {`CFX_SQ_W{1'b0}};
      ended_slot[`CFX_SQ_ENDED] = 1'b1;
      ended_slot[`CFX_SQ_ID]    = id;
      ended_slot[`CFX_SQ_NEXT]  = next;
      ended_slot[`CFX_SQ_CAUSE] = cause;
    end
  endfunction

  // Releases the open sequence of one slot of esb, reporting it when asked.
  // An unread one keeps its SSB index in the record, and its release is
  // marked kept, so it is disarmed but stays out of the free list. With
  // free_unread, the SSB of an unread record is released instead.
  task automatic close_one;
    input which;
    input integer record_slot;
    input report;
    input unread;
    input free_unread;
    reg [`CFX_SQ_W-1:0] slot_record;
    reg [`CFX_SQ_W-1:0] ended_record;
    reg [           1:0] unread_bits;
    begin
      slot_record = which ? esb[`CFX_ESB_SLOT1] : esb[`CFX_ESB_SLOT0];
      unread_bits = esb[`CFX_ESB_UNREAD];
      if (slot_record[`CFX_SQ_OPEN]) begin
        if (push_count == 2'd0) push_index0 = slot_record[`CFX_SQ_SSB];
        else push_index1 = slot_record[`CFX_SQ_SSB];
        if (unread && push_count == 2'd0) push_keep[0] = 1'b1;
        else if (unread) push_keep[1] = 1'b1;
        push_count = push_count + 2'd1;
        decrements = decrements + 2'd1;
        if (report) put(record_slot, discard_entry(entry_base, slot_record[`CFX_SQ_ID]));
        ended_record = ended_slot(slot_record[`CFX_SQ_ID], 16'd0, `CFX_END_DISCARD);
        if (unread) begin
          ended_record[`CFX_SQ_SSB] = slot_record[`CFX_SQ_SSB];
          unread_bits[which] = 1'b1;
        end
        if (which) esb[`CFX_ESB_SLOT1] = ended_record;
        else esb[`CFX_ESB_SLOT0] = ended_record;
        esb[`CFX_ESB_UNREAD] = unread_bits;
      end else if (free_unread && unread_bits[which]) begin
        if (push_count == 2'd0) push_index0 = slot_record[`CFX_SQ_SSB];
        else push_index1 = slot_record[`CFX_SQ_SSB];
        push_count = push_count + 2'd1;
      end
    end
  endtask

  // Releases every open sequence and the held delivery of esb, counting the
  // login decrements; reports each one when asked, the older open
  // sequence first and the held one last. A skipped slot is released
  // without a report. Under Discard Exchange every other slot is marked
  // unread, because the operation did not read its SSB. Without the mark,
  // which is at an abort, close or termination, the SSBs of unread records
  // return to the free list, and the caller clears the bits.
  task automatic close_sequences;
    input report;
    input skip_slot_valid;
    input skip_slot;
    input mark;
    reg first;
    begin
      slot0 = esb[`CFX_ESB_SLOT0];
      slot1 = esb[`CFX_ESB_SLOT1];
      first = (slot0[`CFX_SQ_OPEN] && slot1[`CFX_SQ_OPEN]) ? esb[`CFX_ESB_OLDER] :
                                                                slot1[`CFX_SQ_OPEN];
      close_one(first, `CFX_REC_DISC_FIRST, report && !(skip_slot_valid && skip_slot == first),
                mark && !(skip_slot_valid && skip_slot == first), !mark);
      close_one(!first, `CFX_REC_DISC_SECOND, report && !(skip_slot_valid && skip_slot == !first),
                mark && !(skip_slot_valid && skip_slot == !first), !mark);
      if (esb[`CFX_ESB_HELD_VALID]) begin
        decrements = decrements + 2'd1;
        if (report) put(`CFX_REC_DISC_HELD, discard_entry(entry_base, esb[`CFX_ESB_HELD_SEQ_ID]));
        esb[`CFX_ESB_HELD_VALID] = 1'b0;
      end
    end
  endtask

  // ---- Exchange discard ------------------------------------------------------------
  // Discard Exchange: every open and held sequence is discarded and reported,
  // but for a skipped slot whose report was already made.
  task automatic discard_all;
    input skip_slot_valid;
    input skip_slot;
    begin
      esb[`CFX_ESB_STATE] = `CFX_XS_DISCARDING;
      close_sequences(1'b1, skip_slot_valid, skip_slot, 1'b1);
    end
  endtask

  // ---- End of an open sequence with a loss ----------------------------------------------
  // A close or a timeout that finds the open sequence of one slot, whose SSB
  // is the operand, reports its loss and applies the policy. The slot keeps
  // the ended record with the sequence's next SEQ_CNT and the given cause.
  // Under Discard Sequence a close of a discarding sequence reports no loss,
  // but its timeout does, because that entry also covers the SEQ_CNTs up to
  // the next flagged frame, which are not reported again.
  task automatic close_with_loss;
    input which;
    input [1:0] cause;
    reg [`CFX_SQ_W-1:0] slot_record;
    begin
      slot_record = which ? esb[`CFX_ESB_SLOT1] : esb[`CFX_ESB_SLOT0];
      lost_ssb    = ssb_row;
      if (!(policy == `CFX_POLICY_DISCARD_SEQ && lost_ssb[`CFX_SSB_DISCARDING]) ||
          cause == `CFX_END_TIMEOUT)
        put(`CFX_REC_LOSS, loss_entry(
            entry_base,
            `CFX_LOSS_TIMEOUT,
            slot_record[`CFX_SQ_ID],
            lost_ssb[`CFX_SSB_EXPECTED],
            lost_ssb[`CFX_SSB_EXPECTED]
            ));
      lost_ssb[`CFX_SSB_LOSS] = 1'b1;
      if (policy == `CFX_POLICY_PROCESS) begin
        put(`CFX_REC_RESULT, result_entry(
            entry_base,
            `CFX_CPL_SEQ_DELIVERED,
            lost_ssb,
            lost_ssb[`CFX_SSB_EXPECTED] - 16'd1,
            1'b0,
            1'b0
            ));
        esb[`CFX_ESB_DELIV_VALID]  = 1'b1;
        esb[`CFX_ESB_DELIV_SEQ_ID] = slot_record[`CFX_SQ_ID];
        esb[`CFX_ESB_DELIV_NEXT]   = lost_ssb[`CFX_SSB_EXPECTED];
      end else begin
        put(`CFX_REC_RESULT, discard_entry(entry_base, slot_record[`CFX_SQ_ID]));
      end
      close_one(which, `CFX_REC_RESULT, 1'b0, 1'b0, 1'b0);
      if (which)
        esb[`CFX_ESB_SLOT1] = ended_slot(
          slot_record[`CFX_SQ_ID], lost_ssb[`CFX_SSB_EXPECTED], cause
        );
      else
        esb[`CFX_ESB_SLOT0] = ended_slot(
          slot_record[`CFX_SQ_ID], lost_ssb[`CFX_SSB_EXPECTED], cause
        );
      if (policy == `CFX_POLICY_DISCARD_EXCH) discard_all(1'b0, 1'b0);
      esb_we = 1'b1;
    end
  endtask

  // The open slot of esb whose SSB is the operand, if any
  function automatic [1:0] operand_slot;
    input [`CFX_ESB_ROW_W-1:0] row;
    input present;
    input [`CFX_SSB_W-1:0] index;
    reg [`CFX_SQ_W-1:0] first_slot;
    reg [`CFX_SQ_W-1:0] second_slot;
    begin
      first_slot  = row[`CFX_ESB_SLOT0];
      second_slot = row[`CFX_ESB_SLOT1];
      if (present && first_slot[`CFX_SQ_OPEN] && first_slot[`CFX_SQ_SSB] == index)
        operand_slot = 2'b10;
      else if (present && second_slot[`CFX_SQ_OPEN] && second_slot[`CFX_SQ_SSB] == index)
        operand_slot = 2'b11;
      else operand_slot = 2'b00;
    end
  endfunction

  // An operand row counts toward the highest SEQ_CNT only while it belongs
  // to the exchange.
  function automatic row_counts;
    input present;
    input [`CFX_SSB_ROW_W-1:0] row;
    input [`CFX_CPL_W-1:0] start;
    reg [15:0] rx_id;
    begin
      rx_id = start[`CFX_CPL_RX_ID];
      row_counts = present && row[`CFX_SSB_VALID] && row[`CFX_SSB_ESB] == rx_id[`CFX_ESB_W-1:0];
    end
  endfunction

  // ---- Abort --------------------------------------------------------------------------
  task automatic abort_exchange;
    input [7:0] kind;
    begin
      entry = entry_base;
      entry[`CFX_CPL_TYPE] = kind;
      entry[`CFX_CPL_FLAG_SEQ_ID_VALID] = esb[`CFX_ESB_DELIV_VALID];
      entry[`CFX_CPL_SEQ_ID] = esb[`CFX_ESB_DELIV_SEQ_ID];
      entry[`CFX_CPL_SEQ_CNT_FIRST] = esb[`CFX_ESB_DELIV_NEXT];
      if (row_counts(has_ssb, ssb_row, entry_base))
        entry[`CFX_CPL_SEQ_CNT_LAST] = highest_with(esb[`CFX_ESB_HIGH_SEQ_CNT], ssb_row);
      else entry[`CFX_CPL_SEQ_CNT_LAST] = esb[`CFX_ESB_HIGH_SEQ_CNT];
      // An active transmit sequence is stopped first, and the transmit end
      // writes the entry, taking its last SEQ_CNT from HIGH_SEQ_CNT.
      if (esb[`CFX_ESB_TX_ACTIVE]) begin
        esb[`CFX_ESB_TX_WAIT] = 1'b1;
        esb[`CFX_ESB_HIGH_SEQ_CNT] = entry[`CFX_CPL_SEQ_CNT_LAST];
      end else begin
        put(`CFX_REC_EXCHANGE, entry);
      end
      delete_valid = (esb[`CFX_ESB_STATE] != `CFX_XS_ENDED) && (kind == `CFX_CPL_ABORTED);
      close_sequences(1'b0, 1'b0, 1'b0, 1'b0);
      esb[`CFX_ESB_UNREAD] = 2'b00;
      esb[`CFX_ESB_STATE] = (kind == `CFX_CPL_ABORTED) ? `CFX_XS_ABORTING : `CFX_XS_TERMINATED;
      esb_we = 1'b1;
    end
  endtask
