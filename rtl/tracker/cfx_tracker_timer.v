// ============================================================================
// cfx_tracker_timer.v : timer check decision
// ============================================================================
`include "cfx_defs.vh"
`include "cfx_tracker_defs.vh"

// Rows are read field by field.
/* verilator lint_off UNUSEDSIGNAL */
module cfx_tracker_timer (
    // operation
    input  wire                                  op_second_pass,
    input  wire [         `CFX_WHEEL_SLOT_W-1:0] op_check_slot,
    input  wire                                  op_index_ok,
    input  wire [                `CFX_ESB_W-1:0] op_esb_index,
    // operands
    input  wire [            `CFX_ESB_ROW_W-1:0] esb_row,
    input  wire [                `CFX_SSB_W-1:0] ssb_index,
    input  wire [            `CFX_SSB_ROW_W-1:0] ssb_row,
    input  wire                                  held_activity,
    input  wire [                          15:0] timer_now,
    // first pass
    output reg                                   second_valid,
    output reg  [                `CFX_ESB_W-1:0] second_esb,
    // second pass
    output reg                                   esb_we,
    output reg  [            `CFX_ESB_ROW_W-1:0] esb_write_row,
    output reg  [            `CFX_REC_COUNT-1:0] rec_valid,
    output reg  [`CFX_REC_COUNT*`CFX_PLOP_W-1:0] rec_data,
    output reg  [                           1:0] dec_count,
    output reg  [                           1:0] push_count,
    output reg  [                `CFX_SSB_W-1:0] push_index0,
    output reg  [                `CFX_SSB_W-1:0] push_index1,
    output reg  [                           1:0] push_keep,
    output reg                                   arm_valid,
    output reg  [         `CFX_WHEEL_SLOT_W-1:0] arm_slot
);

  // ---- Helpers -------------------------------------------------------------------
  `include "cfx_tracker_functions.vh"

  // ---- Working state ---------------------------------------------------------------
  reg [`CFX_ESB_ROW_W-1:0] esb;
  reg [`CFX_SSB_ROW_W-1:0] lost_ssb;
  reg [     `CFX_SQ_W-1:0] slot0;
  reg [     `CFX_SQ_W-1:0] slot1;
  reg [     `CFX_SQ_W-1:0] owner_record;
  reg [    `CFX_CPL_W-1:0] entry_base;
  reg [    `CFX_CPL_W-1:0] entry;
  reg [               1:0] policy;
  reg [               1:0] decrements;
  reg [               1:0] owner;
  reg                      current;
  reg                      moves_next;
  reg                      has_ssb;
  reg                      delete_valid;

  // ---- Entries and releases on the working state ---------------------------------
  `include "cfx_tracker_actions.vh"

  // ---- Decision ------------------------------------------------------------------------
  always @(*) begin
    second_valid = 1'b0;
    second_esb = ssb_row[`CFX_SSB_ESB];
    esb_we = 1'b0;
    rec_valid = {`CFX_REC_COUNT{1'b0}};
    rec_data = {(`CFX_REC_COUNT * `CFX_PLOP_W) {1'b0}};
    push_count = 2'd0;
    push_keep = 2'd0;
    push_index0 = ssb_index;
    push_index1 = ssb_index;
    arm_valid = 1'b0;
    arm_slot = {`CFX_WHEEL_SLOT_W{1'b0}};
    esb = esb_row;
    lost_ssb = ssb_row;
    slot0 = esb_row[`CFX_ESB_SLOT0];
    slot1 = esb_row[`CFX_ESB_SLOT1];
    entry_base = {`CFX_CPL_W{1'b0}};
    entry = {`CFX_CPL_W{1'b0}};
    policy = esb_row[`CFX_ESB_POLICY];
    decrements = 2'd0;
    has_ssb = 1'b1;
    delete_valid = 1'b0;

    // The check is current when the exchange still holds the sequence open
    // and the bit came from the slot of its latest arm.
    owner = operand_slot(esb_row, 1'b1, ssb_index);
    owner_record = owner[0] ? slot1 : slot0;
    moves_next = holds_next(owner_record, ssb_row) ||
        ahead(ssb_row[`CFX_SSB_EXPECTED], esb_row[`CFX_ESB_NEXT_SEQ_CNT]);
    current = op_index_ok && esb_row[`CFX_ESB_VALID] && owner[1] &&
              owner_record[`CFX_SQ_WHEEL] == op_check_slot;

    if (!op_second_pass) begin
      second_valid = ssb_row[`CFX_SSB_VALID];
    end else if (current) begin
      esb[`CFX_ESB_HIGH_SEQ_CNT] = highest_with(esb[`CFX_ESB_HIGH_SEQ_CNT], ssb_row);
      if (held_activity || !expired(
              ssb_row[`CFX_SSB_TIME], esb_row[`CFX_ESB_E_D_TOV], timer_now
          )) begin
        // re-arm at the deadline of the last frame
        arm_valid = 1'b1;
        arm_slot = wheel_slot(ssb_row[`CFX_SSB_TIME], esb_row[`CFX_ESB_E_D_TOV], timer_now);
        owner_record[`CFX_SQ_WHEEL] = arm_slot;
        if (owner[0]) esb[`CFX_ESB_SLOT1] = owner_record;
        else esb[`CFX_ESB_SLOT0] = owner_record;
        esb_we = 1'b1;
      end else begin
        // timeout: the loss, then the policy
        set_base(esb, op_esb_index);
        close_with_loss(owner[0], `CFX_END_TIMEOUT);
        esb[`CFX_ESB_RECENT] = owner[0];
        // The sequence hands the exchange's next SEQ_CNT to the ESB. A
        // marked one moves it only forward, because a transmit end may have
        // set it behind frames the sequence counted before that end.
        if (esb[`CFX_ESB_SEQCNT_CI] && moves_next)
          esb[`CFX_ESB_NEXT_SEQ_CNT] = ssb_row[`CFX_SSB_EXPECTED];
      end
    end
    esb_write_row = esb;
    dec_count     = decrements;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
