// ============================================================================
// cfx_tracker_issue.v : operation sources and issue arbitration
// ============================================================================
`include "cfx_defs.vh"
`include "cfx_tracker_defs.vh"

// Lookup records and commands are copied field by field into the operation.
/* verilator lint_off UNUSEDSIGNAL */
module cfx_tracker_issue #(
    parameter EXCH_LOG2 = 12
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         init_done,
    input  wire                         advance,
    // received frames
    input  wire                         s_op_valid,
    output wire                         s_op_ready,
    input  wire [      `CFX_RXOP_W-1:0] s_op_data,
    input  wire [       `CFX_LKL_W-1:0] s_op_login,
    input  wire [       `CFX_XLU_W-1:0] s_op_lookup,
    // host commands
    input  wire                         s_host_valid,
    output wire                         s_host_ready,
    input  wire [`CFX_CMD_OPCODE_W-1:0] s_host_opcode,
    input  wire [       `CFX_ESB_W-1:0] s_host_rx_id,
    input  wire [                 31:0] s_host_tag,
    input  wire [      `CFX_BUFD_W-1:0] s_host_bufd,
    // terminations of replaced exchanges
    input  wire                         bg_valid,
    output wire                         bg_ready,
    input  wire [       `CFX_ESB_W-1:0] bg_esb,
    // timer checks from the wheel
    input  wire                         s_check_valid,
    output wire                         s_check_ready,
    input  wire [       `CFX_SSB_W-1:0] s_check_ssb,
    input  wire [`CFX_WHEEL_SLOT_W-1:0] s_check_slot,
    input  wire                         check_second_valid,
    input  wire                         check_first_done,
    input  wire [       `CFX_ESB_W-1:0] check_second_esb,
    // terminations from the reclaim pass
    input  wire                         s_term_valid,
    output wire                         s_term_ready,
    input  wire [       `CFX_ESB_W-1:0] s_term_esb,
    output wire                         check_busy,
    // transmit starts and ends
    input  wire                         s_start_valid,
    output wire                         s_start_ready,
    input  wire [                  3:0] s_start_slot,
    input  wire [       `CFX_ESB_W-1:0] s_start_rx_id,
    input  wire [                 31:0] s_start_tag,
    input  wire                         s_end_valid,
    output wire                         s_end_ready,
    input  wire                         s_end_frame_only,
    input  wire [                 15:0] s_end_rx_id,
    input  wire [                 31:0] s_end_tag,
    input  wire [                  7:0] s_end_opcode,
    input  wire [                  7:0] s_end_status,
    input  wire [                  3:0] s_end_flags,
    input  wire [                  7:0] s_end_seq_id,
    input  wire [                 15:0] s_end_first,
    input  wire [                 15:0] s_end_last,
    input  wire [                 31:0] s_end_bytes,
    input  wire [                 15:0] s_end_ox_id,
    input  wire [                 23:0] s_end_d_id,
    input  wire [      `CFX_SLOT_W-1:0] s_end_login_slot,
    // end passes ahead and the held frame
    input  wire                         end_ahead,
    input  wire                         rx_timer_ahead,
    input  wire                         rx_header_ahead,
    input  wire                         host_timer_ahead,
    input  wire                         held_moves,
    input  wire [       `CFX_ESB_W-1:0] held_esb_index,
    // login parameter read
    output wire                         m_param_rd_valid,
    output wire [      `CFX_SLOT_W-1:0] m_param_rd_slot,
    // issued operation
    output wire                         issue,
    output reg  [       `CFX_OPR_W-1:0] issue_op,
    output wire                         issue_reads_esb,
    output wire                         issue_reads_login,
    output wire [       `CFX_ESB_W-1:0] issue_esb
);

  localparam OPR_W = `CFX_OPR_W;
  localparam RX_BURST = 3;

  reg [1:0] rx_streak_reg;
  wire other_waiting;
  wire pick_rx;
  wire pick_bg;
  wire pick_host;
  wire pick_second;
  wire pick_check;
  wire pick_term;
  wire pick_tx;
  wire rx_header;
  wire [`CFX_XLU_RESULT_W-1:0] rx_result;

  // A close or an abort is issued twice, back to back: the first pass ends
  // the older open sequence (for an abort, takes its highest SEQ_CNT), the
  // second the younger one, and takes the command.
  reg close_pass_reg;
  wire host_close;

  // A timer check is two passes. The first reads the SSB for its owner, the
  // second reads ESB and SSB and decides; one check is between them at a time.
  reg check_busy_reg;
  reg second_pending_reg;
  reg [`CFX_ESB_W-1:0] second_esb_reg;
  reg [`CFX_SSB_W-1:0] check_ssb_reg;
  reg [`CFX_WHEEL_SLOT_W-1:0] check_slot_reg;

  // A header pass waits while the end pass of the frame before it, which
  // moves the sequence pointers of the same exchange, has not reached W, so
  // that its SSB read at E follows the pointers it will find at D.
  wire rx_reads_esb;
  wire rx_wait;

  assign rx_reads_esb = rx_header && s_op_data[`CFX_RXOP_CLASS] != `CFX_CLASS_FIRMWARE &&
                        s_op_login[`CFX_LKL_DROP] == `CFX_DROP_NONE &&
                        s_op_lookup[`CFX_XLU_DROP] == `CFX_DROP_NONE &&
                        (rx_result == `CFX_XLU_HIT || rx_result == `CFX_XLU_BY_RX_ID);
  // A timeout ends a sequence without writing its SSB, so a header pass or
  // host command of the same exchange also waits until the second pass of a
  // check has reached W.
  assign rx_wait = rx_reads_esb && ((end_ahead && held_moves &&
                   held_esb_index == s_op_lookup[`CFX_XLU_ESB]) || rx_header_ahead ||
                   rx_timer_ahead);

  assign host_close = s_host_opcode == `CFX_CMD_CLOSE_EXCHANGE ||
                      s_host_opcode == `CFX_CMD_ABORT_EXCHANGE;

  // An ABTS header pass that reads its exchange follows a pass issued in its
  // place, without taking the record, that works as the first pass of an
  // abort command: the older open sequence's highest SEQ_CNT goes to the ESB.
  reg  abts_first_reg;
  wire abts_first;

  assign abts_first = pick_rx && rx_reads_esb && !abts_first_reg &&
                      s_op_data[`CFX_RXOP_CLASS] == `CFX_CLASS_ABTS &&
                      (s_op_lookup[`CFX_XLU_ESB] >> EXCH_LOG2) == 0;

  // Transmit starts and ends share one source, which comes after host
  // commands. An end goes before a start, so that a start the sequencer
  // sends after an end of its exchange finds that end's row. A request that
  // has waited TX_PATIENCE cycles goes ahead of every source but the second
  // passes of a close or a check, so it is served within a bounded time.
  localparam [3:0] TX_PATIENCE = 4'd8;

  reg  [3:0] tx_wait_reg;
  wire       tx_valid;
  wire       tx_first;
  wire       tx_end_first;
  wire       tx_index_ok;

  assign tx_valid = s_start_valid || s_end_valid;
  assign tx_first = tx_valid && tx_wait_reg == TX_PATIENCE;
  assign tx_end_first = s_end_valid;
  assign tx_index_ok = ((tx_end_first ? s_end_rx_id : {{(16 - `CFX_ESB_W) {1'b0}}, s_start_rx_id}) >>
                        EXCH_LOG2) == 0;

  // Other sources share one issue slot in four under RX traffic: the second
  // pass of a close, the second pass of a check, terminations of replaced
  // exchanges, new checks, host commands, and last the reclaim pass.
  assign other_waiting = bg_valid || s_host_valid || second_pending_reg ||
                         (s_check_valid && !check_busy_reg) || s_term_valid || tx_valid;
  assign pick_rx = s_op_valid && !rx_wait && !close_pass_reg &&
                   !(other_waiting && rx_streak_reg == RX_BURST[1:0]);
  assign pick_second = !pick_rx && !close_pass_reg && second_pending_reg;
  assign pick_bg = !pick_rx && !close_pass_reg && !second_pending_reg && !tx_first && bg_valid;
  assign pick_check = !pick_rx && !close_pass_reg && !second_pending_reg && !tx_first &&
                      !bg_valid && s_check_valid && !check_busy_reg;
  assign pick_host = !pick_rx && (close_pass_reg || (!second_pending_reg && !bg_valid &&
                     !(s_check_valid && !check_busy_reg) && !host_timer_ahead && !tx_first)) &&
                     s_host_valid;
  assign pick_tx = !pick_rx && !close_pass_reg && !second_pending_reg && tx_valid &&
                   (tx_first || (!bg_valid && !(s_check_valid && !check_busy_reg) &&
                    !s_host_valid));
  assign pick_term = !pick_rx && !close_pass_reg && !second_pending_reg && !bg_valid &&
                     !(s_check_valid && !check_busy_reg) && !s_host_valid && !tx_valid &&
                     s_term_valid;
  assign issue = init_done && advance &&
                 (pick_rx || pick_second || pick_bg || pick_check || pick_host || pick_tx ||
                  pick_term);
  assign s_op_ready = init_done && advance && pick_rx && !abts_first;
  assign s_host_ready = init_done && advance && pick_host && (!host_close || close_pass_reg);
  assign bg_ready = init_done && advance && pick_bg;
  assign s_check_ready = init_done && advance && pick_check;
  assign s_term_ready = init_done && advance && pick_term;
  assign s_start_ready = init_done && advance && pick_tx && !tx_end_first;
  assign s_end_ready = init_done && advance && pick_tx && tx_end_first;
  assign check_busy = check_busy_reg;
  assign rx_header = s_op_data[`CFX_RXOP_KIND] == `CFX_OP_HEADER;
  assign rx_result = s_op_lookup[`CFX_XLU_RESULT];

  always @(*) begin
    issue_op = {OPR_W{1'b0}};
    if (pick_rx) begin
      issue_op[`CFX_OPR_KIND] = rx_header ? `CFX_TOP_RX_HEADER : `CFX_TOP_RX_END;
      issue_op[`CFX_OPR_CLASS] = s_op_data[`CFX_RXOP_CLASS];
      issue_op[`CFX_OPR_FLAGS] = s_op_data[`CFX_RXOP_FLAGS];
      issue_op[`CFX_OPR_HDR] = s_op_data[`CFX_RXOP_HDR];
      issue_op[`CFX_OPR_LOGIN] = s_op_login;
      issue_op[`CFX_OPR_LOOKUP] = s_op_lookup;
      issue_op[`CFX_OPR_LENGTH] = s_op_data[`CFX_RXOP_LENGTH];
      issue_op[`CFX_OPR_CRC_GOOD] = s_op_data[`CFX_RXOP_CRC_GOOD];
      issue_op[`CFX_OPR_OVERSIZE] = s_op_data[`CFX_RXOP_OVERSIZE];
      issue_op[`CFX_OPR_ESB] = s_op_lookup[`CFX_XLU_ESB];
      issue_op[`CFX_OPR_INDEX_OK] = (s_op_lookup[`CFX_XLU_ESB] >> EXCH_LOG2) == 0;
      issue_op[`CFX_OPR_FRAME] = s_op_data[`CFX_RXOP_FRAME];
      issue_op[`CFX_OPR_HANDLE] = s_op_data[`CFX_RXOP_HANDLE];
      issue_op[`CFX_OPR_READS_LOGIN] = rx_header &&
                                       s_op_data[`CFX_RXOP_CLASS] != `CFX_CLASS_FIRMWARE &&
                                       s_op_login[`CFX_LKL_DROP] == `CFX_DROP_NONE &&
                                       s_op_lookup[`CFX_XLU_DROP] == `CFX_DROP_NONE &&
                                       (rx_result == `CFX_XLU_OPEN || rx_result == `CFX_XLU_REPLACE);
      issue_op[`CFX_OPR_READS_ESB] = rx_header &&
                                     s_op_data[`CFX_RXOP_CLASS] != `CFX_CLASS_FIRMWARE &&
                                     s_op_login[`CFX_LKL_DROP] == `CFX_DROP_NONE &&
                                     s_op_lookup[`CFX_XLU_DROP] == `CFX_DROP_NONE &&
                                     (rx_result == `CFX_XLU_HIT || rx_result == `CFX_XLU_BY_RX_ID) &&
                                     issue_op[`CFX_OPR_INDEX_OK];
    end else if (pick_second) begin
      issue_op[`CFX_OPR_KIND]        = `CFX_TOP_TIMER;
      issue_op[`CFX_OPR_ESB]         = second_esb_reg;
      issue_op[`CFX_OPR_INDEX_OK]    = (second_esb_reg >> EXCH_LOG2) == 0;
      issue_op[`CFX_OPR_FRAME]       = `CFX_MON_NO_FRAME;
      issue_op[`CFX_OPR_READS_ESB]   = (second_esb_reg >> EXCH_LOG2) == 0;
      issue_op[`CFX_OPR_CHECK_SSB]   = check_ssb_reg;
      issue_op[`CFX_OPR_CHECK_SLOT]  = check_slot_reg;
      issue_op[`CFX_OPR_SECOND_PASS] = 1'b1;
    end else if (pick_bg) begin
      issue_op[`CFX_OPR_KIND]      = `CFX_TOP_TERMINATE;
      issue_op[`CFX_OPR_ESB]       = bg_esb;
      issue_op[`CFX_OPR_INDEX_OK]  = 1'b1;
      issue_op[`CFX_OPR_FRAME]     = `CFX_MON_NO_FRAME;
      issue_op[`CFX_OPR_READS_ESB] = 1'b1;
    end else if (pick_check) begin
      issue_op[`CFX_OPR_KIND]       = `CFX_TOP_TIMER;
      issue_op[`CFX_OPR_INDEX_OK]   = 1'b1;
      issue_op[`CFX_OPR_FRAME]      = `CFX_MON_NO_FRAME;
      issue_op[`CFX_OPR_CHECK_SSB]  = s_check_ssb;
      issue_op[`CFX_OPR_CHECK_SLOT] = s_check_slot;
    end else if (pick_tx) begin
      issue_op[`CFX_OPR_KIND]     = tx_end_first ? `CFX_TOP_TX_END : `CFX_TOP_TX_START;
      issue_op[`CFX_OPR_ESB]      = tx_end_first ? s_end_rx_id[`CFX_ESB_W-1:0] : s_start_rx_id;
      issue_op[`CFX_OPR_INDEX_OK] = tx_index_ok;
      issue_op[`CFX_OPR_FRAME]    = `CFX_MON_NO_FRAME;
      if (tx_end_first) begin
        issue_op[`CFX_OPR_OPCODE]        = s_end_opcode;
        issue_op[`CFX_OPR_TAG]           = s_end_tag;
        issue_op[`CFX_OPR_READS_ESB]     = tx_index_ok && !s_end_frame_only;
        issue_op[`CFX_OPR_TX_FRAME_ONLY] = s_end_frame_only;
        issue_op[`CFX_OPR_TX_STATUS]     = s_end_status;
        issue_op[`CFX_OPR_TX_FLAGS]      = s_end_flags;
        issue_op[`CFX_OPR_TX_SEQ_ID]     = s_end_seq_id;
        issue_op[`CFX_OPR_TX_FIRST]      = s_end_first;
        issue_op[`CFX_OPR_TX_LAST]       = s_end_last;
        issue_op[`CFX_OPR_TX_BYTES]      = s_end_bytes;
        issue_op[`CFX_OPR_TX_OX_ID]      = s_end_ox_id;
        issue_op[`CFX_OPR_TX_D_ID]       = s_end_d_id;
        issue_op[`CFX_OPR_TX_LOGIN]      = s_end_login_slot;
        issue_op[`CFX_OPR_TX_RX_ID]      = s_end_rx_id;
      end else begin
        issue_op[`CFX_OPR_OPCODE]    = `CFX_CMD_SEND_SEQUENCE;
        issue_op[`CFX_OPR_TAG]       = s_start_tag;
        issue_op[`CFX_OPR_READS_ESB] = tx_index_ok;
        issue_op[`CFX_OPR_TX_SLOT]   = s_start_slot;
      end
    end else if (pick_term) begin
      issue_op[`CFX_OPR_KIND]       = `CFX_TOP_TERMINATE;
      issue_op[`CFX_OPR_ESB]        = s_term_esb;
      issue_op[`CFX_OPR_INDEX_OK]   = (s_term_esb >> EXCH_LOG2) == 0;
      issue_op[`CFX_OPR_FRAME]      = `CFX_MON_NO_FRAME;
      issue_op[`CFX_OPR_READS_ESB]  = (s_term_esb >> EXCH_LOG2) == 0;
      issue_op[`CFX_OPR_STALE_ONLY] = 1'b1;
    end else begin
      issue_op[`CFX_OPR_KIND]        = `CFX_TOP_HOST;
      issue_op[`CFX_OPR_OPCODE]      = s_host_opcode;
      issue_op[`CFX_OPR_TAG]         = s_host_tag;
      issue_op[`CFX_OPR_BUFD]        = s_host_bufd;
      issue_op[`CFX_OPR_ESB]         = s_host_rx_id;
      issue_op[`CFX_OPR_INDEX_OK]    = (s_host_rx_id >> EXCH_LOG2) == 0;
      issue_op[`CFX_OPR_FRAME]       = `CFX_MON_NO_FRAME;
      issue_op[`CFX_OPR_READS_ESB]   = (s_host_rx_id >> EXCH_LOG2) == 0;
      issue_op[`CFX_OPR_CLOSE_FIRST] = host_close && !close_pass_reg;
    end

    if (abts_first) begin
      issue_op                       = {OPR_W{1'b0}};
      issue_op[`CFX_OPR_KIND]        = `CFX_TOP_HOST;
      issue_op[`CFX_OPR_OPCODE]      = `CFX_CMD_ABORT_EXCHANGE;
      issue_op[`CFX_OPR_ESB]         = s_op_lookup[`CFX_XLU_ESB];
      issue_op[`CFX_OPR_INDEX_OK]    = 1'b1;
      issue_op[`CFX_OPR_FRAME]       = `CFX_MON_NO_FRAME;
      issue_op[`CFX_OPR_READS_ESB]   = 1'b1;
      issue_op[`CFX_OPR_CLOSE_FIRST] = 1'b1;
    end
  end

  assign issue_reads_esb   = issue && issue_op[`CFX_OPR_READS_ESB];
  assign issue_reads_login = issue && issue_op[`CFX_OPR_READS_LOGIN];
  assign issue_esb         = issue_op[`CFX_OPR_ESB];
  assign m_param_rd_valid  = issue_reads_login;
  assign m_param_rd_slot   = s_op_login[`CFX_LKL_SLOT];
  always @(posedge clk) begin
    if (rst) begin
      check_busy_reg     <= 1'b0;
      second_pending_reg <= 1'b0;
    end else begin
      if (issue && pick_check) begin
        check_busy_reg <= 1'b1;
        check_ssb_reg  <= s_check_ssb;
        check_slot_reg <= s_check_slot;
      end
      if (check_first_done) begin
        second_pending_reg <= check_second_valid;
        second_esb_reg     <= check_second_esb;
        if (!check_second_valid) check_busy_reg <= 1'b0;
      end
      if (issue && pick_second) begin
        second_pending_reg <= 1'b0;
        check_busy_reg     <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tx_wait_reg <= 4'd0;
    end else begin
      if (issue && pick_tx) begin
        tx_wait_reg <= 4'd0;
      end else if (tx_valid && tx_wait_reg != TX_PATIENCE) begin
        tx_wait_reg <= tx_wait_reg + 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) close_pass_reg <= 1'b0;
    else if (issue && pick_host) close_pass_reg <= host_close && !close_pass_reg;
  end

  always @(posedge clk) begin
    if (rst) abts_first_reg <= 1'b0;
    else if (issue && pick_rx) abts_first_reg <= abts_first;
  end

  always @(posedge clk) begin
    if (rst) rx_streak_reg <= 2'd0;
    else if (issue) begin
      if (!pick_rx) rx_streak_reg <= 2'd0;
      else if (rx_streak_reg != RX_BURST[1:0]) rx_streak_reg <= rx_streak_reg + 2'd1;
      else rx_streak_reg <= other_waiting ? rx_streak_reg : 2'd0;
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
