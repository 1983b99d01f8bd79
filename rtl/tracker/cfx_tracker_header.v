// ============================================================================
// cfx_tracker_header.v : header pass plan of a received frame
// ============================================================================
`include "cfx_defs.vh"
`include "cfx_tracker_defs.vh"

// Rows and headers are read field by field, so most operands have bits that
// the plan does not use.
/* verilator lint_off UNUSEDSIGNAL */
module cfx_tracker_header #(
    parameter MAX_PAYLOAD = 2112
) (
    input  wire [       `CFX_CLASS_W-1:0] op_class,
    input  wire [       `CFX_FLAGS_W-1:0] op_flags,
    input  wire [         `CFX_HDR_W-1:0] op_hdr,
    input  wire [         `CFX_LKL_W-1:0] op_login,
    input  wire [         `CFX_XLU_W-1:0] op_lookup,
    input  wire                           op_index_ok,
    input  wire [         `CFX_ESB_W-1:0] op_esb_index,
    input  wire [      `CFX_HANDLE_W-1:0] op_handle,
    input  wire [`CFX_FRAME_NUMBER_W-1:0] op_frame,
    input  wire [     `CFX_ESB_ROW_W-1:0] esb_row,
    input  wire [ `CFX_LOGIN_PARAM_W-1:0] param,
    input  wire                           has_ssb,
    input  wire [         `CFX_SSB_W-1:0] ssb_index,
    input  wire [     `CFX_SSB_ROW_W-1:0] ssb_row,
    input  wire                           live_ok,
    input  wire [                    7:0] login_count,
    input  wire                           ssb_available,
    input  wire [         `CFX_SSB_W-1:0] ssb_pop_index,
    output reg  [        `CFX_PLAN_W-1:0] plan,
    output reg                            ssb_pop,
    output reg  [     `CFX_ESB_ROW_W-1:0] esb_write_row,
    output reg  [        `CFX_PLOP_W-1:0] record
);

  localparam [12:0] PAYLOAD_LIMIT = MAX_PAYLOAD[12:0];

  // spare bit of a REFUSED lookup result set when no ESB index was free
  localparam LOOKUP_NO_ESB = 0;

  // ---- Helpers -------------------------------------------------------------------
  `include "cfx_tracker_functions.vh"

  // ---- Working state ---------------------------------------------------------------
  reg  [`CFX_ESB_ROW_W-1:0] esb;
  reg  [     `CFX_SQ_W-1:0] slot0;
  reg  [     `CFX_SQ_W-1:0] slot1;
  reg  [              15:0] seq_cnt;
  reg  [               7:0] seq_id;
  reg  [              31:0] parameter_value;
  reg  [              15:0] next_seq_cnt;
  reg                       refused_match;
  reg                       after_timeout;
  reg  [     `CFX_SQ_W-1:0] recent_record;
  reg                       any_open;
  reg                       found;
  reg                       found_slot;
  reg                       ended_match;
  reg                       youngest;
  reg  [     `CFX_SQ_W-1:0] youngest_record;
  reg                       opens_exchange;
  reg  [               1:0] open_count;
  reg                       limited;
  reg                       loss;
  reg                       ring;
  reg                       cut;
  reg                       dropped;
  reg  [               3:0] reason;
  reg  [               1:0] policy;
  reg  [              32:0] room;
  reg                       discard_exchange;
  reg                       login_full;
  reg  [              15:0] split;
  reg  [              12:0] size_limit;
  wire [               1:0] lookup_spare;

  assign lookup_spare = op_lookup[`CFX_XLU_SPARE];

  // ---- Plan ----------------------------------------------------------------------------
  always @(*) begin
    plan = {`CFX_PLAN_W{1'b0}};
    ssb_pop = 1'b0;
    record = {`CFX_PLOP_W{1'b0}};
    esb = esb_row;
    slot0 = esb_row[`CFX_ESB_SLOT0];
    slot1 = esb_row[`CFX_ESB_SLOT1];
    seq_cnt = op_hdr[`CFX_HDR_SEQ_CNT];
    seq_id = op_hdr[`CFX_HDR_SEQ_ID];
    parameter_value = op_hdr[`CFX_HDR_PARAMETER];
    next_seq_cnt = 16'd0;
    refused_match = 1'b0;
    after_timeout = 1'b0;
    recent_record = {`CFX_SQ_W{1'b0}};
    any_open = 1'b0;
    found = 1'b0;
    found_slot = 1'b0;
    ended_match = 1'b0;
    youngest = 1'b0;
    youngest_record = {`CFX_SQ_W{1'b0}};
    opens_exchange = 1'b0;
    open_count = 2'd0;
    limited = 1'b0;
    loss = 1'b0;
    ring = 1'b0;
    cut = 1'b0;
    dropped = 1'b0;
    reason = `CFX_DROP_NONE;
    policy = esb_row[`CFX_ESB_POLICY];
    room = 33'd0;
    discard_exchange = 1'b0;
    login_full = 1'b0;
    split = 16'd0;
    size_limit = PAYLOAD_LIMIT;

    plan[`CFX_PLAN_ESB] = op_esb_index;
    opens_exchange = (op_lookup[`CFX_XLU_RESULT] == `CFX_XLU_OPEN) ||
                     (op_lookup[`CFX_XLU_RESULT] == `CFX_XLU_REPLACE);

    // new exchange row from the login parameters
    if (opens_exchange) begin
      esb                         = {`CFX_ESB_ROW_W{1'b0}};
      esb[`CFX_ESB_STATE]         = `CFX_XS_OPEN;
      esb[`CFX_ESB_S_ID]          = op_hdr[`CFX_HDR_S_ID];
      esb[`CFX_ESB_OX_ID]         = op_hdr[`CFX_HDR_OX_ID];
      esb[`CFX_ESB_SLOT]          = op_login[`CFX_LKL_SLOT];
      esb[`CFX_ESB_GEN]           = op_login[`CFX_LKL_GEN];
      esb[`CFX_ESB_TAG_SET]       = op_lookup[`CFX_XLU_SET];
      esb[`CFX_ESB_TAG_WAY]       = op_lookup[`CFX_XLU_WAY];
      esb[`CFX_ESB_TAG_IN_CAM]    = op_lookup[`CFX_XLU_IN_CAM];
      esb[`CFX_ESB_RX_SIZE]       = param[`CFX_LP_RX_SIZE];
      esb[`CFX_ESB_CONCURRENT]    = param[`CFX_LP_CONCURRENT_SEQ];
      esb[`CFX_ESB_OPEN_LIMIT]    = (param[`CFX_LP_OPEN_PER_EXCH] >= 4'd2) ? 2'd2 : 2'd1;
      esb[`CFX_ESB_POLICY]        = op_flags[`CFX_FLAG_ABORT_COND];
      esb[`CFX_ESB_RANDOM_OFFSET] = param[`CFX_LP_RANDOM_OFFSET];
      esb[`CFX_ESB_SEQCNT_CI]     = param[`CFX_LP_SEQCNT_CI];
      esb[`CFX_ESB_E_D_TOV]       = param[`CFX_LP_E_D_TOV];
      plan[`CFX_PLAN_OPENS]       = 1'b1;
      plan[`CFX_PLAN_REPLACE]     = (op_lookup[`CFX_XLU_RESULT] == `CFX_XLU_REPLACE);
      plan[`CFX_PLAN_OLD_ESB]     = op_lookup[`CFX_XLU_OLD_ESB];
    end
    slot0  = esb[`CFX_ESB_SLOT0];
    slot1  = esb[`CFX_ESB_SLOT1];
    policy = esb[`CFX_ESB_POLICY];

    // ---- exchange checks
    if (op_class == `CFX_CLASS_FIRMWARE) begin
      dropped = 1'b0;
    end else if (op_login[`CFX_LKL_DROP] != `CFX_DROP_NONE) begin
      dropped = 1'b1;
      reason  = op_login[`CFX_LKL_DROP];
    end else if (op_lookup[`CFX_XLU_DROP] != `CFX_DROP_NONE) begin
      dropped = 1'b1;
      reason  = op_lookup[`CFX_XLU_DROP];
      if (reason == `CFX_DROP_REFUSED) begin
        plan[`CFX_PLAN_REFUSE] = 1'b1;
        plan[`CFX_PLAN_REFUSE_REASON] = lookup_spare[LOOKUP_NO_ESB] ? `CFX_REFUSE_NO_ESB :
                                                                   `CFX_REFUSE_TABLE_FULL;
      end
    end else if (!opens_exchange) begin
      if (!op_index_ok || !esb[`CFX_ESB_VALID] || esb[`CFX_ESB_S_ID] != op_hdr[`CFX_HDR_S_ID] ||
          esb[`CFX_ESB_OX_ID] != op_hdr[`CFX_HDR_OX_ID]) begin
        dropped = 1'b1;
        reason  = `CFX_DROP_RX_ID;
      end else if (!live_ok) begin
        dropped = 1'b1;
        reason  = `CFX_DROP_NO_LOGIN;
      end else if (esb[`CFX_ESB_STATE] == `CFX_XS_ABORTING ||
                   esb[`CFX_ESB_STATE] == `CFX_XS_TERMINATED) begin
        dropped = 1'b1;
        reason  = `CFX_DROP_ABORTING;
      end else if (op_class == `CFX_CLASS_CONTEXT && esb[`CFX_ESB_STATE] != `CFX_XS_OPEN) begin
        dropped = 1'b1;
        reason  = `CFX_DROP_DISCARD;
      end
    end else if (op_class == `CFX_CLASS_CONTEXT && !policy_supported(
            policy, param[`CFX_LP_POLICY_MASK]
        )) begin
      dropped                       = 1'b1;
      reason                        = `CFX_DROP_REFUSED;
      plan[`CFX_PLAN_REFUSE]        = 1'b1;
      plan[`CFX_PLAN_REFUSE_REASON] = `CFX_REFUSE_POLICY;
    end

    if (op_class == `CFX_CLASS_FIRMWARE) begin
      plan[`CFX_PLAN_KIND] = `CFX_PK_FIRMWARE;
    end else if (op_class == `CFX_CLASS_ABTS) begin
      plan[`CFX_PLAN_KIND] = `CFX_PK_ABTS;
      plan[`CFX_PLAN_ABORT] = !dropped && !opens_exchange;
      plan[`CFX_PLAN_REFUSE] = 1'b0;
      // one that names no exchange is checked against its own login
      plan[`CFX_PLAN_OWN_LOGIN] = dropped && op_login[`CFX_LKL_DROP] == `CFX_DROP_NONE &&
                                  reason != `CFX_DROP_ABORTING && reason != `CFX_DROP_NO_LOGIN;
    end else if (dropped) begin
      plan[`CFX_PLAN_KIND] = `CFX_PK_DROP;
    end else begin
      plan[`CFX_PLAN_KIND] = `CFX_PK_SEQ;

      // ---- sequence lookup
      any_open = slot0[`CFX_SQ_OPEN] || slot1[`CFX_SQ_OPEN];
      if (slot0[`CFX_SQ_OPEN] && slot1[`CFX_SQ_OPEN]) youngest = !esb[`CFX_ESB_OLDER];
      else youngest = slot1[`CFX_SQ_OPEN];
      found = (slot0[`CFX_SQ_OPEN] && slot0[`CFX_SQ_ID] == seq_id) ||
              (slot1[`CFX_SQ_OPEN] && slot1[`CFX_SQ_ID] == seq_id);
      found_slot = slot1[`CFX_SQ_OPEN] && slot1[`CFX_SQ_ID] == seq_id;
      ended_match = (slot0[`CFX_SQ_ENDED] && slot0[`CFX_SQ_ID] == seq_id) ||
                    (slot1[`CFX_SQ_ENDED] && slot1[`CFX_SQ_ID] == seq_id);
      open_count = {1'b0, slot0[`CFX_SQ_OPEN]} + {1'b0, slot1[`CFX_SQ_OPEN]} +
                   {1'b0, esb[`CFX_ESB_HELD_VALID]};
      // The exchange's next SEQ_CNT: an open sequence holds it in its SSB
      // unless its slot is marked and the ESB's value still counts.
      youngest_record = youngest ? slot1 : slot0;
      if (!esb[`CFX_ESB_SEQCNT_CI]) next_seq_cnt = 16'd0;
      else if (any_open && has_ssb && !found && holds_next(youngest_record, ssb_row))
        next_seq_cnt = ssb_row[`CFX_SSB_EXPECTED];
      else next_seq_cnt = esb[`CFX_ESB_NEXT_SEQ_CNT];
      refused_match = !op_flags[`CFX_FLAG_SOF_INIT] && esb[`CFX_ESB_REFUSED_VALID] &&
                      esb[`CFX_ESB_REFUSED_SEQ_ID] == seq_id;
      // The latest sequence to end timed out at the exchange's next SEQ_CNT,
      // and its timeout reported the gap up to the next flagged frame.
      recent_record = esb[`CFX_ESB_RECENT] ? slot1 : slot0;
      after_timeout = recent_record[`CFX_SQ_ENDED] &&
                      recent_record[`CFX_SQ_CAUSE] == `CFX_END_TIMEOUT &&
                      recent_record[`CFX_SQ_NEXT] == esb[`CFX_ESB_NEXT_SEQ_CNT] &&
                      seq_cnt != next_seq_cnt;
      plan[`CFX_PLAN_SSB] = ssb_index;

      if (found) begin
        plan[`CFX_PLAN_SLOT] = found_slot;
        ring                 = ssb_row[`CFX_SSB_RING];
        if (behind(
                seq_cnt, ssb_row[`CFX_SSB_EXPECTED]
            ) || op_flags[`CFX_FLAG_SOF_INIT] && !esb[`CFX_ESB_SEQCNT_CI]) begin
          dropped = 1'b1;
          reason  = `CFX_DROP_DUPLICATE;
        end else if (op_flags[`CFX_FLAG_SOF_INIT]) begin
          // the open sequence lost its tail; it ends and this frame starts anew
          plan[`CFX_PLAN_CHARGE]      = 1'b1;
          plan[`CFX_PLAN_CHARGE_SLOT] = found_slot;
          plan[`CFX_PLAN_LOSS_FIRST]  = ssb_row[`CFX_SSB_EXPECTED];
          plan[`CFX_PLAN_LOSS_LAST]   = seq_cnt - 16'd1;
          found                       = 1'b0;
        end else if (ssb_row[`CFX_SSB_DISCARDING]) begin
          plan[`CFX_PLAN_DISCARD_DROP] = 1'b1;
          dropped                      = 1'b1;
          reason                       = `CFX_DROP_DISCARD;
        end else if (seq_cnt != ssb_row[`CFX_SSB_EXPECTED]) begin
          loss                        = 1'b1;
          plan[`CFX_PLAN_LOSS_REASON] = `CFX_LOSS_GAP;
          plan[`CFX_PLAN_LOSS_FIRST]  = ssb_row[`CFX_SSB_EXPECTED];
          plan[`CFX_PLAN_LOSS_LAST]   = seq_cnt - 16'd1;
        end else if (op_flags[`CFX_FLAG_REL_OFF] && !esb[`CFX_ESB_RANDOM_OFFSET] &&
                     !ssb_row[`CFX_SSB_OFFSET_UNKNOWN] && parameter_value != ssb_row[`CFX_SSB_OFFSET]) begin
          plan[`CFX_PLAN_OFFSET_BAD] = 1'b1;
        end
        if (found) begin
          plan[`CFX_PLAN_OFFSET] = op_flags[`CFX_FLAG_REL_OFF] ? parameter_value : ssb_row[`CFX_SSB_BYTES];
          cut = !loss && !plan[`CFX_PLAN_OFFSET_BAD] && !esb[`CFX_ESB_RANDOM_OFFSET] &&
                !ssb_row[`CFX_SSB_OFFSET_UNKNOWN];
        end
      end

      if (!found && !dropped) begin
        // a later frame of the refused SEQ_ID belongs to that sequence
        if (ended_match && !plan[`CFX_PLAN_CHARGE] && !op_flags[`CFX_FLAG_SOF_INIT] &&
            !refused_match) begin
          dropped = 1'b1;
          reason  = `CFX_DROP_STALE;
        end else if (esb[`CFX_ESB_SEQCNT_CI] && behind(
                seq_cnt, next_seq_cnt
            ) && !plan[`CFX_PLAN_CHARGE] && !refused_match) begin
          dropped = 1'b1;
          reason  = `CFX_DROP_STALE;
        end else begin
          // ---- start of a sequence
          plan[`CFX_PLAN_NEW_SEQ] = 1'b1;
          if (op_flags[`CFX_FLAG_SOF_INIT]) begin
            if (!plan[`CFX_PLAN_CHARGE] && esb[`CFX_ESB_SEQCNT_CI] &&
                (seq_cnt != next_seq_cnt || (any_open && has_ssb))) begin
              plan[`CFX_PLAN_LOSS_FIRST] = next_seq_cnt;
              plan[`CFX_PLAN_LOSS_LAST]  = seq_cnt - 16'd1;
              if (any_open && has_ssb) begin
                plan[`CFX_PLAN_LOSS_FIRST]  = ssb_row[`CFX_SSB_EXPECTED];
                plan[`CFX_PLAN_CHARGE]      = 1'b1;
                plan[`CFX_PLAN_CHARGE_SLOT] = youngest;
              end else if (!after_timeout) begin
                plan[`CFX_PLAN_CHARGE_NONE] = 1'b1;
              end
            end else if (!esb[`CFX_ESB_SEQCNT_CI] && seq_cnt != 16'd0) begin
              // the flag marks the first frame received, so the SEQ_CNTs
              // before it are a gap
              loss                        = 1'b1;
              plan[`CFX_PLAN_LOSS_REASON] = `CFX_LOSS_GAP;
              plan[`CFX_PLAN_LOSS_FIRST]  = 16'd0;
              plan[`CFX_PLAN_LOSS_LAST]   = seq_cnt - 16'd1;
            end
          end else begin
            loss = 1'b1;
            plan[`CFX_PLAN_LOSS_REASON] = `CFX_LOSS_FIRST_MISSING;
            plan[`CFX_PLAN_LOSS_FIRST] = next_seq_cnt;
            plan[`CFX_PLAN_LOSS_LAST] = seq_cnt - 16'd1;
            plan[`CFX_PLAN_PRE_LOSS]    = esb[`CFX_ESB_REFUSED_VALID] &&
                                       esb[`CFX_ESB_REFUSED_SEQ_ID] == seq_id;
            // The open sequence ends with the range up to the SEQ_CNT before
            // this frame's, which is its own first missing one. The end pass
            // reports the open sequence up to LOSS_FIRST - 1.
            if (esb[`CFX_ESB_SEQCNT_CI] && any_open && has_ssb &&
                policy != `CFX_POLICY_DISCARD_EXCH) begin
              split = ahead(seq_cnt, ssb_row[`CFX_SSB_EXPECTED]) ? seq_cnt - 16'd1 :
                  ssb_row[`CFX_SSB_EXPECTED];
              plan[`CFX_PLAN_LOSS_FIRST] = split;
              plan[`CFX_PLAN_CHARGE] = 1'b1;
              plan[`CFX_PLAN_CHARGE_SLOT] = youngest;
            end
          end

          // limits, after the gap check; a charged sequence gives up its place
          if (plan[`CFX_PLAN_CHARGE]) open_count = open_count - 2'd1;
          login_full = plan[`CFX_PLAN_CHARGE] ? (login_count > esb[`CFX_ESB_CONCURRENT]) :
                                               (login_count >= esb[`CFX_ESB_CONCURRENT]);
          limited = (open_count >= esb[`CFX_ESB_OPEN_LIMIT]) || login_full ||
                    (!ssb_available && !plan[`CFX_PLAN_CHARGE]);
          if (limited) begin
            plan[`CFX_PLAN_LIMIT]   = 1'b1;
            plan[`CFX_PLAN_NEW_SEQ] = 1'b0;
            dropped                 = 1'b1;
            if (opens_exchange) begin
              plan[`CFX_PLAN_REFUSE]        = 1'b1;
              plan[`CFX_PLAN_REFUSE_REASON] = `CFX_REFUSE_NO_SEQUENCE;
              reason                        = `CFX_DROP_REFUSED;
            end else begin
              reason = `CFX_DROP_LIMIT;
            end
          end else begin
            // slot: an unused one, else the one not open, else the older record
            if (!slot0[`CFX_SQ_OPEN] && !slot0[`CFX_SQ_ENDED]) plan[`CFX_PLAN_SLOT] = 1'b0;
            else if (!slot1[`CFX_SQ_OPEN] && !slot1[`CFX_SQ_ENDED]) plan[`CFX_PLAN_SLOT] = 1'b1;
            else if (plan[`CFX_PLAN_CHARGE]) plan[`CFX_PLAN_SLOT] = plan[`CFX_PLAN_CHARGE_SLOT];
            else if (slot0[`CFX_SQ_OPEN]) plan[`CFX_PLAN_SLOT] = 1'b1;
            else if (slot1[`CFX_SQ_OPEN]) plan[`CFX_PLAN_SLOT] = 1'b0;
            else plan[`CFX_PLAN_SLOT] = !esb[`CFX_ESB_RECENT];
            ring = !esb[`CFX_ESB_BUFD_VALID];
            plan[`CFX_PLAN_OFFSET] = op_flags[`CFX_FLAG_REL_OFF] ? parameter_value : 32'd0;
            cut = !loss && op_flags[`CFX_FLAG_SOF_INIT] && !plan[`CFX_PLAN_CHARGE] &&
                  !plan[`CFX_PLAN_CHARGE_NONE] && !after_timeout && !any_open &&
                  !esb[`CFX_ESB_RANDOM_OFFSET] &&
                  (op_flags[`CFX_FLAG_REL_OFF] ? parameter_value == esb[`CFX_ESB_NEXT_OFFSET] :
                                                 esb[`CFX_ESB_NEXT_OFFSET] == 32'd0);
          end
        end
      end

      // ---- placement plan
      plan[`CFX_PLAN_LOSS] = loss;
      if (dropped && !plan[`CFX_PLAN_LIMIT] && !plan[`CFX_PLAN_DISCARD_DROP]) begin
        plan[`CFX_PLAN_KIND]        = `CFX_PK_DROP;
        plan[`CFX_PLAN_CHARGE]      = 1'b0;
        plan[`CFX_PLAN_CHARGE_NONE] = 1'b0;
      end
      // Discard Exchange loses the frame with the exchange; Discard
      // Sequence loses it with its own sequence.
      discard_exchange = policy == `CFX_POLICY_DISCARD_EXCH &&
                         (loss || plan[`CFX_PLAN_CHARGE] || plan[`CFX_PLAN_CHARGE_NONE]);
      plan[`CFX_PLAN_WRITE] = !dropped && !plan[`CFX_PLAN_OFFSET_BAD] && !discard_exchange &&
                           !(loss && policy == `CFX_POLICY_DISCARD_SEQ);
      // A sequence that continues after ending another is parked on the
      // ended one's SSB, so it takes no SSB of the free list.
      if (plan[`CFX_PLAN_NEW_SEQ] && !op_flags[`CFX_FLAG_END_SEQ] && !discard_exchange) begin
        if (plan[`CFX_PLAN_CHARGE]) begin
          plan[`CFX_PLAN_PARK] = 1'b1;
        end else begin
          ssb_pop                  = 1'b1;
          plan[`CFX_PLAN_RESERVED] = 1'b1;
          plan[`CFX_PLAN_SSB]      = ssb_pop_index;
        end
      end
      plan[`CFX_PLAN_PARKED] = found && (found_slot ? slot1[`CFX_SQ_PARKED] : slot0[`CFX_SQ_PARKED]);
      plan[`CFX_PLAN_MODE] = (cut && !ring) ? `CFX_MODE_CUT : `CFX_MODE_HOLD;
    end
    plan[`CFX_PLAN_DROP_REASON] = reason;
    plan[`CFX_PLAN_RING] = ring;

    // ---- write limit
    // bytes at or past the buffer length, RX_SIZE or MAX_PAYLOAD are never written
    room = {1'b0, esb[`CFX_ESB_BUFD_LENGTH]} - {1'b0, plan[`CFX_PLAN_OFFSET]};
    size_limit = ({1'b0, esb[`CFX_ESB_RX_SIZE]} < PAYLOAD_LIMIT) ? {1'b0, esb[`CFX_ESB_RX_SIZE]} :
                                                                 PAYLOAD_LIMIT;
    if (ring || plan[`CFX_PLAN_KIND] != `CFX_PK_SEQ) plan[`CFX_PLAN_WRITE_LIMIT] = PAYLOAD_LIMIT;
    else if (room[32]) plan[`CFX_PLAN_WRITE_LIMIT] = 13'd0;
    else if (room[31:13] != 19'd0 || room[12:0] >= size_limit)
      plan[`CFX_PLAN_WRITE_LIMIT] = size_limit;
    else plan[`CFX_PLAN_WRITE_LIMIT] = room[12:0];
    if (plan[`CFX_PLAN_KIND] == `CFX_PK_FIRMWARE || plan[`CFX_PLAN_KIND] == `CFX_PK_ABTS) begin
      plan[`CFX_PLAN_WRITE] = 1'b1;
      plan[`CFX_PLAN_RING]  = 1'b1;
      plan[`CFX_PLAN_MODE]  = `CFX_MODE_HOLD;
    end
    esb_write_row = esb;

    // ---- FRAME record
    record[`CFX_PLOP_KIND] = `CFX_PL_FRAME;
    record[`CFX_PLOP_DEST]        = !plan[`CFX_PLAN_WRITE] ? `CFX_DEST_DROP :
                                      plan[`CFX_PLAN_RING] ? `CFX_DEST_RING : `CFX_DEST_DATA;
    record[`CFX_PLOP_MODE] = plan[`CFX_PLAN_MODE];
    record[`CFX_PLOP_ESB] = op_esb_index;
    record[`CFX_PLOP_OFFSET] = plan[`CFX_PLAN_OFFSET];
    record[`CFX_PLOP_BUFD] = esb[`CFX_ESB_BUFD];
    record[`CFX_PLOP_WRITE_LIMIT] = plan[`CFX_PLAN_WRITE_LIMIT];
    record[`CFX_PLOP_FILL] = op_flags[`CFX_FLAG_FILL];
    record[`CFX_PLOP_FRAME] = op_frame;
    record[`CFX_PLOP_SEQ_ID] = seq_id;
    record[`CFX_PLOP_HANDLE] = op_handle;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
