// ============================================================================
// cfx_tracker_terminate.v : termination of an exchange
// ============================================================================
`include "cfx_defs.vh"
`include "cfx_tracker_defs.vh"

// Rows are read field by field.
/* verilator lint_off UNUSEDSIGNAL */
module cfx_tracker_terminate (
    // operation
    input  wire [                `CFX_ESB_W-1:0] op_esb_index,
    input  wire                                  op_stale_only,
    // operands
    input  wire                                  live_ok,
    input  wire [            `CFX_ESB_ROW_W-1:0] esb_row,
    input  wire                                  has_ssb,
    input  wire [                `CFX_SSB_W-1:0] ssb_index,
    input  wire [            `CFX_SSB_ROW_W-1:0] ssb_row,
    // result
    output reg                                   esb_we,
    output reg  [            `CFX_ESB_ROW_W-1:0] esb_write_row,
    output reg  [            `CFX_REC_COUNT-1:0] rec_valid,
    output reg  [`CFX_REC_COUNT*`CFX_PLOP_W-1:0] rec_data,
    output reg                                   delete_valid,
    output reg  [                           1:0] dec_count,
    output reg  [                           1:0] push_count,
    output reg  [                `CFX_SSB_W-1:0] push_index0,
    output reg  [                `CFX_SSB_W-1:0] push_index1,
    output reg  [                           1:0] push_keep
);

  // ---- Helpers -------------------------------------------------------------------
  `include "cfx_tracker_functions.vh"

  // ---- Working state ---------------------------------------------------------------
  reg [`CFX_ESB_ROW_W-1:0] esb;
  reg [`CFX_SSB_ROW_W-1:0] lost_ssb;
  reg [     `CFX_SQ_W-1:0] slot0;
  reg [     `CFX_SQ_W-1:0] slot1;
  reg [    `CFX_CPL_W-1:0] entry_base;
  reg [    `CFX_CPL_W-1:0] entry;
  reg [               1:0] policy;
  reg [               1:0] decrements;

  // ---- Entries and releases on the working state ---------------------------------
  `include "cfx_tracker_actions.vh"

  // ---- Decision ------------------------------------------------------------------------
  always @(*) begin
    esb_we       = 1'b0;
    rec_valid    = {`CFX_REC_COUNT{1'b0}};
    rec_data     = {(`CFX_REC_COUNT * `CFX_PLOP_W) {1'b0}};
    delete_valid = 1'b0;
    push_count   = 2'd0;
    push_keep    = 2'd0;
    push_index0  = ssb_index;
    push_index1  = ssb_index;
    esb          = esb_row;
    lost_ssb     = ssb_row;
    slot0        = esb_row[`CFX_ESB_SLOT0];
    slot1        = esb_row[`CFX_ESB_SLOT1];
    entry_base   = {`CFX_CPL_W{1'b0}};
    entry        = {`CFX_CPL_W{1'b0}};
    policy       = esb_row[`CFX_ESB_POLICY];
    decrements   = 2'd0;

    // A termination from the reclaim pass acts only on an exchange whose
    // login is stale, and deletes the tag if the exchange still has one.
    set_base(esb, op_esb_index);
    if (esb[`CFX_ESB_VALID] && esb[`CFX_ESB_STATE] != `CFX_XS_TERMINATED &&
        !(op_stale_only && live_ok)) begin
      abort_exchange(`CFX_CPL_TERMINATED);
      delete_valid = op_stale_only && (esb_row[`CFX_ESB_STATE] == `CFX_XS_OPEN ||
                                       esb_row[`CFX_ESB_STATE] == `CFX_XS_DISCARDING);
    end
    esb_write_row = esb;
    dec_count = decrements;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
