// ============================================================================
// cfx_tracker_transmit.v : transmit start, end and stop decisions
// ============================================================================
`include "cfx_defs.vh"
`include "cfx_tracker_defs.vh"

// Rows and operation records are read field by field.
/* verilator lint_off UNUSEDSIGNAL */
module cfx_tracker_transmit (
    input  wire                                  clk,
    input  wire                                  rst,
    input  wire                                  load,
    // operation
    input  wire [                `CFX_TOP_W-1:0] op_kind,
    input  wire [                `CFX_OPR_W-1:0] op_record,
    input  wire [         `CFX_CMD_OPCODE_W-1:0] op_opcode,
    input  wire [                          31:0] op_tag,
    input  wire                                  op_index_ok,
    input  wire [                `CFX_ESB_W-1:0] op_esb_index,
    input  wire                                  op_close_first,
    // operands
    input  wire [            `CFX_ESB_ROW_W-1:0] esb_row,
    input  wire [            `CFX_ESB_ROW_W-1:0] held_esb,
    // decision of the other operations, for the stop
    input  wire [                `CFX_ESB_W-1:0] decided_esb_index,
    input  wire [            `CFX_ESB_ROW_W-1:0] decided_esb_row,
    // result of a start or an end
    output reg                                   esb_we,
    output reg  [            `CFX_ESB_ROW_W-1:0] esb_write_row,
    output reg  [            `CFX_REC_COUNT-1:0] rec_valid,
    output reg  [`CFX_REC_COUNT*`CFX_PLOP_W-1:0] rec_data,
    output reg                                   delete_valid,
    // start answer
    output reg                                   m_started_valid,
    output reg  [                           3:0] m_started_slot,
    output reg                                   m_started_ok,
    output reg  [                           7:0] m_started_seq_id,
    output reg  [                          15:0] m_started_seq_cnt,
    output reg  [                          15:0] m_started_ox_id,
    output reg  [                          23:0] m_started_d_id,
    output reg  [                          11:0] m_started_frame_size,
    output reg  [               `CFX_SLOT_W-1:0] m_started_login_slot,
    output reg  [                           7:0] m_started_concurrent,
    // stop of the exchange's transmit sequence
    output reg                                   m_stop_valid,
    output reg  [                `CFX_ESB_W-1:0] m_stop_rx_id,
    output reg  [                           7:0] m_stop_seq_id,
    output wire                                  busy
);

  // ---- Working state ---------------------------------------------------------------
  reg [`CFX_ESB_ROW_W-1:0] esb;
  reg [    `CFX_CPL_W-1:0] base;
  reg [    `CFX_CPL_W-1:0] entry;
  reg [    `CFX_CPL_W-1:0] done;
  reg [               7:0] refusal;
  reg [               7:0] status;
  reg [               3:0] flags;
  reg                      sent;
  reg                      ends_exchange;
  reg [`CFX_ESB_ROW_W-1:0] row_before;
  reg                      started_ok;
  reg [               7:0] started_seq_id;
  reg [              15:0] started_seq_cnt;
  reg                      stop_valid;
  reg [    `CFX_ESB_W-1:0] stop_esb;
  reg [               7:0] stop_seq_id;
  reg [     `CFX_SQ_W-1:0] receive_slot0;
  reg [     `CFX_SQ_W-1:0] receive_slot1;
  reg                      receive_open;

  function automatic [`CFX_PLOP_W-1:0] event_record;
    input [`CFX_CPL_W-1:0] completion;
    begin
      event_record                  = {`CFX_PLOP_W{1'b0}};
      event_record[`CFX_PLOP_KIND]  = `CFX_PL_EVENT;
      event_record[`CFX_PLOP_EVENT] = completion;
    end
  endfunction

  // ---- Start and end ---------------------------------------------------------------
  always @(*) begin
    esb = esb_row;
    esb_we = 1'b0;
    rec_valid = {`CFX_REC_COUNT{1'b0}};
    rec_data = {(`CFX_REC_COUNT * `CFX_PLOP_W) {1'b0}};
    delete_valid = 1'b0;
    refusal = 8'd0;
    entry = {`CFX_CPL_W{1'b0}};
    done = {`CFX_CPL_W{1'b0}};
    status = op_record[`CFX_OPR_TX_STATUS];
    flags = op_record[`CFX_OPR_TX_FLAGS];
    sent = status == 8'd0;
    ends_exchange = 1'b0;

    base = {`CFX_CPL_W{1'b0}};
    base[`CFX_CPL_RX_ID] = {4'd0, op_esb_index};
    base[`CFX_CPL_OX_ID] = esb_row[`CFX_ESB_OX_ID];
    base[`CFX_CPL_S_ID] = esb_row[`CFX_ESB_S_ID];
    base[`CFX_CPL_LOGIN_SLOT] = {7'd0, esb_row[`CFX_ESB_SLOT]};

    started_ok = 1'b0;
    started_seq_id = esb_row[`CFX_ESB_TX_SEQ_ID] + 8'd1;
    started_seq_cnt = esb_row[`CFX_ESB_SEQCNT_CI] ? esb_row[`CFX_ESB_NEXT_SEQ_CNT] : 16'd0;

    // The next SEQ_CNT of a continuously increasing exchange is known only
    // when its received sequence has ended, so a start meeting one fails.
    receive_slot0 = esb_row[`CFX_ESB_SLOT0];
    receive_slot1 = esb_row[`CFX_ESB_SLOT1];
    receive_open = receive_slot0[`CFX_SQ_OPEN] || receive_slot1[`CFX_SQ_OPEN];

    if (op_kind == `CFX_TOP_TX_START) begin
      // refusals in order
      if (!op_index_ok || !esb_row[`CFX_ESB_VALID]) refusal = `CFX_CMDERR_RX_ID;
      else if (esb_row[`CFX_ESB_STATE] == `CFX_XS_TERMINATED) refusal = `CFX_CMDERR_TERMINATED;
      else if (esb_row[`CFX_ESB_STATE] != `CFX_XS_OPEN || esb_row[`CFX_ESB_TX_ACTIVE] ||
               (esb_row[`CFX_ESB_SEQCNT_CI] && receive_open))
        refusal = `CFX_CMDERR_STATE;
      else if (!esb_row[`CFX_ESB_TX_INITIATIVE]) refusal = `CFX_CMDERR_INITIATIVE;

      if (refusal == 8'd0) begin
        started_ok              = 1'b1;
        esb[`CFX_ESB_TX_ACTIVE] = 1'b1;
        esb[`CFX_ESB_TX_SEQ_ID] = started_seq_id;
        esb_we                  = 1'b1;
      end else begin
        // An index that names no exchange gives no exchange fields.
        entry = (refusal == `CFX_CMDERR_RX_ID) ? {`CFX_CPL_W{1'b0}} : base;
        entry[`CFX_CPL_RX_ID] = {4'd0, op_esb_index};
        entry[`CFX_CPL_TYPE] = `CFX_CPL_COMMAND_ERROR;
        entry[`CFX_CPL_REASON] = refusal;
        entry[`CFX_CPL_CMD_TAG] = op_tag;
        entry[`CFX_CPL_CMD_OPCODE] = `CFX_CMD_SEND_SEQUENCE;
        rec_valid[`CFX_REC_COMMAND] = 1'b1;
        rec_data[`CFX_REC_COMMAND*`CFX_PLOP_W+:`CFX_PLOP_W] = event_record(entry);
      end
    end

    if (op_kind == `CFX_TOP_TX_END) begin
      if (!op_record[`CFX_OPR_TX_FRAME_ONLY] && op_index_ok && esb_row[`CFX_ESB_VALID]) begin
        esb[`CFX_ESB_TX_ACTIVE] = 1'b0;
        if (sent && flags[`CFX_TX_FLAG_SEQ_INIT]) esb[`CFX_ESB_TX_INITIATIVE] = 1'b0;

        // a last sequence sent ends the exchange as a received one does
        ends_exchange = sent && flags[`CFX_TX_FLAG_LAST_SEQ] &&
                        esb_row[`CFX_ESB_STATE] == `CFX_XS_OPEN;
        if (ends_exchange) begin
          esb[`CFX_ESB_STATE] = `CFX_XS_ENDED;
          delete_valid = 1'b1;
        end
        // The ESB's next SEQ_CNT then counts for an open received sequence
        // until one of its frames reaches it. A start fails while a received
        // sequence is open, so no sequence meets a second transmit end.
        if (esb_row[`CFX_ESB_SEQCNT_CI]) begin
          esb[`CFX_ESB_NEXT_SEQ_CNT] = op_record[`CFX_OPR_TX_LAST] + 16'd1;
          if (receive_slot0[`CFX_SQ_OPEN]) begin
            receive_slot0[`CFX_SQ_BEHIND] = 1'b1;
            receive_slot0[`CFX_SQ_TX_SET] = 1'b1;
            esb[`CFX_ESB_SLOT0] = receive_slot0;
          end
          if (receive_slot1[`CFX_SQ_OPEN]) begin
            receive_slot1[`CFX_SQ_BEHIND] = 1'b1;
            receive_slot1[`CFX_SQ_TX_SET] = 1'b1;
            esb[`CFX_ESB_SLOT1] = receive_slot1;
          end
        end

        // The abort or terminate that found the sequence active reports now.
        if (esb_row[`CFX_ESB_TX_WAIT]) begin
          esb[`CFX_ESB_TX_WAIT] = 1'b0;
          entry = base;
          entry[`CFX_CPL_TYPE] = (esb_row[`CFX_ESB_STATE] == `CFX_XS_TERMINATED) ?
                                 `CFX_CPL_TERMINATED : `CFX_CPL_ABORTED;
          entry[`CFX_CPL_FLAG_SEQ_ID_VALID] = esb_row[`CFX_ESB_DELIV_VALID];
          entry[`CFX_CPL_SEQ_ID] = esb_row[`CFX_ESB_DELIV_SEQ_ID];
          entry[`CFX_CPL_SEQ_CNT_FIRST] = esb_row[`CFX_ESB_DELIV_NEXT];
          entry[`CFX_CPL_SEQ_CNT_LAST] = esb_row[`CFX_ESB_HIGH_SEQ_CNT];
          rec_valid[`CFX_REC_EXCHANGE] = 1'b1;
          rec_data[`CFX_REC_EXCHANGE*`CFX_PLOP_W+:`CFX_PLOP_W] = event_record(entry);
        end
        esb_we = 1'b1;
      end

      done = {`CFX_CPL_W{1'b0}};
      done[`CFX_CPL_TYPE] = `CFX_CPL_TX_DONE;
      done[`CFX_CPL_REASON] = status;
      done[`CFX_CPL_FLAG_LAST_SEQ] = sent && flags[`CFX_TX_FLAG_LAST_SEQ];
      done[`CFX_CPL_FLAG_SEQ_INIT] = sent && flags[`CFX_TX_FLAG_SEQ_INIT];
      done[`CFX_CPL_FLAG_EXCH_ENDED] = ends_exchange;
      done[`CFX_CPL_FLAG_SEQ_ID_VALID] = 1'b1;
      done[`CFX_CPL_RX_ID] = op_record[`CFX_OPR_TX_RX_ID];
      done[`CFX_CPL_OX_ID] = op_record[`CFX_OPR_TX_OX_ID];
      done[`CFX_CPL_S_ID] = op_record[`CFX_OPR_TX_D_ID];
      done[`CFX_CPL_SEQ_ID] = op_record[`CFX_OPR_TX_SEQ_ID];
      done[`CFX_CPL_SEQ_CNT_FIRST] = op_record[`CFX_OPR_TX_FIRST];
      done[`CFX_CPL_SEQ_CNT_LAST] = op_record[`CFX_OPR_TX_LAST];
      done[`CFX_CPL_BYTES] = op_record[`CFX_OPR_TX_BYTES];
      done[`CFX_CPL_LOGIN_SLOT] = op_record[`CFX_OPR_TX_FRAME_ONLY] ?
                                  16'd0 : {7'd0, op_record[`CFX_OPR_TX_LOGIN]};
      done[`CFX_CPL_CMD_TAG] = op_tag;
      done[`CFX_CPL_CMD_OPCODE] = op_opcode;
      rec_valid[`CFX_REC_RESULT] = 1'b1;
      rec_data[`CFX_REC_RESULT*`CFX_PLOP_W+:`CFX_PLOP_W] = event_record(done);
    end

    esb_write_row = esb;
  end

  // ---- Stop ------------------------------------------------------------------------
  // An abort or a terminate that found the sequence active has set TX_WAIT,
  // and a close that found it fails and only stops the sequence. The stop
  // names the active sequence, so that a late stop leaves the next one alone.
  always @(*) begin
    row_before = (op_kind == `CFX_TOP_RX_END) ? held_esb : esb_row;
    stop_esb = decided_esb_index;
    stop_seq_id = row_before[`CFX_ESB_TX_SEQ_ID];
    stop_valid = row_before[`CFX_ESB_VALID] && row_before[`CFX_ESB_TX_ACTIVE] &&
                 !row_before[`CFX_ESB_TX_WAIT] && decided_esb_row[`CFX_ESB_TX_WAIT];
    if (op_kind == `CFX_TOP_HOST && op_opcode == `CFX_CMD_CLOSE_EXCHANGE && !op_close_first) begin
      stop_esb   = op_esb_index;
      stop_valid = op_index_ok && esb_row[`CFX_ESB_VALID] && esb_row[`CFX_ESB_TX_ACTIVE];
    end
  end

  // ---- Answer and stop registers ---------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      m_started_valid <= 1'b0;
      m_stop_valid    <= 1'b0;
    end else begin
      m_started_valid <= load && op_kind == `CFX_TOP_TX_START;
      m_stop_valid    <= load && stop_valid;
    end
  end

  always @(posedge clk) begin
    if (load && op_kind == `CFX_TOP_TX_START) begin
      m_started_slot       <= op_record[`CFX_OPR_TX_SLOT];
      m_started_ok         <= started_ok;
      m_started_seq_id     <= started_ok ? started_seq_id : 8'd0;
      m_started_seq_cnt    <= started_ok ? started_seq_cnt : 16'd0;
      m_started_ox_id      <= esb_row[`CFX_ESB_OX_ID];
      m_started_d_id       <= esb_row[`CFX_ESB_S_ID];
      m_started_frame_size <= esb_row[`CFX_ESB_RX_SIZE];
      m_started_login_slot <= esb_row[`CFX_ESB_SLOT];
      m_started_concurrent <= esb_row[`CFX_ESB_CONCURRENT];
    end
    if (load && stop_valid) begin
      m_stop_rx_id  <= stop_esb;
      m_stop_seq_id <= stop_seq_id;
    end
  end

  assign busy = m_started_valid || m_stop_valid;

endmodule
/* verilator lint_on UNUSEDSIGNAL */
