// ============================================================================
// cfx_tx_sched.v : transmit slots, start, stop, frame choice and end
// ============================================================================
`include "cfx_defs.vh"
`include "cfx_tx.vh"

module cfx_tx_sched #(
    parameter MAX_PAYLOAD = 2112
) (
    input wire clk,
    input wire rst,

    // ---- Dispatch from the queue -----------------------------------------------
    output wire                       slot_available,
    input  wire                       s_dispatch_valid,
    output wire                       s_dispatch_ready,
    input  wire [`CFX_TX_ENTRY_W-1:0] s_dispatch_entry,
    input  wire [     `CFX_CMD_W-1:0] s_dispatch_data,
    output wire                       m_retire_valid,
    output wire [`CFX_TX_ENTRY_W-1:0] m_retire_entry,
    output wire                       m_refuse_valid,
    output wire [`CFX_TX_ENTRY_W-1:0] m_refuse_entry,

    // ---- Start operation -------------------------------------------------------
    output wire                      m_start_valid,
    input  wire                      m_start_ready,
    output wire [`CFX_TX_SLOT_W-1:0] m_start_slot,
    output wire [    `CFX_ESB_W-1:0] m_start_rx_id,
    output wire [              31:0] m_start_tag,
    input  wire                      s_started_valid,
    input  wire [`CFX_TX_SLOT_W-1:0] s_started_slot,
    input  wire                      s_started_ok,
    input  wire [               7:0] s_started_seq_id,
    input  wire [              15:0] s_started_seq_cnt,
    input  wire [              15:0] s_started_ox_id,
    input  wire [              23:0] s_started_d_id,
    input  wire [              11:0] s_started_frame_size,
    input  wire [   `CFX_SLOT_W-1:0] s_started_login_slot,
    input  wire [               7:0] s_started_concurrent,

    // ---- Stop ------------------------------------------------------------------
    input wire                  s_stop_valid,
    input wire [`CFX_ESB_W-1:0] s_stop_rx_id,
    input wire [           7:0] s_stop_seq_id,

    // ---- End operation ---------------------------------------------------------
    output wire                        m_end_valid,
    input  wire                        m_end_ready,
    output wire                        m_end_frame_only,
    output wire [      `CFX_ESB_W-1:0] m_end_rx_id,
    output wire [                31:0] m_end_tag,
    output wire [                 7:0] m_end_opcode,
    output wire [`CFX_TX_STATUS_W-1:0] m_end_status,
    output wire [                 3:0] m_end_flags,
    output wire [                 7:0] m_end_seq_id,
    output wire [                15:0] m_end_first_seq_cnt,
    output wire [                15:0] m_end_last_seq_cnt,
    output wire [                31:0] m_end_bytes,
    output wire [                15:0] m_end_ox_id,
    output wire [                23:0] m_end_d_id,
    output wire [     `CFX_SLOT_W-1:0] m_end_login_slot,

    // ---- Frames to fetch -------------------------------------------------------
    output wire                  m_frame_valid,
    input  wire                  m_frame_ready,
    output wire [`CFX_TXD_W-1:0] m_frame_data,

    // ---- Frame builder ---------------------------------------------------------
    input  wire [`CFX_TX_SLOT_W-1:0] frame_slot,
    output wire [    `CFX_TXS_W-1:0] frame_static,
    output wire [ `CFX_TX_SLOTS-1:0] slot_drop,
    input  wire                      s_sent_valid,
    input  wire [`CFX_TX_SLOT_W-1:0] s_sent_slot,
    input  wire [              11:0] s_sent_length,
    input  wire [              15:0] s_sent_seq_cnt,
    input  wire                      s_drop_valid,
    input  wire [`CFX_TX_SLOT_W-1:0] s_drop_slot,
    input  wire                      s_drop_error,

    output wire [`CFX_TX_SLOT_W:0] active_count,
    output wire                    busy
);

  localparam SLOTS = `CFX_TX_SLOTS;
  localparam SLOT_W = `CFX_TX_SLOT_W;
  localparam ENTRY_W = `CFX_TX_ENTRY_W;
  localparam TXS_W = `CFX_TXS_W;
  localparam INFLIGHT_W = `CFX_TX_INFLIGHT_W;
  localparam LOGIN_W = `CFX_SLOT_W;
  localparam RX_ID_W = `CFX_ESB_W;
  localparam REMAINING_W = 24;
  localparam ADDR_W = `CFX_ADDR_W;
  localparam LEN_W = `CFX_LEN_W;
  localparam FIFO_DEPTH = 4;
  localparam FIFO_COUNT_W = 3;
  localparam [LEN_W-1:0] SEGMENT_MIN = 12'd256;
  localparam [LEN_W-1:0] SEGMENT_MAX = MAX_PAYLOAD;

  localparam RX_ID_LSB = 0;
  localparam OX_ID_LSB = 16;
  localparam SEQ_ID_LSB = 40;
  localparam D_ID_LSB = 112;
  localparam FLAGS_LSB = 144;
  localparam FRAME_ONLY_BIT = 148;

  localparam [1:0] STATE_FREE = 2'd0;
  localparam [1:0] STATE_STARTING = 2'd1;
  localparam [1:0] STATE_RUNNING = 2'd2;
  localparam [1:0] STATE_ENDING = 2'd3;

  // ---- Slot table ------------------------------------------------------------
  reg     [          SLOTS*2-1:0] state_reg;
  reg     [          SLOTS*2-1:0] state_next;
  reg     [            SLOTS-1:0] asked_reg;
  reg     [            SLOTS-1:0] asked_next;
  reg     [            SLOTS-1:0] more_reg;
  reg     [            SLOTS-1:0] more_next;
  reg     [            SLOTS-1:0] stop_reg;
  reg     [            SLOTS-1:0] stop_next;
  reg     [            SLOTS-1:0] stop_wait_reg;
  reg     [            SLOTS-1:0] stop_wait_next;
  reg     [          SLOTS*8-1:0] stop_seq_id_reg;
  reg     [          SLOTS*8-1:0] stop_seq_id_next;
  reg     [            SLOTS-1:0] failed_reg;
  reg     [            SLOTS-1:0] failed_next;
  reg     [            SLOTS-1:0] dropped_reg;
  reg     [            SLOTS-1:0] dropped_next;
  reg     [            SLOTS-1:0] sending_reg;
  reg     [            SLOTS-1:0] sending_next;
  reg     [            SLOTS-1:0] fresh_reg;
  reg     [            SLOTS-1:0] fresh_next;
  reg     [            SLOTS-1:0] login_valid_reg;
  reg     [            SLOTS-1:0] login_valid_next;
  reg     [      SLOTS*SLOTS-1:0] same_login_reg;
  reg     [      SLOTS*SLOTS-1:0] same_login_next;
  reg     [            SLOTS-1:0] concurrency_ok_reg;
  reg     [            SLOTS-1:0] concurrency_ok_next;
  reg     [ SLOTS*INFLIGHT_W-1:0] inflight_reg;
  reg     [ SLOTS*INFLIGHT_W-1:0] inflight_next;
  reg     [    SLOTS*ENTRY_W-1:0] entry_reg;
  reg     [    SLOTS*ENTRY_W-1:0] entry_next;
  reg     [      SLOTS*TXS_W-1:0] static_reg;
  reg     [      SLOTS*TXS_W-1:0] static_next;
  reg     [         SLOTS*32-1:0] tag_reg;
  reg     [         SLOTS*32-1:0] tag_next;
  reg     [SLOTS*REMAINING_W-1:0] remaining_reg;
  reg     [SLOTS*REMAINING_W-1:0] remaining_next;
  reg     [     SLOTS*ADDR_W-1:0] addr_reg;
  reg     [     SLOTS*ADDR_W-1:0] addr_next;
  reg     [         SLOTS*16-1:0] seq_cnt_reg;
  reg     [         SLOTS*16-1:0] seq_cnt_next;
  reg     [         SLOTS*16-1:0] first_seq_cnt_reg;
  reg     [         SLOTS*16-1:0] first_seq_cnt_next;
  reg     [         SLOTS*16-1:0] last_seq_cnt_reg;
  reg     [         SLOTS*16-1:0] last_seq_cnt_next;
  reg     [         SLOTS*32-1:0] parameter_reg;
  reg     [         SLOTS*32-1:0] parameter_next;
  reg     [      SLOTS*LEN_W-1:0] segment_reg;
  reg     [      SLOTS*LEN_W-1:0] segment_next;
  reg     [    SLOTS*LOGIN_W-1:0] login_reg;
  reg     [    SLOTS*LOGIN_W-1:0] login_next;
  reg     [          SLOTS*8-1:0] limit_reg;
  reg     [          SLOTS*8-1:0] limit_next;
  reg     [         SLOTS*32-1:0] bytes_reg;
  reg     [         SLOTS*32-1:0] bytes_next;

  // ---- Start and stop registers ----------------------------------------------
  reg                             start_valid_reg;
  reg                             start_valid_next;
  reg     [           SLOT_W-1:0] start_slot_reg;
  reg     [           SLOT_W-1:0] start_slot_next;
  reg     [          RX_ID_W-1:0] start_rx_id_reg;
  reg     [          RX_ID_W-1:0] start_rx_id_next;
  reg     [                 31:0] start_tag_reg;
  reg     [                 31:0] start_tag_next;
  reg                             stop_valid_reg;
  reg     [          RX_ID_W-1:0] stop_rx_id_reg;
  reg     [                  7:0] stop_seq_reg;

  // ---- Frame choice pipeline -------------------------------------------------
  reg     [           SLOT_W-1:0] pointer_reg;
  reg     [           SLOT_W-1:0] pointer_next;
  reg                             load_valid_reg;
  reg                             load_valid_next;
  reg     [           SLOT_W-1:0] load_slot_reg;
  reg     [           SLOT_W-1:0] load_slot_next;
  reg                             compute_valid_reg;
  reg     [           SLOT_W-1:0] compute_slot_reg;
  reg     [      REMAINING_W-1:0] compute_remaining_reg;
  reg     [            LEN_W-1:0] compute_segment_reg;
  reg     [           ADDR_W-1:0] compute_addr_reg;
  reg     [                 15:0] compute_seq_cnt_reg;
  reg     [                 31:0] compute_parameter_reg;
  reg                             compute_fresh_reg;
  reg                             compute_last_reg;
  reg                             compute_relative_reg;

  // ---- End register ----------------------------------------------------------
  reg                             end_valid_reg;
  reg                             end_valid_next;
  reg     [           SLOT_W-1:0] end_slot_reg;
  reg     [           SLOT_W-1:0] end_slot_next;
  reg                             end_frame_only_reg;
  reg     [          RX_ID_W-1:0] end_rx_id_reg;
  reg     [                 31:0] end_tag_reg;
  reg     [                  7:0] end_status_reg;
  reg     [                  3:0] end_flags_reg;
  reg     [                  7:0] end_seq_id_reg;
  reg     [                 15:0] end_first_seq_cnt_reg;
  reg     [                 15:0] end_last_seq_cnt_reg;
  reg     [                 31:0] end_bytes_reg;
  reg     [                 15:0] end_ox_id_reg;
  reg     [                 23:0] end_d_id_reg;
  reg     [          LOGIN_W-1:0] end_login_reg;

  reg     [             SLOT_W:0] active_count_reg;
  reg     [             SLOT_W:0] active_count_next;

  // ---- Working values --------------------------------------------------------
  reg     [            SLOTS-1:0] slot_free;
  reg                             free_any;
  reg     [           SLOT_W-1:0] free_slot;
  reg     [            SLOTS-1:0] eligible;
  reg     [            SLOTS-1:0] eligible_high;
  reg                             pick_found;
  reg     [           SLOT_W-1:0] pick_slot;
  reg     [            SLOTS-1:0] end_ready;
  reg                             end_found;
  reg     [           SLOT_W-1:0] end_pick;
  reg     [            SLOTS-1:0] stop_match;
  reg     [            SLOTS-1:0] stop_early;
  reg     [            SLOTS-1:0] login_match;
  reg     [             SLOT_W:0] login_sending;
  reg     [                  7:0] login_limit;
  reg     [                  7:0] end_status;
  reg     [            TXS_W-1:0] dispatch_static;
  reg     [            LEN_W-1:0] started_segment;
  integer                         i;
  integer                         j;

  wire                            dispatch;
  wire                            dispatch_frame_only;
  wire                            start_fire;
  wire                            started_ok;
  wire                            started_refused;
  wire                            end_fire;
  wire                            pick;
  wire                            push;
  wire    [            LEN_W-1:0] frame_length;
  wire                            frame_last;
  wire    [       `CFX_TXD_W-1:0] frame_record;
  wire    [     FIFO_COUNT_W-1:0] fifo_count;
  wire                            fifo_ready;
  wire    [                191:0] header;
  wire    [                  7:0] command_flags;

  // ---- Dispatch ----------------------------------------------------------------
  always @(*) begin
    free_any  = 1'b0;
    free_slot = {SLOT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      slot_free[i] = (state_reg[2*i+:2] == STATE_FREE);
      if (slot_free[i]) begin
        free_any  = 1'b1;
        free_slot = i[SLOT_W-1:0];
      end
    end
  end

  assign slot_available = free_any && !start_valid_reg;
  assign dispatch_frame_only = (s_dispatch_data[`CFX_CMD_OPCODE] == `CFX_CMD_SEND_FRAME);
  assign s_dispatch_ready = !rst && free_any && (dispatch_frame_only || !start_valid_reg);
  assign dispatch = s_dispatch_valid && s_dispatch_ready;
  assign header = s_dispatch_data[`CFX_CMD_FRAME_HEADER];
  assign command_flags = s_dispatch_data[`CFX_CMD_TX_FLAGS];

  // SEND_FRAME header words, word 0 lowest
  always @(*) begin
    dispatch_static = {TXS_W{1'b0}};
    dispatch_static[`CFX_TXS_FRAME_ONLY] = dispatch_frame_only;
    if (dispatch_frame_only) begin
      dispatch_static[`CFX_TXS_R_CTL]  = header[31:24];
      dispatch_static[`CFX_TXS_D_ID]   = header[23:0];
      dispatch_static[`CFX_TXS_CS_CTL] = header[63:56];
      dispatch_static[`CFX_TXS_S_ID]   = header[55:32];
      dispatch_static[`CFX_TXS_TYPE]   = header[95:88];
      dispatch_static[`CFX_TXS_F_CTL]  = header[87:64];
      dispatch_static[`CFX_TXS_SEQ_ID] = header[127:120];
      dispatch_static[`CFX_TXS_DF_CTL] = header[119:112];
      dispatch_static[`CFX_TXS_OX_ID]  = header[159:144];
      dispatch_static[`CFX_TXS_RX_ID]  = header[143:128];
    end else begin
      dispatch_static[`CFX_TXS_FLAGS]  = command_flags[3:0];
      dispatch_static[`CFX_TXS_R_CTL]  = s_dispatch_data[`CFX_CMD_R_CTL];
      dispatch_static[`CFX_TXS_TYPE]   = s_dispatch_data[`CFX_CMD_TYPE];
      dispatch_static[`CFX_TXS_DF_CTL] = s_dispatch_data[`CFX_CMD_DF_CTL];
      dispatch_static[`CFX_TXS_RX_ID]  = s_dispatch_data[`CFX_CMD_RX_ID];
    end
  end

  // ---- Start answer ------------------------------------------------------------
  // The segment is rounded down to whole words and kept at 256 bytes or more,
  // so every frame but the last needs no fill and a sequence always advances.
  always @(*) begin
    started_segment = {s_started_frame_size[LEN_W-1:2], 2'b00};
    if (started_segment < SEGMENT_MIN) begin
      started_segment = SEGMENT_MIN;
    end
    if (started_segment > SEGMENT_MAX) begin
      started_segment = SEGMENT_MAX;
    end
  end

  assign start_fire = m_start_valid && m_start_ready;
  assign started_ok = s_started_valid && s_started_ok;
  assign started_refused = s_started_valid && !s_started_ok;

  // ---- Stop match ----------------------------------------------------------------
  // A stop names the exchange and the SEQ_ID of its sequence, so that a stop
  // sent for an exchange's previous sequence cannot stop the next one. A slot
  // still waiting for its start answer keeps the stop and compares its SEQ_ID
  // with the answer.
  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      stop_match[i] = stop_valid_reg && asked_reg[i] && (state_reg[2*i+:2] == STATE_RUNNING) &&
          (static_reg[i*TXS_W+RX_ID_LSB+:RX_ID_W] == stop_rx_id_reg) &&
          (static_reg[i*TXS_W+SEQ_ID_LSB+:8] == stop_seq_reg);
      stop_early[i] = stop_valid_reg && asked_reg[i] && (state_reg[2*i+:2] == STATE_STARTING) &&
          (static_reg[i*TXS_W+RX_ID_LSB+:RX_ID_W] == stop_rx_id_reg);
    end
  end

  // ---- Concurrent sequences of a login -------------------------------------------
  // Counted from registered flags, so a pick made from them is at least two
  // cycles old. Picks are two cycles apart and mark the slot sending at once.
  // A slot answered in this cycle still has its previous occupant's row, so
  // it waits one more cycle.
  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      login_sending = {(SLOT_W + 1) {1'b0}};
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (same_login_reg[i*SLOTS+j] && sending_reg[j]) begin
          login_sending = login_sending + 1'b1;
        end
      end
      login_limit = limit_reg[8*i+:8];
      if (login_limit == 8'd0) begin
        login_limit = 8'd1;
      end
      concurrency_ok_next[i] = (sending_reg[i] || static_reg[i*TXS_W+FRAME_ONLY_BIT] ||
          ({3'b000, login_sending} < login_limit)) &&
          !(started_ok && (s_started_slot == i[SLOT_W-1:0]));
    end
  end

  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      login_match[i] = login_valid_reg[i] && (login_reg[i*LOGIN_W+:LOGIN_W] == s_started_login_slot);
    end
  end

  // ---- Frame choice ----------------------------------------------------------------
  always @(*) begin
    pick_found = 1'b0;
    pick_slot  = {SLOT_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      eligible[i] = (state_reg[2*i+:2] == STATE_RUNNING) && more_reg[i] && !stop_reg[i] &&
          !failed_reg[i] && concurrency_ok_reg[i] &&
          !(compute_valid_reg && (compute_slot_reg == i[SLOT_W-1:0]));
      eligible_high[i] = eligible[i] && (i[SLOT_W-1:0] >= pointer_reg);
    end
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (eligible[i]) begin
        pick_found = 1'b1;
        pick_slot  = i[SLOT_W-1:0];
      end
    end
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (eligible_high[i]) begin
        pick_slot = i[SLOT_W-1:0];
      end
    end
  end

  assign pick = pick_found && !load_valid_reg &&
      ({1'b0, fifo_count} + {2'b00, compute_valid_reg} < FIFO_DEPTH - 1);

  // ---- Frame computation -------------------------------------------------------------
  assign frame_last = compute_last_reg;
  assign frame_length = frame_last ? compute_remaining_reg[LEN_W-1:0] : compute_segment_reg;
  assign push = compute_valid_reg;

  assign frame_record[`CFX_TXD_SLOT] = compute_slot_reg;
  assign frame_record[`CFX_TXD_FIRST] = compute_fresh_reg;
  assign frame_record[`CFX_TXD_LAST] = frame_last;
  assign frame_record[`CFX_TXD_SEQ_CNT] = compute_seq_cnt_reg;
  assign frame_record[`CFX_TXD_PARAMETER] = compute_parameter_reg;
  assign frame_record[`CFX_TXD_LENGTH] = frame_length;
  assign frame_record[`CFX_TXD_ADDR] = compute_addr_reg;

  cfx_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(`CFX_TXD_W)
  ) frame_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push),
      .s_ready(fifo_ready),
      .s_data (frame_record),
      .m_valid(m_frame_valid),
      .m_ready(m_frame_ready),
      .m_data (m_frame_data),
      .count  (fifo_count)
  );

  // ---- End choice ----------------------------------------------------------------------
  // A slot ends once nothing is left to choose and every frame it has in the
  // pipeline has been sent or dropped.
  always @(*) begin
    end_found = 1'b0;
    end_pick  = {SLOT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      end_ready[i] = (state_reg[2*i+:2] == STATE_RUNNING) &&
          (!more_reg[i] || stop_reg[i] || failed_reg[i]) &&
          (inflight_reg[i*INFLIGHT_W+:INFLIGHT_W] == {INFLIGHT_W{1'b0}}) &&
          !(load_valid_reg && (load_slot_reg == i[SLOT_W-1:0])) &&
          !(compute_valid_reg && (compute_slot_reg == i[SLOT_W-1:0]));
      if (end_ready[i]) begin
        end_found = 1'b1;
        end_pick  = i[SLOT_W-1:0];
      end
    end
  end

  always @(*) begin
    if (failed_reg[end_pick]) begin
      end_status = `CFX_TX_END_READ_ERROR;
    end else if (stop_reg[end_pick] && (more_reg[end_pick] || dropped_reg[end_pick])) begin
      end_status = `CFX_TX_END_STOPPED;
    end else begin
      end_status = `CFX_TX_END_SENT;
    end
  end

  assign end_fire = end_valid_reg && m_end_ready;

  // ---- Slot updates ----------------------------------------------------------------------
  always @(*) begin
    state_next         = state_reg;
    asked_next         = asked_reg;
    more_next          = more_reg;
    stop_next          = stop_reg | stop_match;
    stop_wait_next     = stop_wait_reg | stop_early;
    stop_seq_id_next   = stop_seq_id_reg;
    failed_next        = failed_reg;
    dropped_next       = dropped_reg;
    sending_next       = sending_reg;
    fresh_next         = fresh_reg;
    login_valid_next   = login_valid_reg;
    same_login_next    = same_login_reg;
    inflight_next      = inflight_reg;
    entry_next         = entry_reg;
    static_next        = static_reg;
    tag_next           = tag_reg;
    remaining_next     = remaining_reg;
    addr_next          = addr_reg;
    seq_cnt_next       = seq_cnt_reg;
    first_seq_cnt_next = first_seq_cnt_reg;
    last_seq_cnt_next  = last_seq_cnt_reg;
    parameter_next     = parameter_reg;
    segment_next       = segment_reg;
    login_next         = login_reg;
    limit_next         = limit_reg;
    bytes_next         = bytes_reg;
    active_count_next  = active_count_reg;
    start_valid_next   = start_valid_reg;
    start_slot_next    = start_slot_reg;
    start_rx_id_next   = start_rx_id_reg;
    start_tag_next     = start_tag_reg;
    pointer_next       = pointer_reg;
    load_valid_next    = pick;
    load_slot_next     = pick ? pick_slot : load_slot_reg;
    end_valid_next     = end_valid_reg;
    end_slot_next      = end_slot_reg;

    // new slot
    if (dispatch) begin
      state_next[2*free_slot+:2] = dispatch_frame_only ? STATE_RUNNING : STATE_STARTING;
      asked_next[free_slot] = 1'b0;
      more_next[free_slot] = dispatch_frame_only;
      stop_next[free_slot] = 1'b0;
      stop_wait_next[free_slot] = 1'b0;
      failed_next[free_slot] = 1'b0;
      dropped_next[free_slot] = 1'b0;
      sending_next[free_slot] = 1'b0;
      fresh_next[free_slot] = 1'b1;
      login_valid_next[free_slot] = 1'b0;
      inflight_next[free_slot*INFLIGHT_W+:INFLIGHT_W] = {INFLIGHT_W{1'b0}};
      entry_next[free_slot*ENTRY_W+:ENTRY_W] = s_dispatch_entry;
      static_next[free_slot*TXS_W+:TXS_W] = dispatch_static;
      tag_next[free_slot*32+:32] = s_dispatch_data[`CFX_CMD_TAG];
      remaining_next[free_slot*REMAINING_W+:REMAINING_W] = s_dispatch_data[REMAINING_W+63:64];
      addr_next[free_slot*ADDR_W+:ADDR_W] = s_dispatch_data[`CFX_CMD_TX_ADDR];
      seq_cnt_next[free_slot*16+:16] = header[111:96];
      first_seq_cnt_next[free_slot*16+:16] = header[111:96];
      last_seq_cnt_next[free_slot*16+:16] = header[111:96];
      parameter_next[free_slot*32+:32] =
          dispatch_frame_only ? header[191:160] : s_dispatch_data[`CFX_CMD_PARAMETER];
      segment_next[free_slot*LEN_W+:LEN_W] = SEGMENT_MAX;
      login_next[free_slot*LOGIN_W+:LOGIN_W] = {LOGIN_W{1'b0}};
      limit_next[free_slot*8+:8] = 8'd0;
      bytes_next[free_slot*32+:32] = 32'd0;
      if (!dispatch_frame_only) begin
        start_valid_next = 1'b1;
        start_slot_next  = free_slot;
        start_rx_id_next = s_dispatch_data[RX_ID_W+15:16];
        start_tag_next   = s_dispatch_data[`CFX_CMD_TAG];
      end
    end

    if (start_fire) begin
      start_valid_next           = 1'b0;
      asked_next[start_slot_reg] = 1'b1;
    end

    for (i = 0; i < SLOTS; i = i + 1) begin
      if (stop_early[i]) begin
        stop_seq_id_next[i*8+:8] = stop_seq_reg;
      end
    end

    // start answer
    if (started_ok) begin
      stop_next[s_started_slot] =
          (stop_wait_reg[s_started_slot] &&
           (stop_seq_id_reg[s_started_slot*8+:8] == s_started_seq_id)) ||
          (stop_early[s_started_slot] && (stop_seq_reg == s_started_seq_id));
      state_next[2*s_started_slot+:2] = STATE_RUNNING;
      more_next[s_started_slot] = 1'b1;
      login_valid_next[s_started_slot] = 1'b1;
      static_next[s_started_slot*TXS_W+D_ID_LSB+:24] = s_started_d_id;
      static_next[s_started_slot*TXS_W+OX_ID_LSB+:16] = s_started_ox_id;
      static_next[s_started_slot*TXS_W+SEQ_ID_LSB+:8] = s_started_seq_id;
      seq_cnt_next[s_started_slot*16+:16] = s_started_seq_cnt;
      first_seq_cnt_next[s_started_slot*16+:16] = s_started_seq_cnt;
      last_seq_cnt_next[s_started_slot*16+:16] = s_started_seq_cnt - 1'b1;
      segment_next[s_started_slot*LEN_W+:LEN_W] = started_segment;
      login_next[s_started_slot*LOGIN_W+:LOGIN_W] = s_started_login_slot;
      limit_next[s_started_slot*8+:8] = s_started_concurrent;
      for (i = 0; i < SLOTS; i = i + 1) begin
        same_login_next[s_started_slot*SLOTS+i] =
            login_match[i] && (i[SLOT_W-1:0] != s_started_slot);
        same_login_next[i*SLOTS+{{(32-SLOT_W) {1'b0}}, s_started_slot}] =
            login_match[i] && (i[SLOT_W-1:0] != s_started_slot);
      end
    end
    if (started_refused) begin
      state_next[2*s_started_slot+:2] = STATE_FREE;
      active_count_next = active_count_next - 1'b1;
    end

    // frame choice and computation
    if (pick) begin
      sending_next[pick_slot] = 1'b1;
      pointer_next = pick_slot + 1'b1;
    end
    if (push) begin
      more_next[compute_slot_reg] = !frame_last;
      fresh_next[compute_slot_reg] = 1'b0;
      remaining_next[compute_slot_reg*REMAINING_W+:REMAINING_W] =
          compute_remaining_reg - {{(REMAINING_W - LEN_W) {1'b0}}, frame_length};
      addr_next[compute_slot_reg*ADDR_W+:ADDR_W] =
          compute_addr_reg + {{(ADDR_W - LEN_W) {1'b0}}, frame_length};
      seq_cnt_next[compute_slot_reg*16+:16] = compute_seq_cnt_reg + 1'b1;
      if (compute_relative_reg) begin
        parameter_next[compute_slot_reg*32+:32] =
            compute_parameter_reg + {{(32 - LEN_W) {1'b0}}, frame_length};
      end
    end

    // frame results, the in-flight count below
    if (s_sent_valid) begin
      bytes_next[s_sent_slot*32+:32] =
          bytes_reg[s_sent_slot*32+:32] + {{(32 - LEN_W) {1'b0}}, s_sent_length};
      last_seq_cnt_next[s_sent_slot*16+:16] = s_sent_seq_cnt;
    end
    if (s_drop_valid) begin
      dropped_next[s_drop_slot] = 1'b1;
      if (s_drop_error) begin
        failed_next[s_drop_slot] = 1'b1;
      end
    end
    for (i = 0; i < SLOTS; i = i + 1) begin
      inflight_next[i*INFLIGHT_W+:INFLIGHT_W] = inflight_reg[i*INFLIGHT_W+:INFLIGHT_W] +
          {{(INFLIGHT_W - 1) {1'b0}}, push && (compute_slot_reg == i[SLOT_W-1:0])} -
          {{(INFLIGHT_W - 1) {1'b0}}, s_sent_valid && (s_sent_slot == i[SLOT_W-1:0])} -
          {{(INFLIGHT_W - 1) {1'b0}}, s_drop_valid && (s_drop_slot == i[SLOT_W-1:0])};
    end

    // end
    if (!end_valid_reg && end_found) begin
      end_valid_next = 1'b1;
      end_slot_next = end_pick;
      state_next[2*end_pick+:2] = STATE_ENDING;
    end
    if (end_fire) begin
      end_valid_next = 1'b0;
      state_next[2*end_slot_reg+:2] = STATE_FREE;
      sending_next[end_slot_reg] = 1'b0;
      login_valid_next[end_slot_reg] = 1'b0;
      active_count_next = active_count_next - 1'b1;
    end

    if (dispatch) begin
      active_count_next = active_count_next + 1'b1;
    end
  end

  // ---- Registers -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      state_reg          <= {(SLOTS * 2) {1'b0}};
      asked_reg          <= {SLOTS{1'b0}};
      more_reg           <= {SLOTS{1'b0}};
      stop_reg           <= {SLOTS{1'b0}};
      stop_wait_reg      <= {SLOTS{1'b0}};
      failed_reg         <= {SLOTS{1'b0}};
      dropped_reg        <= {SLOTS{1'b0}};
      sending_reg        <= {SLOTS{1'b0}};
      login_valid_reg    <= {SLOTS{1'b0}};
      concurrency_ok_reg <= {SLOTS{1'b0}};
      inflight_reg       <= {(SLOTS * INFLIGHT_W) {1'b0}};
      start_valid_reg    <= 1'b0;
      stop_valid_reg     <= 1'b0;
      pointer_reg        <= {SLOT_W{1'b0}};
      load_valid_reg     <= 1'b0;
      compute_valid_reg  <= 1'b0;
      end_valid_reg      <= 1'b0;
      active_count_reg   <= {(SLOT_W + 1) {1'b0}};
    end else begin
      state_reg          <= state_next;
      asked_reg          <= asked_next;
      more_reg           <= more_next;
      stop_reg           <= stop_next;
      stop_wait_reg      <= stop_wait_next;
      failed_reg         <= failed_next;
      dropped_reg        <= dropped_next;
      sending_reg        <= sending_next;
      login_valid_reg    <= login_valid_next;
      concurrency_ok_reg <= concurrency_ok_next;
      inflight_reg       <= inflight_next;
      start_valid_reg    <= start_valid_next;
      stop_valid_reg     <= s_stop_valid;
      pointer_reg        <= pointer_next;
      load_valid_reg     <= load_valid_next;
      compute_valid_reg  <= load_valid_reg;
      end_valid_reg      <= end_valid_next;
      active_count_reg   <= active_count_next;
    end
  end

  always @(posedge clk) begin
    fresh_reg         <= fresh_next;
    same_login_reg    <= same_login_next;
    entry_reg         <= entry_next;
    static_reg        <= static_next;
    tag_reg           <= tag_next;
    remaining_reg     <= remaining_next;
    addr_reg          <= addr_next;
    seq_cnt_reg       <= seq_cnt_next;
    first_seq_cnt_reg <= first_seq_cnt_next;
    last_seq_cnt_reg  <= last_seq_cnt_next;
    parameter_reg     <= parameter_next;
    segment_reg       <= segment_next;
    login_reg         <= login_next;
    limit_reg         <= limit_next;
    bytes_reg         <= bytes_next;
    start_slot_reg    <= start_slot_next;
    start_rx_id_reg   <= start_rx_id_next;
    start_tag_reg     <= start_tag_next;
    stop_rx_id_reg    <= s_stop_rx_id;
    stop_seq_reg      <= s_stop_seq_id;
    stop_seq_id_reg   <= stop_seq_id_next;
    load_slot_reg     <= load_slot_next;
    end_slot_reg      <= end_slot_next;
  end

  // slot fields for the frame computation, with the last-frame compare made
  // here to keep it off the address add
  always @(posedge clk) begin
    if (load_valid_reg) begin
      compute_slot_reg <= load_slot_reg;
      compute_remaining_reg <= remaining_reg[load_slot_reg*REMAINING_W+:REMAINING_W];
      compute_segment_reg <= segment_reg[load_slot_reg*LEN_W+:LEN_W];
      compute_addr_reg <= addr_reg[load_slot_reg*ADDR_W+:ADDR_W];
      compute_seq_cnt_reg <= seq_cnt_reg[load_slot_reg*16+:16];
      compute_parameter_reg <= parameter_reg[load_slot_reg*32+:32];
      compute_fresh_reg <= fresh_reg[load_slot_reg];
      compute_last_reg <= static_reg[load_slot_reg*TXS_W+FRAME_ONLY_BIT] ||
          (remaining_reg[load_slot_reg*REMAINING_W+:REMAINING_W] <=
           {{(REMAINING_W - LEN_W) {1'b0}}, segment_reg[load_slot_reg*LEN_W+:LEN_W]});
      compute_relative_reg   <=
          static_reg[load_slot_reg*TXS_W+FLAGS_LSB+`CFX_TX_FLAG_RO] &&
          !static_reg[load_slot_reg*TXS_W+FRAME_ONLY_BIT];
    end
  end

  // end operation fields
  always @(posedge clk) begin
    if (!end_valid_reg && end_found) begin
      end_frame_only_reg <= static_reg[end_pick*TXS_W+FRAME_ONLY_BIT];
      end_rx_id_reg <= static_reg[end_pick*TXS_W+RX_ID_LSB+:RX_ID_W];
      end_tag_reg <= tag_reg[end_pick*32+:32];
      end_status_reg <= end_status;
      end_flags_reg <= static_reg[end_pick*TXS_W+FLAGS_LSB+:4];
      end_seq_id_reg <= static_reg[end_pick*TXS_W+SEQ_ID_LSB+:8];
      end_first_seq_cnt_reg <= first_seq_cnt_reg[end_pick*16+:16];
      end_last_seq_cnt_reg  <= static_reg[end_pick*TXS_W+FRAME_ONLY_BIT] ?
          first_seq_cnt_reg[end_pick*16+:16] : last_seq_cnt_reg[end_pick*16+:16];
      end_bytes_reg <= bytes_reg[end_pick*32+:32];
      end_ox_id_reg <= static_reg[end_pick*TXS_W+OX_ID_LSB+:16];
      end_d_id_reg <= static_reg[end_pick*TXS_W+D_ID_LSB+:24];
      end_login_reg <= login_reg[end_pick*LOGIN_W+:LOGIN_W];
    end
  end

  // ---- Outputs ---------------------------------------------------------------------------
  assign m_retire_valid = end_fire;
  assign m_retire_entry = entry_reg[end_slot_reg*ENTRY_W+:ENTRY_W];
  assign m_refuse_valid = started_refused;
  assign m_refuse_entry = entry_reg[s_started_slot*ENTRY_W+:ENTRY_W];

  assign m_start_valid = start_valid_reg;
  assign m_start_slot = start_slot_reg;
  assign m_start_rx_id = start_rx_id_reg;
  assign m_start_tag = start_tag_reg;

  assign m_end_valid = end_valid_reg;
  assign m_end_frame_only = end_frame_only_reg;
  assign m_end_rx_id = end_rx_id_reg;
  assign m_end_tag = end_tag_reg;
  assign m_end_opcode = end_frame_only_reg ? `CFX_CMD_SEND_FRAME : `CFX_CMD_SEND_SEQUENCE;
  assign m_end_status = end_status_reg;
  assign m_end_flags = end_flags_reg;
  assign m_end_seq_id = end_seq_id_reg;
  assign m_end_first_seq_cnt = end_first_seq_cnt_reg;
  assign m_end_last_seq_cnt = end_last_seq_cnt_reg;
  assign m_end_bytes = end_bytes_reg;
  assign m_end_ox_id = end_ox_id_reg;
  assign m_end_d_id = end_d_id_reg;
  assign m_end_login_slot = end_login_reg;

  assign frame_static = static_reg[frame_slot*TXS_W+:TXS_W];
  assign slot_drop = stop_reg | failed_reg;
  assign active_count = active_count_reg;
  assign busy = (active_count_reg != {(SLOT_W + 1) {1'b0}}) || stop_valid_reg || m_frame_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{
    1'b0,
    fifo_ready,
    command_flags[7:4],
    s_dispatch_data[319:288],
    s_dispatch_data[159:88],
    s_dispatch_data[15:8],
    s_started_frame_size[1:0]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
