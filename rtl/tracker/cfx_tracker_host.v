// ============================================================================
// cfx_tracker_host.v : host command decision
// ============================================================================
`include "cfx_defs.vh"
`include "cfx_tracker_defs.vh"

// Rows and commands are read field by field.
/* verilator lint_off UNUSEDSIGNAL */
module cfx_tracker_host (
    // operation
    input  wire [         `CFX_CMD_OPCODE_W-1:0] op_opcode,
    input  wire [                          31:0] op_tag,
    input  wire [               `CFX_BUFD_W-1:0] op_bufd,
    input  wire                                  op_index_ok,
    input  wire [                `CFX_ESB_W-1:0] op_esb_index,
    input  wire                                  op_close_first,
    // operands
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
    output reg                                   free_valid,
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
  reg [    `CFX_CPL_W-1:0] command;
  reg [               1:0] closing;
  reg                      counts;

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
    free_valid   = 1'b0;
    command      = {`CFX_CPL_W{1'b0}};
    closing      = 2'd0;

    set_base(esb, op_esb_index);
    command = entry_base;
    command[`CFX_CPL_TYPE] = `CFX_CPL_COMMAND_DONE;
    command[`CFX_CPL_CMD_TAG] = op_tag;
    command[`CFX_CPL_CMD_OPCODE] = op_opcode;
    closing = operand_slot(esb, has_ssb, ssb_index);
    counts = row_counts(has_ssb, ssb_row, entry_base);
    if (op_close_first) begin
      // first pass of a close: the older open sequence reports its loss
      // and takes its policy; the second pass completes the command
      if (op_opcode == `CFX_CMD_CLOSE_EXCHANGE && op_index_ok && esb[`CFX_ESB_VALID] &&
          !esb[`CFX_ESB_TX_ACTIVE] && closing[1] &&
          (esb[`CFX_ESB_STATE] == `CFX_XS_OPEN || esb[`CFX_ESB_STATE] == `CFX_XS_ENDED))
        close_with_loss(closing[0], `CFX_END_DISCARD);
      // first pass of an abort: the highest SEQ_CNT of the older open
      // sequence, or of an unread one in the first slot
      if (op_opcode == `CFX_CMD_ABORT_EXCHANGE && op_index_ok && esb[`CFX_ESB_VALID] && counts &&
          esb[`CFX_ESB_STATE] != `CFX_XS_ABORTING && esb[`CFX_ESB_STATE] != `CFX_XS_TERMINATED) begin
        esb[`CFX_ESB_HIGH_SEQ_CNT] = highest_with(esb[`CFX_ESB_HIGH_SEQ_CNT], ssb_row);
        esb_we = esb[`CFX_ESB_HIGH_SEQ_CNT] != esb_row[`CFX_ESB_HIGH_SEQ_CNT];
      end
    end else begin
      if (op_opcode != `CFX_CMD_POST_BUFFER && op_opcode != `CFX_CMD_ABORT_EXCHANGE &&
          op_opcode != `CFX_CMD_CLOSE_EXCHANGE) begin
        command[`CFX_CPL_TYPE]   = `CFX_CPL_COMMAND_ERROR;
        command[`CFX_CPL_REASON] = `CFX_CMDERR_OPCODE;
      end else if (!op_index_ok || !esb[`CFX_ESB_VALID]) begin
        command[`CFX_CPL_TYPE]   = `CFX_CPL_COMMAND_ERROR;
        command[`CFX_CPL_REASON] = `CFX_CMDERR_RX_ID;
      end else if (op_opcode == `CFX_CMD_CLOSE_EXCHANGE && esb[`CFX_ESB_TX_ACTIVE]) begin
        // the transmit sequence is stopped and the close is repeated later
        command[`CFX_CPL_TYPE]   = `CFX_CPL_COMMAND_ERROR;
        command[`CFX_CPL_REASON] = `CFX_CMDERR_BUSY;
      end else if (op_opcode == `CFX_CMD_POST_BUFFER) begin
        if (esb[`CFX_ESB_STATE] == `CFX_XS_TERMINATED) begin
          command[`CFX_CPL_TYPE]   = `CFX_CPL_COMMAND_ERROR;
          command[`CFX_CPL_REASON] = `CFX_CMDERR_TERMINATED;
        end else if (esb[`CFX_ESB_BUFD_VALID]) begin
          command[`CFX_CPL_TYPE]   = `CFX_CPL_COMMAND_ERROR;
          command[`CFX_CPL_REASON] = `CFX_CMDERR_BUSY;
        end else begin
          esb[`CFX_ESB_BUFD] = op_bufd;
          esb[`CFX_ESB_BUFD_VALID] = 1'b1;
          esb_we = 1'b1;
        end
      end else if (op_opcode == `CFX_CMD_ABORT_EXCHANGE) begin
        if (esb[`CFX_ESB_STATE] != `CFX_XS_ABORTING && esb[`CFX_ESB_STATE] != `CFX_XS_TERMINATED)
          abort_exchange(`CFX_CPL_ABORTED);
      end else begin
        // the last open sequence reports its loss, then every sequence is released
        delete_valid = esb[`CFX_ESB_STATE] == `CFX_XS_OPEN ||
                       esb[`CFX_ESB_STATE] == `CFX_XS_DISCARDING;
        if (closing[1] &&
            (esb[`CFX_ESB_STATE] == `CFX_XS_OPEN || esb[`CFX_ESB_STATE] == `CFX_XS_ENDED))
          close_with_loss(closing[0], `CFX_END_DISCARD);
        close_sequences(1'b0, 1'b0, 1'b0, 1'b0);
        esb[`CFX_ESB_UNREAD] = 2'b00;
        esb[`CFX_ESB_VALID] = 1'b0;
        free_valid = 1'b1;
        esb_we = 1'b1;
      end
      put(`CFX_REC_COMMAND, command);
    end
    esb_write_row = esb;
    dec_count = decrements;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
