// ============================================================================
// cfx_tx_frame.v : frame headers, payload rows and MAC transmit
// ============================================================================
`include "cfx_defs.vh"
`include "cfx_tx.vh"

module cfx_tx_frame #(
    parameter MAX_PAYLOAD = 2112
) (
    input wire clk,
    input wire rst,

    input wire [23:0] cfg_port_id,

    // ---- Frame records and their buffer state -----------------------------------
    input  wire                  s_record_valid,
    output wire                  s_record_ready,
    input  wire [`CFX_TXF_W-1:0] s_record_data,
    input  wire                  s_done_valid,
    output wire                  s_done_ready,
    input  wire                  s_done_error,

    // ---- Rows reserved by fetch and written by the realigner ----------------------
    input wire        reserve_valid,
    input wire [11:0] reserve_length,
    input wire        row_written,

    // ---- Sequence fields --------------------------------------------------------
    output wire [`CFX_TX_CONTEXT_W-1:0] frame_context,
    input  wire [       `CFX_TXS_W-1:0] frame_static,
    input  wire [                 15:0] frame_first_seq_cnt,
    input  wire [ `CFX_TX_CONTEXTS-1:0] context_drop,
    input  wire [ `CFX_TX_CONTEXTS-1:0] context_hold,

    // ---- Buffer reads -----------------------------------------------------------
    output wire                            m_read_valid,
    input  wire                            m_read_ready,
    output wire [       `CFX_TX_ROW_W-1:0] m_read_row,
    input  wire                            s_read_valid,
    input  wire [       2*`CFX_BEAT_W-1:0] s_read_data,
    output wire [`CFX_TX_FRAME_ROWS_W-1:0] rows_released,

    // ---- Frame results ----------------------------------------------------------
    output wire                         m_sent_valid,
    output wire [`CFX_TX_CONTEXT_W-1:0] m_sent_context,
    output wire [                 11:0] m_sent_length,
    output wire [                 15:0] m_sent_seq_cnt,
    output wire                         m_drop_valid,
    output wire [`CFX_TX_CONTEXT_W-1:0] m_drop_context,
    output wire                         m_drop_error,

    // ---- MAC transmit -----------------------------------------------------------
    output wire         m_tx_valid,
    input  wire         m_tx_ready,
    output wire         m_tx_header,
    output wire [  7:0] m_tx_r_ctl,
    output wire [ 23:0] m_tx_d_id,
    output wire [  7:0] m_tx_cs_ctl,
    output wire [ 23:0] m_tx_s_id,
    output wire [  7:0] m_tx_type,
    output wire [ 23:0] m_tx_f_ctl,
    output wire [  7:0] m_tx_seq_id,
    output wire [  7:0] m_tx_df_ctl,
    output wire [ 15:0] m_tx_seq_cnt,
    output wire [ 15:0] m_tx_ox_id,
    output wire [ 15:0] m_tx_rx_id,
    output wire [ 31:0] m_tx_parameter,
    output wire [ 10:0] m_tx_flags,
    output wire         m_tx_sof_initiate,
    output wire [255:0] m_tx_data,
    output wire [  5:0] m_tx_bytes,
    output wire         m_tx_last,

    output wire busy
);

  localparam BEAT_W = `CFX_BEAT_W;
  localparam ROW_W = `CFX_TX_ROW_W;
  localparam ROWS_W = `CFX_TX_FRAME_ROWS_W;
  localparam CONTEXT_W = `CFX_TX_CONTEXT_W;
  localparam LEN_W = `CFX_LEN_W;
  localparam HDR_W = `CFX_HDR_W;
  localparam FLAGS_W = `CFX_FLAGS_W - 1;

  // ---- Header queue entry ------------------------------------------------------
  localparam ENTRY_LENGTH_LSB = 0;
  localparam ENTRY_CONTEXT_LSB = ENTRY_LENGTH_LSB + LEN_W;
  localparam ENTRY_EMPTY_BIT = ENTRY_CONTEXT_LSB + CONTEXT_W;
  localparam ENTRY_SOF_BIT = ENTRY_EMPTY_BIT + 1;
  localparam ENTRY_FLAGS_LSB = ENTRY_SOF_BIT + 1;
  localparam ENTRY_HDR_LSB = ENTRY_FLAGS_LSB + FLAGS_W;
  localparam ENTRY_W = ENTRY_HDR_LSB + HDR_W;

  // ---- Row queue entry ---------------------------------------------------------
  localparam ROW_BYTES_LSB = 2 * BEAT_W;
  localparam ROW_SINGLE_BIT = ROW_BYTES_LSB + 6;
  localparam ROW_LAST_BIT = ROW_SINGLE_BIT + 1;
  localparam ROW_ENTRY_W = ROW_LAST_BIT + 1;
  localparam ROW_DEPTH = 4;
  localparam ROW_COUNT_W = 3;

  // ---- Lead ---------------------------------------------------------------------
  localparam LEVEL_W = `CFX_TX_ROW_COUNT_W;
  localparam integer LEAD = (MAX_PAYLOAD + 63) / 64 + `CFX_TX_LEAD_MARGIN;
  localparam [LEVEL_W-1:0] LEAD_ROWS = LEAD[LEVEL_W-1:0];

  reg  [      ROW_W-1:0] read_row_reg;
  reg  [      ROW_W-1:0] read_row_next;
  reg  [     ROWS_W-1:0] rows_left_reg;
  reg  [     ROWS_W-1:0] rows_left_next;
  reg                    single_reg;
  reg                    single_next;
  reg  [            5:0] last_bytes_reg;
  reg  [            5:0] last_bytes_next;
  reg                    pending_reg;
  reg                    pending_last_reg;
  reg                    pending_single_reg;
  reg  [            5:0] pending_bytes_reg;
  reg                    payload_phase_reg;
  reg                    payload_phase_next;
  reg                    half_reg;
  reg                    half_next;
  reg                    sent_valid_reg;
  reg  [  CONTEXT_W-1:0] sent_context_reg;
  reg  [      LEN_W-1:0] sent_length_reg;
  reg  [           15:0] sent_seq_cnt_reg;
  reg  [           23:0] f_ctl;
  reg  [      HDR_W-1:0] header;
  reg                    lead_wait_reg;
  reg  [    LEVEL_W-1:0] rows_ready_reg;
  reg  [    LEVEL_W-1:0] rows_reading_reg;

  wire [      LEN_W-1:0] length;
  wire [  CONTEXT_W-1:0] record_context;
  wire                   empty;
  wire                   last;
  wire                   frame_only;
  wire [            3:0] command_flags;
  wire [           23:0] static_f_ctl;
  wire [            1:0] fill;
  wire [      LEN_W-1:0] padded;
  wire [     ROWS_W-1:0] rows;
  wire [            5:0] last_bytes;
  wire                   drop;
  wire                   dispatch;
  wire                   last_read;
  wire                   header_ready;
  wire                   header_valid;
  wire [    ENTRY_W-1:0] entry;
  wire [    ENTRY_W-1:0] head;
  wire                   header_pop;
  wire                   read;
  wire                   row_valid;
  wire                   row_ready;
  wire [ROW_ENTRY_W-1:0] row_entry;
  wire [ROW_ENTRY_W-1:0] row_head;
  wire [ROW_COUNT_W-1:0] row_count;
  wire [            1:0] header_count;
  wire                   row_pop;
  wire                   beat_last;
  wire                   fire;
  wire                   frame_end;
  wire [    FLAGS_W-1:0] flags;
  wire [     ROWS_W-1:0] reserve_rows;
  wire                   lead_met;

  // ---- Dispatch ----------------------------------------------------------------
  // A frame leaves the record queue once its payload is complete in the buffer.
  // A frame whose read failed, and every frame of a stopped or failed
  // sequence, is dropped here with its rows. A read error is reported only
  // for a sequence that was not stopped before. A frame read ahead of its
  // sequence's start waits here for the start answer, which follows the end
  // of every earlier frame of its exchange.
  assign length = s_record_data[`CFX_TXF_LENGTH];
  assign record_context = s_record_data[`CFX_TXF_CONTEXT];
  assign last = s_record_data[`CFX_TXF_LAST];
  assign empty = (length == {LEN_W{1'b0}});
  assign frame_context = record_context;
  assign frame_only = frame_static[`CFX_TXS_FRAME_ONLY];
  assign command_flags = frame_static[`CFX_TXS_FLAGS];
  assign static_f_ctl = frame_static[`CFX_TXS_F_CTL];
  assign fill = 2'd0 - length[1:0];
  assign padded = length + {{(LEN_W - 2) {1'b0}}, fill};
  assign rows = length[LEN_W-1:6] + {{(ROWS_W - 1) {1'b0}}, (length[5:0] != 6'd0)};
  assign last_bytes = (padded[4:0] == 5'd0) ? 6'd32 : {1'b0, padded[4:0]};
  assign drop = (!empty && s_done_error) || context_drop[record_context];

  assign dispatch = s_record_valid && (empty || s_done_valid) && header_ready &&
      ((rows_left_reg == {ROWS_W{1'b0}}) || last_read) && !context_hold[record_context] &&
      (lead_met || drop);
  assign s_record_ready = dispatch;
  assign s_done_ready = dispatch && !empty;

  // ---- Lead ----------------------------------------------------------------------
  // After the record queue has run empty, a frame is sent only once the rows
  // written ahead of the MAC hold a MAX_PAYLOAD frame and a margin, or no
  // reserved row is left to arrive. The rows ahead grow by at most one beat per
  // frame sent, so without the lead a large frame behind small ones would wait
  // for its last rows.
  assign reserve_rows = reserve_length[LEN_W-1:6] +
      {{(ROWS_W - 1) {1'b0}}, (reserve_length[5:0] != 6'd0)};
  assign lead_met = !lead_wait_reg || (rows_ready_reg >= LEAD_ROWS) ||
      (rows_reading_reg == {LEVEL_W{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      lead_wait_reg    <= 1'b1;
      rows_ready_reg   <= {LEVEL_W{1'b0}};
      rows_reading_reg <= {LEVEL_W{1'b0}};
    end else begin
      lead_wait_reg <= !s_record_valid || (lead_wait_reg && !(dispatch && !drop));
      rows_ready_reg <= rows_ready_reg + {{(LEVEL_W - 1) {1'b0}}, row_written} -
          (dispatch ? {{(LEVEL_W - ROWS_W) {1'b0}}, rows} : {LEVEL_W{1'b0}});
      rows_reading_reg <= rows_reading_reg - {{(LEVEL_W - 1) {1'b0}}, row_written} +
          (reserve_valid ? {{(LEVEL_W - ROWS_W) {1'b0}}, reserve_rows} : {LEVEL_W{1'b0}});
    end
  end

  // ---- Header ------------------------------------------------------------------
  always @(*) begin
    if (frame_only) begin
      f_ctl = {static_f_ctl[23:2], fill};
    end else begin
      f_ctl                      = 24'd0;
      f_ctl[`CFX_FCTL_EXCH_CTX]  = 1'b1;
      f_ctl[`CFX_FCTL_FIRST_SEQ] = command_flags[`CFX_TX_FLAG_FIRST_SEQ];
      f_ctl[`CFX_FCTL_LAST_SEQ]  = last && command_flags[`CFX_TX_FLAG_LAST_SEQ];
      f_ctl[`CFX_FCTL_END_SEQ]   = last;
      f_ctl[`CFX_FCTL_SEQ_INIT]  = last && command_flags[`CFX_TX_FLAG_SEQ_INIT];
      f_ctl[`CFX_FCTL_REL_OFF]   = command_flags[`CFX_TX_FLAG_RO];
      f_ctl[`CFX_FCTL_FILL]      = last ? fill : 2'd0;
    end

    header = {HDR_W{1'b0}};
    header[`CFX_HDR_R_CTL] = frame_static[`CFX_TXS_R_CTL];
    header[`CFX_HDR_D_ID] = frame_static[`CFX_TXS_D_ID];
    header[`CFX_HDR_CS_CTL] = frame_only ? frame_static[`CFX_TXS_CS_CTL] : 8'd0;
    header[`CFX_HDR_S_ID] = frame_only ? frame_static[`CFX_TXS_S_ID] : cfg_port_id;
    header[`CFX_HDR_TYPE] = frame_static[`CFX_TXS_TYPE];
    header[`CFX_HDR_F_CTL] = f_ctl;
    header[`CFX_HDR_SEQ_ID] = frame_static[`CFX_TXS_SEQ_ID];
    header[`CFX_HDR_DF_CTL] = frame_static[`CFX_TXS_DF_CTL];
    header[`CFX_HDR_SEQ_CNT]   =
        s_record_data[`CFX_TXF_FIRST] ? frame_first_seq_cnt : s_record_data[`CFX_TXF_SEQ_CNT];
    header[`CFX_HDR_OX_ID] = frame_static[`CFX_TXS_OX_ID];
    header[`CFX_HDR_RX_ID] = frame_static[`CFX_TXS_RX_ID];
    header[`CFX_HDR_PARAMETER] = s_record_data[`CFX_TXF_PARAMETER];
  end

  // decoded F_CTL flags, as on receive
  assign flags = {
    f_ctl[`CFX_FCTL_FILL],
    f_ctl[`CFX_FCTL_ABORT_COND],
    f_ctl[`CFX_FCTL_REL_OFF],
    f_ctl[`CFX_FCTL_SEQ_INIT],
    f_ctl[`CFX_FCTL_END_SEQ],
    f_ctl[`CFX_FCTL_LAST_SEQ],
    f_ctl[`CFX_FCTL_FIRST_SEQ],
    f_ctl[`CFX_FCTL_SEQ_CTX],
    f_ctl[`CFX_FCTL_EXCH_CTX]
  };

  assign entry = {header, flags, s_record_data[`CFX_TXF_FIRST], empty, record_context, length};

  cfx_fifo #(
      .DEPTH(2),
      .WIDTH(ENTRY_W)
  ) header_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(dispatch && !drop),
      .s_ready(header_ready),
      .s_data (entry),
      .m_valid(header_valid),
      .m_ready(header_pop),
      .m_data (head),
      .count  (header_count)
  );

  // ---- Row reader ----------------------------------------------------------------
  // A read is made only with room in the row queue for it and the read ahead.
  assign m_read_valid = (rows_left_reg != {ROWS_W{1'b0}}) &&
      ({1'b0, row_count} + {3'b000, pending_reg} < ROW_DEPTH);
  assign m_read_row = read_row_reg;
  assign read = m_read_valid && m_read_ready;
  assign rows_released = ((dispatch && drop) ? rows : {ROWS_W{1'b0}}) +
      {{(ROWS_W - 1) {1'b0}}, read};

  // The next frame is taken in the cycle of the last row read of the one
  // before, because a frame whose last row holds one beat needs every cycle
  // of the buffer port.
  assign last_read = read && (rows_left_reg == {{(ROWS_W - 1) {1'b0}}, 1'b1});

  always @(*) begin
    read_row_next   = read_row_reg;
    rows_left_next  = rows_left_reg;
    single_next     = single_reg;
    last_bytes_next = last_bytes_reg;

    if (read) begin
      read_row_next  = read_row_reg + 1'b1;
      rows_left_next = rows_left_reg - 1'b1;
    end

    if (dispatch && drop) begin
      read_row_next = read_row_reg + {{(ROW_W - ROWS_W) {1'b0}}, rows} +
          {{(ROW_W - 1) {1'b0}}, read};
    end else if (dispatch) begin
      rows_left_next  = rows;
      single_next     = (length[5:0] != 6'd0) && (length[5:0] <= 6'd32);
      last_bytes_next = last_bytes;
    end
  end

  assign row_entry = {pending_last_reg, pending_single_reg, pending_bytes_reg, s_read_data};

  cfx_fifo #(
      .DEPTH(ROW_DEPTH),
      .WIDTH(ROW_ENTRY_W)
  ) row_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_read_valid),
      .s_ready(row_ready),
      .s_data (row_entry),
      .m_valid(row_valid),
      .m_ready(row_pop),
      .m_data (row_head),
      .count  (row_count)
  );

  // ---- MAC transmit ----------------------------------------------------------------
  assign beat_last = row_head[ROW_LAST_BIT] && (half_reg || row_head[ROW_SINGLE_BIT]);
  assign fire = m_tx_valid && m_tx_ready;
  assign row_pop = fire && payload_phase_reg && (half_reg || row_head[ROW_SINGLE_BIT]);
  assign frame_end = fire && (payload_phase_reg ? beat_last : head[ENTRY_EMPTY_BIT]);
  assign header_pop = frame_end;

  always @(*) begin
    payload_phase_next = payload_phase_reg;
    half_next          = half_reg;
    if (fire && !payload_phase_reg && !head[ENTRY_EMPTY_BIT]) begin
      payload_phase_next = 1'b1;
    end
    if (fire && payload_phase_reg) begin
      half_next = !(half_reg || row_head[ROW_SINGLE_BIT]);
      if (beat_last) begin
        payload_phase_next = 1'b0;
      end
    end
  end

  // A header waits for the first row of its payload, so that a frame that
  // follows an idle MAC stream has no idle cycle after its header.
  assign m_tx_valid = payload_phase_reg ? row_valid :
      (header_valid && (head[ENTRY_EMPTY_BIT] || row_valid));
  assign m_tx_header = !payload_phase_reg;
  assign m_tx_r_ctl = head[ENTRY_HDR_LSB+184+:8];
  assign m_tx_d_id = head[ENTRY_HDR_LSB+160+:24];
  assign m_tx_cs_ctl = head[ENTRY_HDR_LSB+152+:8];
  assign m_tx_s_id = head[ENTRY_HDR_LSB+128+:24];
  assign m_tx_type = head[ENTRY_HDR_LSB+120+:8];
  assign m_tx_f_ctl = head[ENTRY_HDR_LSB+96+:24];
  assign m_tx_seq_id = head[ENTRY_HDR_LSB+88+:8];
  assign m_tx_df_ctl = head[ENTRY_HDR_LSB+80+:8];
  assign m_tx_seq_cnt = head[ENTRY_HDR_LSB+64+:16];
  assign m_tx_ox_id = head[ENTRY_HDR_LSB+48+:16];
  assign m_tx_rx_id = head[ENTRY_HDR_LSB+32+:16];
  assign m_tx_parameter = head[ENTRY_HDR_LSB+:32];
  assign m_tx_flags = head[ENTRY_FLAGS_LSB+:FLAGS_W];
  assign m_tx_sof_initiate = head[ENTRY_SOF_BIT];
  assign m_tx_data = !payload_phase_reg ? {BEAT_W{1'b0}} :
      (half_reg ? row_head[BEAT_W+:BEAT_W] : row_head[0+:BEAT_W]);
  assign m_tx_bytes = !payload_phase_reg ? 6'd0 : (beat_last ? row_head[ROW_BYTES_LSB+:6] : 6'd32);
  assign m_tx_last = payload_phase_reg ? beat_last : head[ENTRY_EMPTY_BIT];

  // ---- Registers -------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      read_row_reg      <= {ROW_W{1'b0}};
      rows_left_reg     <= {ROWS_W{1'b0}};
      pending_reg       <= 1'b0;
      payload_phase_reg <= 1'b0;
      half_reg          <= 1'b0;
      sent_valid_reg    <= 1'b0;
    end else begin
      read_row_reg      <= read_row_next;
      rows_left_reg     <= rows_left_next;
      pending_reg       <= read;
      payload_phase_reg <= payload_phase_next;
      half_reg          <= half_next;
      sent_valid_reg    <= frame_end;
    end
  end

  always @(posedge clk) begin
    single_reg     <= single_next;
    last_bytes_reg <= last_bytes_next;
    if (read) begin
      pending_last_reg   <= (rows_left_reg == {{(ROWS_W - 1) {1'b0}}, 1'b1});
      pending_single_reg <= (rows_left_reg == {{(ROWS_W - 1) {1'b0}}, 1'b1}) && single_reg;
      pending_bytes_reg  <= last_bytes_reg;
    end
    if (frame_end) begin
      sent_context_reg <= head[ENTRY_CONTEXT_LSB+:CONTEXT_W];
      sent_length_reg  <= head[ENTRY_LENGTH_LSB+:LEN_W];
      sent_seq_cnt_reg <= head[ENTRY_HDR_LSB+64+:16];
    end
  end

  // ---- Frame results ---------------------------------------------------------------
  assign m_sent_valid = sent_valid_reg;
  assign m_sent_context = sent_context_reg;
  assign m_sent_length = sent_length_reg;
  assign m_sent_seq_cnt = sent_seq_cnt_reg;
  assign m_drop_valid = dispatch && drop;
  assign m_drop_context = record_context;
  assign m_drop_error = !empty && s_done_error && !context_drop[record_context];

  assign busy = (rows_left_reg != {ROWS_W{1'b0}}) || pending_reg || header_valid || row_valid ||
      sent_valid_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_signals = &{1'b0, row_ready, header_count, static_f_ctl[1:0], padded[11:5]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
