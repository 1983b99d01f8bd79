// ============================================================================
// cfx_tracker_end.v : end pass decision of a received frame
// ============================================================================
`include "cfx_defs.vh"
`include "cfx_tracker_defs.vh"

// Rows, plans and headers are read field by field.
/* verilator lint_off UNUSEDSIGNAL */
module cfx_tracker_end (
    // operation
    input  wire [                `CFX_LEN_W-1:0] op_length,
    input  wire                                  op_crc_good,
    input  wire                                  op_oversize,
    input  wire [             `CFX_HANDLE_W-1:0] op_handle,
    // operands
    input  wire                                  has_ssb,
    input  wire [            `CFX_SSB_ROW_W-1:0] ssb_row,
    input  wire                                  live_ok,
    input  wire                                  uns_ok,
    input  wire [           `CFX_UNS_SLOT_W-1:0] uns_slot,
    input  wire [                          15:0] timer_now,
    // held frame
    input  wire [               `CFX_PLAN_W-1:0] held_plan,
    input  wire [                `CFX_HDR_W-1:0] held_hdr,
    input  wire [              `CFX_FLAGS_W-1:0] held_flags,
    input  wire [            `CFX_ESB_ROW_W-1:0] held_esb,
    input  wire [            `CFX_SSB_ROW_W-1:0] held_ssb,
    input  wire                                  record_write,
    // result
    output reg                                   uns_probe,
    output reg                                   esb_we,
    output reg  [                `CFX_ESB_W-1:0] esb_write_index,
    output reg  [            `CFX_ESB_ROW_W-1:0] esb_write_row,
    output reg                                   ssb_we,
    output reg  [                `CFX_SSB_W-1:0] ssb_write_index,
    output reg  [            `CFX_SSB_ROW_W-1:0] ssb_write_row,
    output reg  [            `CFX_REC_COUNT-1:0] rec_valid,
    output reg  [`CFX_REC_COUNT*`CFX_PLOP_W-1:0] rec_data,
    output reg                                   commit_valid,
    output reg                                   commit_keep,
    output reg                                   delete_valid,
    output reg                                   inc_valid,
    output reg  [                           1:0] dec_count,
    output reg  [               `CFX_SLOT_W-1:0] login_slot,
    output reg  [                           1:0] push_count,
    output reg  [                `CFX_SSB_W-1:0] push_index0,
    output reg  [                `CFX_SSB_W-1:0] push_index1,
    output reg  [                           1:0] push_keep,
    output reg                                   drop_valid,
    output reg  [               `CFX_DROP_W-1:0] drop_reason,
    output reg                                   accept_valid,
    output reg                                   terminate_valid,
    output reg                                   arm_valid,
    output reg  [         `CFX_WHEEL_SLOT_W-1:0] arm_slot,
    output reg                                   disarm_valid
);

  // ---- Helpers -------------------------------------------------------------------
  `include "cfx_tracker_functions.vh"

  // ---- Working state ---------------------------------------------------------------
  reg [`CFX_ESB_ROW_W-1:0] esb;
  reg [`CFX_SSB_ROW_W-1:0] ssb;
  reg [`CFX_SSB_ROW_W-1:0] lost_ssb;
  reg [     `CFX_SQ_W-1:0] slot0;
  reg [     `CFX_SQ_W-1:0] slot1;
  reg [  `CFX_FLAGS_W-1:0] flags;
  reg [    `CFX_CPL_W-1:0] entry_base;
  reg [    `CFX_CPL_W-1:0] entry;
  reg [              15:0] seq_cnt;
  reg [               7:0] seq_id;
  reg [              31:0] parameter_value;
  reg                      loss;
  reg                      ring;
  reg [               3:0] reason;
  reg [               1:0] policy;
  reg [              11:0] data_length;
  reg [              31:0] frame_end;
  reg                      reject_size;
  reg                      reject_buffer;
  reg                      write;
  reg                      frame_loss;
  reg [               7:0] frame_loss_reason;
  reg                      killed;
  reg [               3:0] killed_reason;
  reg                      discard_exchange;
  reg                      seq_ends;
  reg                      seq_discarded;
  reg                      other_open;
  reg                      keep;
  reg                      abort_now;
  reg [               1:0] decrements;
  reg                      abts_named;
  reg                      missing_first;
  reg                      chained;
  reg [     `CFX_SQ_W-1:0] opened;
  reg [   `CFX_PLOP_W-1:0] verdict;
  reg [              15:0] charge_first;
  reg [              15:0] charge_last;
  reg [     `CFX_SQ_W-1:0] own_record;
  reg [     `CFX_SQ_W-1:0] charged_record;
  reg                      own_holds;
  reg                      charged_holds;
  reg [              15:0] prior_next;
  reg                      behind_next;
  reg [               1:0] reached;

  // ---- Entries and releases on the working state ---------------------------------
  `include "cfx_tracker_actions.vh"

  // ---- Parked sequence ---------------------------------------------------------------
  // The record keeps what the SSB row would hold; the first SEQ_CNT is one
  // or two below the expected one.
  task automatic park;
    input [`CFX_SSB_ROW_W-1:0] row;
    reg [31:0] written;
    begin
      written                           = row[`CFX_SSB_BYTES];
      esb[`CFX_ESB_PARK_EXPECTED]       = row[`CFX_SSB_EXPECTED];
      esb[`CFX_ESB_PARK_OFFSET]         = row[`CFX_SSB_OFFSET];
      esb[`CFX_ESB_PARK_BYTES]          = written[`CFX_PARK_BYTES_W-1:0];
      esb[`CFX_ESB_PARK_UNS_SLOT]       = row[`CFX_SSB_UNS_SLOT];
      esb[`CFX_ESB_PARK_RING]           = row[`CFX_SSB_RING];
      esb[`CFX_ESB_PARK_LOSS]           = row[`CFX_SSB_LOSS];
      esb[`CFX_ESB_PARK_DISCARDING]     = row[`CFX_SSB_DISCARDING];
      esb[`CFX_ESB_PARK_OFFSET_UNKNOWN] = row[`CFX_SSB_OFFSET_UNKNOWN];
      esb[`CFX_ESB_PARK_FIRST_BACK]     = row[`CFX_SSB_FIRST] != seq_cnt;
      esb[`CFX_ESB_PARK_TIME]           = row[`CFX_SSB_TIME];
      esb[`CFX_ESB_PARK_LEADS]          = row[`CFX_SSB_LEADS];
    end
  endtask

  // A frame of a parked sequence that writes the SSB row moves the sequence
  // into it.
  task automatic unpark;
    reg [`CFX_SQ_W-1:0] slot_record;
    begin
      if (held_plan[`CFX_PLAN_PARKED]) begin
        slot_record = held_plan[`CFX_PLAN_SLOT] ? esb[`CFX_ESB_SLOT1] : esb[`CFX_ESB_SLOT0];
        slot_record[`CFX_SQ_PARKED] = 1'b0;
        if (held_plan[`CFX_PLAN_SLOT]) esb[`CFX_ESB_SLOT1] = slot_record;
        else esb[`CFX_ESB_SLOT0] = slot_record;
        esb_we = 1'b1;
      end
    end
  endtask

  // ---- Decision ------------------------------------------------------------------------
  always @(*) begin
    uns_probe         = 1'b0;
    esb_we            = 1'b0;
    ssb_we            = 1'b0;
    rec_valid         = {`CFX_REC_COUNT{1'b0}};
    rec_data          = {(`CFX_REC_COUNT * `CFX_PLOP_W) {1'b0}};
    commit_valid      = 1'b0;
    commit_keep       = 1'b0;
    delete_valid      = 1'b0;
    inc_valid         = 1'b0;
    push_count        = 2'd0;
    push_keep         = 2'd0;
    drop_valid        = 1'b0;
    drop_reason       = `CFX_DROP_NONE;
    accept_valid      = 1'b0;
    terminate_valid   = 1'b0;
    arm_valid         = 1'b0;
    arm_slot          = {`CFX_WHEEL_SLOT_W{1'b0}};
    disarm_valid      = 1'b0;
    opened            = {`CFX_SQ_W{1'b0}};
    charge_first      = held_plan[`CFX_PLAN_LOSS_FIRST];
    charge_last       = held_plan[`CFX_PLAN_LOSS_LAST];
    entry             = {`CFX_CPL_W{1'b0}};
    loss              = 1'b0;
    reason            = `CFX_DROP_NONE;
    frame_end         = 32'd0;
    reject_size       = 1'b0;
    reject_buffer     = 1'b0;
    write             = 1'b0;
    frame_loss        = 1'b0;
    frame_loss_reason = 8'd0;
    killed            = 1'b0;
    killed_reason     = `CFX_DROP_NONE;
    discard_exchange  = 1'b0;
    seq_ends          = 1'b0;
    seq_discarded     = 1'b0;
    other_open        = 1'b0;
    keep              = 1'b0;
    abort_now         = 1'b0;
    decrements        = 2'd0;
    abts_named        = 1'b0;
    missing_first     = 1'b0;
    chained           = 1'b0;
    slot0             = held_esb[`CFX_ESB_SLOT0];
    slot1             = held_esb[`CFX_ESB_SLOT1];

    esb               = held_esb;
    ssb               = held_ssb;
    lost_ssb          = held_ssb;
    flags             = held_flags;
    seq_cnt           = held_hdr[`CFX_HDR_SEQ_CNT];
    seq_id            = held_hdr[`CFX_HDR_SEQ_ID];
    parameter_value   = held_hdr[`CFX_HDR_PARAMETER];
    policy            = esb[`CFX_ESB_POLICY];
    ring              = held_plan[`CFX_PLAN_RING];
    esb_write_index   = held_plan[`CFX_PLAN_ESB];
    ssb_write_index   = held_plan[`CFX_PLAN_SSB];
    login_slot        = esb[`CFX_ESB_SLOT];
    push_index0       = held_plan[`CFX_PLAN_SSB];
    push_index1       = held_plan[`CFX_PLAN_SSB];
    set_base(esb, held_plan[`CFX_PLAN_ESB]);
    data_length = op_length - {10'd0, flags[`CFX_FLAG_FILL]};

    // ---- exchange's next SEQ_CNT before the frame
    // An open sequence holds the value as its expected SEQ_CNT, unless its
    // slot is marked and none of its frames has reached the ESB's value since
    // the mark. Every counted frame is compared with the value that holds, so
    // a chain of gaps longer than half the counter range is followed frame by
    // frame. The compares read held registers only, so they stay off the
    // decision path.
    own_record = held_plan[`CFX_PLAN_SLOT] ? held_esb[`CFX_ESB_SLOT1] : held_esb[`CFX_ESB_SLOT0];
    charged_record = held_plan[`CFX_PLAN_CHARGE_SLOT] ? held_esb[`CFX_ESB_SLOT1] :
                                                       held_esb[`CFX_ESB_SLOT0];
    own_holds = !held_plan[`CFX_PLAN_NEW_SEQ] && holds_next(own_record, held_ssb);
    charged_holds = held_plan[`CFX_PLAN_NEW_SEQ] && held_plan[`CFX_PLAN_CHARGE] &&
        holds_next(charged_record, held_ssb);
    prior_next = charged_holds ? held_ssb[`CFX_SSB_EXPECTED] : held_esb[`CFX_ESB_NEXT_SEQ_CNT];
    behind_next = held_esb[`CFX_ESB_SEQCNT_CI] && !held_plan[`CFX_PLAN_OPENS] && !own_holds &&
                  (charged_holds ? behind(seq_cnt, held_ssb[`CFX_SSB_EXPECTED]) :
        behind(seq_cnt, held_esb[`CFX_ESB_NEXT_SEQ_CNT]));
    // a frame not behind the value sets the bit of its slot's latest mark
    reached = held_ssb[`CFX_SSB_REACHED];
    if (!behind_next) reached[own_record[`CFX_SQ_TX_SET]] = 1'b1;

    // An ABTS names an exchange when its lookup found one that is still
    // there at the end pass; otherwise it only goes to the ring.
    abts_named = held_plan[`CFX_PLAN_KIND] == `CFX_PK_ABTS && !held_plan[`CFX_PLAN_OPENS] && esb[`CFX_ESB_VALID] &&
               (held_plan[`CFX_PLAN_DROP_REASON] == `CFX_DROP_NONE ||
                held_plan[`CFX_PLAN_DROP_REASON] == `CFX_DROP_ABORTING);

    // window checks
    // The login comes first, so a frame whose exchange a reclaim visit
    // terminated in its window counts NO_LOGIN. A close keeps the slot and
    // generation in the row, so the check holds after it too.
    if (held_plan[`CFX_PLAN_OPENS]) begin
      killed        = !live_ok;
      killed_reason = `CFX_DROP_NO_LOGIN;
    end else if (!live_ok) begin
      killed        = 1'b1;
      killed_reason = `CFX_DROP_NO_LOGIN;
    end else if (!esb[`CFX_ESB_VALID]) begin
      killed        = 1'b1;
      killed_reason = `CFX_DROP_RX_ID;
    end else if (esb[`CFX_ESB_STATE] == `CFX_XS_ABORTING ||
               esb[`CFX_ESB_STATE] == `CFX_XS_TERMINATED) begin
      killed        = 1'b1;
      killed_reason = `CFX_DROP_ABORTING;
    end else if (esb[`CFX_ESB_STATE] != `CFX_XS_OPEN) begin
      killed        = 1'b1;
      killed_reason = `CFX_DROP_DISCARD;
    end

    case (held_plan[`CFX_PLAN_KIND])
      `CFX_PK_FIRMWARE, `CFX_PK_ABTS: begin
        if (!op_crc_good) begin
          reason = `CFX_DROP_CRC;
        end else if (held_plan[`CFX_PLAN_KIND] == `CFX_PK_ABTS &&
                   (held_plan[`CFX_PLAN_DROP_REASON] == `CFX_DROP_NO_LOGIN ||
                    (killed && killed_reason == `CFX_DROP_NO_LOGIN))) begin
          // An ABTS of a login that is not current is dropped. One that names
          // no exchange carries its own login in the held row.
          reason = `CFX_DROP_NO_LOGIN;
        end else begin
          uns_probe = 1'b1;
          write = uns_ok;
          reason = uns_ok ? `CFX_DROP_NONE : `CFX_DROP_RING_FULL;
          // an exchange that is discarding or ended is still aborted
          abort_now = held_plan[`CFX_PLAN_ABORT] && uns_ok &&
                      (!killed || killed_reason == `CFX_DROP_DISCARD);
        end
      end
      `CFX_PK_DROP: begin
        reason = op_crc_good ? held_plan[`CFX_PLAN_DROP_REASON] : `CFX_DROP_CRC;
        // the state of the exchange at the end pass comes first
        if (op_crc_good && killed &&
            (reason == `CFX_DROP_ABORTING || reason == `CFX_DROP_DISCARD ||
             reason == `CFX_DROP_STALE || reason == `CFX_DROP_DUPLICATE))
          reason = killed_reason;
        if (op_crc_good && held_plan[`CFX_PLAN_REFUSE]) begin
          entry = {`CFX_CPL_W{1'b0}};
          entry[`CFX_CPL_TYPE] = `CFX_CPL_REFUSED;
          entry[`CFX_CPL_REASON] = held_plan[`CFX_PLAN_REFUSE_REASON];
          entry[`CFX_CPL_HEADER] = held_hdr;
          put(`CFX_REC_LIMIT, entry);
        end
      end

      default: begin
        if (!op_crc_good || killed) begin
          reason = !op_crc_good ? `CFX_DROP_CRC : killed_reason;
          if (held_plan[`CFX_PLAN_RESERVED]) push_count = 2'd1;
        end else if (held_plan[`CFX_PLAN_REFUSE]) begin
          // an opening frame refused at a limit
          reason = `CFX_DROP_REFUSED;
          entry = {`CFX_CPL_W{1'b0}};
          entry[`CFX_CPL_TYPE] = `CFX_CPL_REFUSED;
          entry[`CFX_CPL_REASON] = held_plan[`CFX_PLAN_REFUSE_REASON];
          entry[`CFX_CPL_HEADER] = held_hdr;
          put(`CFX_REC_LIMIT, entry);
        end else begin
          keep = held_plan[`CFX_PLAN_OPENS];
          if (keep) begin
            esb[`CFX_ESB_VALID] = 1'b1;
            entry = entry_base;
            entry[`CFX_CPL_TYPE] = `CFX_CPL_NEW_EXCHANGE;
            entry[`CFX_CPL_SEQ_ID] = seq_id;
            put(`CFX_REC_NEW_EXCHANGE, entry);
            esb_we = 1'b1;
          end

          // ---- gap charged to another sequence
          // Reported also when the sequence is discarding, then the sequence
          // ends under its policy. An unflagged start keeps its own first
          // missing SEQ_CNT in LOSS_FIRST, and the charged range ends below it.
          if (held_plan[`CFX_PLAN_CHARGE]) begin
            if (held_plan[`CFX_PLAN_LOSS]) begin
              charge_first = lost_ssb[`CFX_SSB_EXPECTED];
              charge_last  = held_plan[`CFX_PLAN_LOSS_FIRST] - 16'd1;
            end
            put(`CFX_REC_CHARGE_LOSS, loss_entry(
                entry_base, `CFX_LOSS_GAP, lost_ssb[`CFX_SSB_SEQ_ID], charge_first, charge_last));
            lost_ssb[`CFX_SSB_LOSS] = 1'b1;
            esb[`CFX_ESB_HIGH_SEQ_CNT] = highest_with(esb[`CFX_ESB_HIGH_SEQ_CNT], lost_ssb);
            if (policy == `CFX_POLICY_PROCESS) begin
              put(`CFX_REC_CHARGE_RESULT, result_entry(
                  entry_base,
                  `CFX_CPL_SEQ_DELIVERED,
                  lost_ssb,
                  lost_ssb[`CFX_SSB_EXPECTED] - 16'd1,
                  1'b0,
                  1'b0
                  ));
              esb[`CFX_ESB_DELIV_VALID]  = 1'b1;
              esb[`CFX_ESB_DELIV_SEQ_ID] = lost_ssb[`CFX_SSB_SEQ_ID];
              esb[`CFX_ESB_DELIV_NEXT]   = lost_ssb[`CFX_SSB_EXPECTED];
            end else begin
              put(`CFX_REC_CHARGE_RESULT, discard_entry(entry_base, lost_ssb[`CFX_SSB_SEQ_ID]));
            end
            if (policy != `CFX_POLICY_DISCARD_EXCH) begin
              slot0 = esb[`CFX_ESB_SLOT0];
              slot1 = esb[`CFX_ESB_SLOT1];
              push_index0 = held_plan[`CFX_PLAN_CHARGE_SLOT] ? slot1[`CFX_SQ_SSB] : slot0[`CFX_SQ_SSB];
              // a parked successor keeps the SSB and the login's count
              if (held_plan[`CFX_PLAN_PARK]) begin
                disarm_valid = 1'b1;
              end else begin
                push_count = 2'd1;
                decrements = 2'd1;
              end
              if (held_plan[`CFX_PLAN_CHARGE_SLOT])
                esb[`CFX_ESB_SLOT1] = ended_slot(
                  lost_ssb[`CFX_SSB_SEQ_ID], lost_ssb[`CFX_SSB_EXPECTED], `CFX_END_DISCARD
                );
              else
                esb[`CFX_ESB_SLOT0] = ended_slot(
                  lost_ssb[`CFX_SSB_SEQ_ID], lost_ssb[`CFX_SSB_EXPECTED], `CFX_END_DISCARD
                );
              esb[`CFX_ESB_RECENT] = held_plan[`CFX_PLAN_CHARGE_SLOT];
              esb_we = 1'b1;
            end else begin
              discard_exchange = 1'b1;
            end
          end
          if (held_plan[`CFX_PLAN_CHARGE_NONE]) begin
            put(`CFX_REC_CHARGE_LOSS, loss_entry(
                entry_base,
                `CFX_LOSS_GAP,
                seq_id,
                held_plan[`CFX_PLAN_LOSS_FIRST],
                held_plan[`CFX_PLAN_LOSS_LAST]
                ));
            if (policy == `CFX_POLICY_DISCARD_EXCH) discard_exchange = 1'b1;
          end

          if (discard_exchange) begin
            // The frame is counted. A gap is charged only in continuously
            // increasing mode, where the frame is never behind the exchange's
            // highest SEQ_CNT, so it becomes the highest without a compare.
            esb[`CFX_ESB_HIGH_SEQ_CNT] = seq_cnt;
            // the charged sequence was reported first
            discard_all(held_plan[`CFX_PLAN_CHARGE], held_plan[`CFX_PLAN_CHARGE_SLOT]);
            if (held_plan[`CFX_PLAN_RESERVED]) begin
              if (push_count == 2'd0) push_index0 = held_plan[`CFX_PLAN_SSB];
              else push_index1 = held_plan[`CFX_PLAN_SSB];
              push_count = push_count + 2'd1;
            end
            reason = `CFX_DROP_DISCARD;
            esb_we = 1'b1;
          end else if (held_plan[`CFX_PLAN_LIMIT]) begin
            // ---- refused at a limit: reported once, a loss under the policy
            reason = `CFX_DROP_LIMIT;
            // First frames missing are reported before the limit check in
            // continuously increasing mode, an empty range included, and
            // under Discard Exchange, where the loss discards the exchange.
            missing_first = held_plan[`CFX_PLAN_LOSS] && !held_plan[`CFX_PLAN_PRE_LOSS] &&
                            !flags[`CFX_FLAG_SOF_INIT] &&
                            (esb[`CFX_ESB_SEQCNT_CI] || policy == `CFX_POLICY_DISCARD_EXCH);
            // the refused frame is counted
            if (has_ssb)
              esb[`CFX_ESB_HIGH_SEQ_CNT] = highest_with(esb[`CFX_ESB_HIGH_SEQ_CNT], held_ssb);
            esb[`CFX_ESB_HIGH_SEQ_CNT] = later(esb[`CFX_ESB_HIGH_SEQ_CNT], seq_cnt);
            if (missing_first)
              put(`CFX_REC_CHARGE_LOSS, loss_entry(
                  entry_base,
                  held_plan[`CFX_PLAN_LOSS_REASON],
                  seq_id,
                  held_plan[`CFX_PLAN_LOSS_FIRST],
                  held_plan[`CFX_PLAN_LOSS_LAST]
                  ));
            if (missing_first && policy == `CFX_POLICY_DISCARD_EXCH) begin
              // that loss discards the exchange; nothing more is reported
              reason = `CFX_DROP_DISCARD;
              discard_all(1'b0, 1'b0);
            end else begin
              if (!(esb[`CFX_ESB_REFUSED_VALID] && esb[`CFX_ESB_REFUSED_SEQ_ID] == seq_id)) begin
                entry = entry_base;
                entry[`CFX_CPL_TYPE] = `CFX_CPL_LIMIT;
                entry[`CFX_CPL_SEQ_ID] = seq_id;
                entry[`CFX_CPL_SEQ_CNT_FIRST] = seq_cnt;
                entry[`CFX_CPL_SEQ_CNT_LAST] = seq_cnt;
                put(`CFX_REC_LIMIT, entry);
              end
              esb[`CFX_ESB_REFUSED_VALID]  = 1'b1;
              esb[`CFX_ESB_REFUSED_SEQ_ID] = seq_id;
              if (!behind(seq_cnt, esb[`CFX_ESB_NEXT_SEQ_CNT]))
                esb[`CFX_ESB_NEXT_SEQ_CNT] = seq_cnt + 16'd1;
              if (policy == `CFX_POLICY_DISCARD_EXCH) discard_all(1'b0, 1'b0);
            end
            esb_we = 1'b1;
          end else if (held_plan[`CFX_PLAN_DISCARD_DROP]) begin
            // ---- frame of a discarding sequence
            reason = `CFX_DROP_DISCARD;
            if (!behind(seq_cnt, ssb[`CFX_SSB_EXPECTED])) ssb[`CFX_SSB_EXPECTED] = seq_cnt + 16'd1;
            ssb[`CFX_SSB_TIME] = timer_now;
            ssb[`CFX_SSB_REACHED] = reached;
            chained = held_ssb[`CFX_SSB_LEADS] &&
                      esb[`CFX_ESB_HIGH_SEQ_CNT] == held_ssb[`CFX_SSB_ANCHOR];
            ssb[`CFX_SSB_LEADS] = ssb[`CFX_SSB_LEADS] || ahead(seq_cnt, esb[`CFX_ESB_HIGH_SEQ_CNT]);
            if (held_plan[`CFX_PLAN_PARKED]) ssb[`CFX_SSB_ANCHOR] = seq_cnt;
            else if (ahead(seq_cnt, esb[`CFX_ESB_HIGH_SEQ_CNT]))
              ssb[`CFX_SSB_ANCHOR] = esb[`CFX_ESB_HIGH_SEQ_CNT];
            esb[`CFX_ESB_HIGH_SEQ_CNT] =
                highest_after(esb[`CFX_ESB_HIGH_SEQ_CNT], seq_cnt, chained);
            if (flags[`CFX_FLAG_END_SEQ]) begin
              // the discarding sequence ends here and is reported
              put(`CFX_REC_RESULT, discard_entry(entry_base, seq_id));
              push_count = 2'd1;
              decrements = 2'd1;
              if (held_plan[`CFX_PLAN_SLOT])
                esb[`CFX_ESB_SLOT1] = ended_slot(seq_id, seq_cnt + 16'd1, `CFX_END_DISCARD);
              else esb[`CFX_ESB_SLOT0] = ended_slot(seq_id, seq_cnt + 16'd1, `CFX_END_DISCARD);
              esb[`CFX_ESB_RECENT] = held_plan[`CFX_PLAN_SLOT];
              if (esb[`CFX_ESB_SEQCNT_CI] && !behind_next)
                esb[`CFX_ESB_NEXT_SEQ_CNT] = seq_cnt + 16'd1;
              if (flags[`CFX_FLAG_LAST_SEQ]) begin
                esb[`CFX_ESB_STATE] = `CFX_XS_ENDED;
                delete_valid = 1'b1;
              end
              esb_we = 1'b1;
            end else begin
              ssb_we = 1'b1;
              unpark;
            end
          end else begin
            // ---- the frame's own sequence
            if (held_plan[`CFX_PLAN_NEW_SEQ]) begin
              ssb = {`CFX_SSB_ROW_W{1'b0}};
              ssb[`CFX_SSB_VALID] = 1'b1;
              ssb[`CFX_SSB_SEQ_ID] = seq_id;
              ssb[`CFX_SSB_ESB] = held_plan[`CFX_PLAN_ESB];
              ssb[`CFX_SSB_RING] = ring;
              ssb[`CFX_SSB_EXPECTED] = seq_cnt;
              ssb[`CFX_SSB_OFFSET] = held_plan[`CFX_PLAN_OFFSET];
              ssb[`CFX_SSB_FIRST]    = held_plan[`CFX_PLAN_LOSS] ? held_plan[`CFX_PLAN_LOSS_FIRST] : seq_cnt;
              ssb[`CFX_SSB_LOSS] = held_plan[`CFX_PLAN_PRE_LOSS];
              if (esb[`CFX_ESB_REFUSED_VALID] && esb[`CFX_ESB_REFUSED_SEQ_ID] == seq_id)
                esb[`CFX_ESB_REFUSED_VALID] = 1'b0;
            end

            // frame checks of the end pass
            frame_end = held_plan[`CFX_PLAN_OFFSET] + {20'd0, data_length};
            reject_size = op_oversize || (op_length > esb[`CFX_ESB_RX_SIZE]);
            reject_buffer = !ring && (frame_end < held_plan[`CFX_PLAN_OFFSET] ||
                                    frame_end > esb[`CFX_ESB_BUFD_LENGTH]);
            // size first, then offset, then the ring
            if ((held_plan[`CFX_PLAN_WRITE] || held_plan[`CFX_PLAN_OFFSET_BAD]) && (reject_size || reject_buffer)) begin
              frame_loss        = 1'b1;
              frame_loss_reason = `CFX_LOSS_REJECTED;
              reason            = `CFX_DROP_OVERSIZE;
            end else if (held_plan[`CFX_PLAN_OFFSET_BAD]) begin
              frame_loss        = 1'b1;
              frame_loss_reason = `CFX_LOSS_OFFSET;
              reason            = `CFX_DROP_OFFSET;
            end else if (held_plan[`CFX_PLAN_WRITE] && ring) begin
              uns_probe = 1'b1;
              if (!uns_ok) begin
                frame_loss        = 1'b1;
                frame_loss_reason = `CFX_LOSS_RING_FULL;
                reason            = `CFX_DROP_RING_FULL;
              end
            end
            write = held_plan[`CFX_PLAN_WRITE] && !frame_loss;
            loss  = held_plan[`CFX_PLAN_LOSS] || frame_loss;

            // every loss has its own entry; a refused sequence's loss was
            // reported with its LIMIT entry
            if (held_plan[`CFX_PLAN_LOSS] && !held_plan[`CFX_PLAN_PRE_LOSS])
              put(`CFX_REC_LOSS, loss_entry(
                  entry_base,
                  held_plan[`CFX_PLAN_LOSS_REASON],
                  seq_id,
                  held_plan[`CFX_PLAN_LOSS_FIRST],
                  held_plan[`CFX_PLAN_LOSS_LAST]
                  ));
            if (frame_loss)
              put(`CFX_REC_REJECT_LOSS, loss_entry(
                  entry_base, frame_loss_reason, seq_id, seq_cnt, seq_cnt));
            ssb[`CFX_SSB_LOSS] = ssb[`CFX_SSB_LOSS] || loss;

            // advance
            ssb[`CFX_SSB_EXPECTED] = seq_cnt + 16'd1;
            // the next frame is expected after this one, wherever it was placed
            ssb[`CFX_SSB_OFFSET] = (flags[`CFX_FLAG_REL_OFF] ? parameter_value : ssb[`CFX_SSB_OFFSET]) +
      {20'd0, data_length};
            // a length saturated by RX ingress leaves the next offset unknown
            ssb[`CFX_SSB_OFFSET_UNKNOWN] = frame_loss && frame_loss_reason == `CFX_LOSS_REJECTED &&
                                       op_oversize && (&op_length);
            if (write) begin
              ssb[`CFX_SSB_BYTES]    = ssb[`CFX_SSB_BYTES] + {20'd0, data_length};
              ssb[`CFX_SSB_UNS_SLOT] = uns_slot[`CFX_UNS_SLOT_INDEX];
            end
            ssb[`CFX_SSB_TIME] = timer_now;
            if (!held_plan[`CFX_PLAN_NEW_SEQ]) ssb[`CFX_SSB_REACHED] = reached;
            // The highest SEQ_CNT follows a sequence from its first frame
            // ahead of it, so that a chain of gaps wider than half the
            // counter range is followed as each frame arrives.
            chained = keep || (!held_plan[`CFX_PLAN_NEW_SEQ] && held_ssb[`CFX_SSB_LEADS] &&
                               esb[`CFX_ESB_HIGH_SEQ_CNT] == held_ssb[`CFX_SSB_ANCHOR]);
            ssb[`CFX_SSB_LEADS] = keep || ssb[`CFX_SSB_LEADS] ||
                ahead(seq_cnt, esb[`CFX_ESB_HIGH_SEQ_CNT]);
            // The anchor is the exchange's value that the chain is ahead of:
            // this frame's own SEQ_CNT when the frame writes the ESB, else the
            // value it passed, which a middle frame leaves in the ESB.
            if (held_plan[`CFX_PLAN_NEW_SEQ] || held_plan[`CFX_PLAN_PARKED])
              ssb[`CFX_SSB_ANCHOR] = seq_cnt;
            else if (ahead(seq_cnt, esb[`CFX_ESB_HIGH_SEQ_CNT]))
              ssb[`CFX_SSB_ANCHOR] = esb[`CFX_ESB_HIGH_SEQ_CNT];
            esb[`CFX_ESB_HIGH_SEQ_CNT] =
                highest_after(esb[`CFX_ESB_HIGH_SEQ_CNT], seq_cnt, chained);
            if (!write && reason == `CFX_DROP_NONE) reason = `CFX_DROP_DISCARD;

            // policy
            if (loss && policy == `CFX_POLICY_DISCARD_EXCH) begin
              put(`CFX_REC_RESULT, discard_entry(entry_base, seq_id));
              esb[`CFX_ESB_STATE] = `CFX_XS_DISCARDING;
              close_sequences(1'b1, !held_plan[`CFX_PLAN_NEW_SEQ], held_plan[`CFX_PLAN_SLOT], 1'b1);
              if (held_plan[`CFX_PLAN_RESERVED]) begin
                if (push_count == 2'd0) push_index0 = held_plan[`CFX_PLAN_SSB];
                else push_index1 = held_plan[`CFX_PLAN_SSB];
                push_count = push_count + 2'd1;
              end
              esb_we = 1'b1;
            end else begin
              // Discard Sequence: reported when the sequence ends
              if (loss && policy == `CFX_POLICY_DISCARD_SEQ) ssb[`CFX_SSB_DISCARDING] = 1'b1;
              slot0 = esb[`CFX_ESB_SLOT0];
              slot1 = esb[`CFX_ESB_SLOT1];
              other_open = held_plan[`CFX_PLAN_SLOT] ? slot0[`CFX_SQ_OPEN] : slot1[`CFX_SQ_OPEN];
              if (flags[`CFX_FLAG_END_SEQ]) begin
                // ---- sequence complete
                // OLDER holds only while both places are open, and a
                // sequence that opens in this frame is the younger one.
                if (ssb[`CFX_SSB_DISCARDING]) begin
                  seq_discarded = 1'b1;
                  put(`CFX_REC_RESULT, discard_entry(entry_base, seq_id));
                end else if (!ssb[`CFX_SSB_LOSS] && policy == `CFX_POLICY_DISCARD_EXCH && other_open &&
                           (held_plan[`CFX_PLAN_NEW_SEQ] ||
                            esb[`CFX_ESB_OLDER] != held_plan[`CFX_PLAN_SLOT])) begin
                  seq_ends                    = 1'b1;
                  esb[`CFX_ESB_HELD_VALID]    = 1'b1;
                  esb[`CFX_ESB_HELD_SEQ_ID]   = seq_id;
                  esb[`CFX_ESB_HELD_FIRST]    = ssb[`CFX_SSB_FIRST];
                  esb[`CFX_ESB_HELD_LAST]     = seq_cnt;
                  esb[`CFX_ESB_HELD_BYTES]    = ssb[`CFX_SSB_BYTES];
                  esb[`CFX_ESB_HELD_RING]     = ssb[`CFX_SSB_RING];
                  esb[`CFX_ESB_HELD_UNS_SLOT] = ssb[`CFX_SSB_UNS_SLOT];
                  esb[`CFX_ESB_HELD_LAST_SEQ] = flags[`CFX_FLAG_LAST_SEQ];
                  esb[`CFX_ESB_HELD_SEQ_INIT] = flags[`CFX_FLAG_SEQ_INIT];
                end else begin
                  put(`CFX_REC_RESULT, result_entry(
                      entry_base,
                      `CFX_CPL_SEQ_DELIVERED,
                      ssb,
                      seq_cnt,
                      flags[`CFX_FLAG_LAST_SEQ],
                      flags[`CFX_FLAG_SEQ_INIT]
                      ));
                  esb[`CFX_ESB_DELIV_VALID]  = 1'b1;
                  esb[`CFX_ESB_DELIV_SEQ_ID] = seq_id;
                  esb[`CFX_ESB_DELIV_NEXT]   = seq_cnt + 16'd1;
                  if (esb[`CFX_ESB_HELD_VALID] && !other_open) begin
                    entry                           = entry_base;
                    entry[`CFX_CPL_TYPE]            = `CFX_CPL_SEQ_DELIVERED;
                    entry[`CFX_CPL_SEQ_ID]          = esb[`CFX_ESB_HELD_SEQ_ID];
                    entry[`CFX_CPL_SEQ_CNT_FIRST]   = esb[`CFX_ESB_HELD_FIRST];
                    entry[`CFX_CPL_SEQ_CNT_LAST]    = esb[`CFX_ESB_HELD_LAST];
                    entry[`CFX_CPL_BYTES]           = esb[`CFX_ESB_HELD_BYTES];
                    entry[`CFX_CPL_SLOT]            = {4'd0, esb[`CFX_ESB_HELD_UNS_SLOT]};
                    entry[`CFX_CPL_FLAG_RING]       = esb[`CFX_ESB_HELD_RING];
                    entry[`CFX_CPL_FLAG_LAST_SEQ]   = esb[`CFX_ESB_HELD_LAST_SEQ];
                    entry[`CFX_CPL_FLAG_EXCH_ENDED] = esb[`CFX_ESB_HELD_LAST_SEQ];
                    entry[`CFX_CPL_FLAG_SEQ_INIT]   = esb[`CFX_ESB_HELD_SEQ_INIT];
                    put(`CFX_REC_HELD, entry);
                    esb[`CFX_ESB_HELD_VALID] = 1'b0;
                    esb[`CFX_ESB_DELIV_SEQ_ID] = esb[`CFX_ESB_HELD_SEQ_ID];
                    esb[`CFX_ESB_DELIV_NEXT] = esb[`CFX_ESB_HELD_LAST] + 16'd1;
                    decrements = decrements + 2'd1;
                  end
                end
                // the slot keeps the ended record
                if (!held_plan[`CFX_PLAN_NEW_SEQ] || held_plan[`CFX_PLAN_RESERVED]) begin
                  if (push_count == 2'd0) push_index0 = held_plan[`CFX_PLAN_SSB];
                  else push_index1 = held_plan[`CFX_PLAN_SSB];
                  push_count = push_count + 2'd1;
                end
                // a held sequence stays counted as open
                if (seq_ends) inc_valid = held_plan[`CFX_PLAN_NEW_SEQ];
                else if (!held_plan[`CFX_PLAN_NEW_SEQ]) decrements = decrements + 2'd1;
                if (held_plan[`CFX_PLAN_SLOT])
                  esb[`CFX_ESB_SLOT1] = ended_slot(
                    seq_id, seq_cnt + 16'd1, seq_discarded ? `CFX_END_DISCARD : `CFX_END_COMPLETE
                  );
                else
                  esb[`CFX_ESB_SLOT0] = ended_slot(
                    seq_id, seq_cnt + 16'd1, seq_discarded ? `CFX_END_DISCARD : `CFX_END_COMPLETE
                  );
                esb[`CFX_ESB_RECENT] = held_plan[`CFX_PLAN_SLOT];
                esb[`CFX_ESB_NEXT_SEQ_CNT] = behind_next ? prior_next : seq_cnt + 16'd1;
                if (flags[`CFX_FLAG_REL_OFF]) esb[`CFX_ESB_NEXT_OFFSET] = ssb[`CFX_SSB_OFFSET];
                // only an accepted end frame passes the initiative
                if (flags[`CFX_FLAG_SEQ_INIT] && write) esb[`CFX_ESB_TX_INITIATIVE] = 1'b1;
                if (flags[`CFX_FLAG_LAST_SEQ]) begin
                  esb[`CFX_ESB_STATE] = `CFX_XS_ENDED;
                  delete_valid = 1'b1;
                end
                esb_we = 1'b1;
              end else if (held_plan[`CFX_PLAN_NEW_SEQ]) begin
                // ---- sequence opens
                arm_valid = 1'b1;
                arm_slot = wheel_slot(timer_now, esb[`CFX_ESB_E_D_TOV], timer_now);
                opened = {`CFX_SQ_W{1'b0}};
                opened[`CFX_SQ_OPEN] = 1'b1;
                opened[`CFX_SQ_ID] = seq_id;
                opened[`CFX_SQ_SSB] = held_plan[`CFX_PLAN_SSB];
                opened[`CFX_SQ_WHEEL] = arm_slot;
                opened[`CFX_SQ_PARKED] = held_plan[`CFX_PLAN_PARK];
                opened[`CFX_SQ_BEHIND] = behind_next;
                // the charged sequence hands its value to the ESB
                if (esb[`CFX_ESB_SEQCNT_CI] && held_plan[`CFX_PLAN_CHARGE])
                  esb[`CFX_ESB_NEXT_SEQ_CNT] = prior_next;
                if (held_plan[`CFX_PLAN_SLOT]) esb[`CFX_ESB_SLOT1] = opened;
                else esb[`CFX_ESB_SLOT0] = opened;
                esb[`CFX_ESB_OLDER] = other_open ? !held_plan[`CFX_PLAN_SLOT] : held_plan[`CFX_PLAN_SLOT];
                if (held_plan[`CFX_PLAN_PARK]) begin
                  park(ssb);
                end else begin
                  inc_valid = 1'b1;
                  ssb_we = 1'b1;
                end
                esb_we = 1'b1;
              end else begin
                ssb_we = 1'b1;
                unpark;
                // The mark clear writes the highest SEQ_CNT as read, because
                // a chain of gaps of the other sequence may be held only in
                // its SSB.
                if (record_write) begin
                  esb_we = 1'b1;
                  esb[`CFX_ESB_HIGH_SEQ_CNT] = held_esb[`CFX_ESB_HIGH_SEQ_CNT];
                end
              end
            end
          end
          commit_keep = keep;
        end
        commit_valid = held_plan[`CFX_PLAN_OPENS];
        terminate_valid = commit_keep && held_plan[`CFX_PLAN_REPLACE];
      end
    endcase

    if (abort_now) abort_exchange(`CFX_CPL_ABORTED);
    if (held_plan[`CFX_PLAN_KIND] != `CFX_PK_SEQ) commit_valid = held_plan[`CFX_PLAN_OPENS];

    // ---- VERDICT record
    verdict = {`CFX_PLOP_W{1'b0}};
    verdict[`CFX_PLOP_KIND] = `CFX_PL_VERDICT;
    verdict[`CFX_PLOP_HANDLE] = op_handle;
    verdict[`CFX_PLOP_WRITE] = write;
    verdict[`CFX_PLOP_LENGTH] = op_length;
    verdict[`CFX_PLOP_RING_SLOT] = uns_slot;
    verdict[`CFX_PLOP_RING_HDR] = held_hdr;
    verdict[`CFX_PLOP_RING_FLAGS] = held_flags;
    verdict[`CFX_PLOP_RING_RX_ID]   = (held_plan[`CFX_PLAN_KIND] == `CFX_PK_SEQ || abts_named) ?
                                     {4'd0, held_plan[`CFX_PLAN_ESB]} : `CFX_RX_ID_NONE;
    verdict[`CFX_PLOP_RING_CLASS]   = (held_plan[`CFX_PLAN_KIND] == `CFX_PK_FIRMWARE) ? `CFX_CLASS_FIRMWARE :
                                     (held_plan[`CFX_PLAN_KIND] == `CFX_PK_ABTS) ? `CFX_CLASS_ABTS :
                                     `CFX_CLASS_CONTEXT;
    rec_valid[`CFX_REC_MAIN] = 1'b1;
    rec_data[`CFX_REC_MAIN*`CFX_PLOP_W+:`CFX_PLOP_W] = verdict;
    drop_valid = !write;
    drop_reason = (reason == `CFX_DROP_NONE) ? `CFX_DROP_DISCARD : reason;
    accept_valid = write;
    esb_write_row = esb;
    ssb_write_row = ssb;
    dec_count = decrements;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
