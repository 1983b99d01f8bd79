// ============================================================================
// cfx_tx_sched.v : transmit slots, start, stop and frame choice
// ============================================================================
`include "cfx_defs.vh"
`include "cfx_tx.vh"

module cfx_tx_sched #(
    parameter MAX_PAYLOAD = 2112
) (
    input wire clk,
    input wire rst,

    // ---- Dispatch from the queue -----------------------------------------------
    output wire                         slot_one,
    output wire                         slot_two,
    output wire                         start_free,
    input  wire                         s_dispatch_valid,
    output wire                         s_dispatch_ready,
    input  wire [       `CFX_CMD_W-1:0] s_dispatch_data,
    input  wire                         s_dispatch_early,
    input  wire [`CFX_TX_CONTEXT_W-1:0] s_dispatch_pred,
    input  wire                         s_final_valid,
    output wire                         s_final_ready,
    input  wire [`CFX_TX_CONTEXT_W-1:0] s_final_context,
    input  wire [       `CFX_ESB_W-1:0] s_final_rx_id,
    input  wire [                 31:0] final_tag,
    output wire [`CFX_TX_CONTEXT_W-1:0] dispatch_context,
    output wire                         m_refuse_valid,
    output wire [`CFX_TX_CONTEXT_W-1:0] m_refuse_context,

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
    input  wire [              11:0] s_started_frame_size,
    input  wire [   `CFX_SLOT_W-1:0] s_started_login_slot,
    input  wire [               7:0] s_started_concurrent,

    // ---- Stop ------------------------------------------------------------------
    input wire                  s_stop_valid,
    input wire [`CFX_ESB_W-1:0] s_stop_rx_id,
    input wire [           7:0] s_stop_seq_id,

    // ---- Sequence contexts -----------------------------------------------------
    input  wire                                    context_free,
    input  wire                                    hold_any,
    input  wire [           `CFX_TX_CONTEXT_W-1:0] free_context,
    output wire                                    m_alloc_valid,
    output wire [                  `CFX_TXS_W-1:0] m_alloc_static,
    output wire [                            31:0] m_alloc_tag,
    output wire [                            15:0] m_alloc_seq_cnt,
    output wire                                    m_alloc_early,
    output wire [           `CFX_TX_CONTEXT_W-1:0] m_alloc_pred,
    output wire                                    m_answer_valid,
    output wire [           `CFX_TX_CONTEXT_W-1:0] m_answer_context,
    output wire                                    m_answer_stop,
    output wire [           `CFX_TX_SEGMENT_W-1:0] m_answer_segment,
    output wire                                    m_sending_valid,
    output wire [           `CFX_TX_CONTEXT_W-1:0] m_sending_context,
    output wire                                    m_push_valid,
    output wire [           `CFX_TX_CONTEXT_W-1:0] m_push_context,
    output wire                                    m_release_valid,
    output wire [           `CFX_TX_CONTEXT_W-1:0] m_release_context,
    output wire                                    m_release_unfinished,
    output wire                                    m_park_valid,
    output wire [           `CFX_TX_CONTEXT_W-1:0] m_park_context,
    input  wire [            `CFX_TX_CONTEXTS-1:0] context_failed,
    input  wire [            `CFX_TX_CONTEXTS-1:0] context_sending,
    input  wire [            `CFX_TX_CONTEXTS-1:0] context_login_valid,
    input  wire [`CFX_TX_CONTEXTS*`CFX_SLOT_W-1:0] context_login,

    // ---- Frames to fetch -------------------------------------------------------
    output wire                  m_frame_valid,
    input  wire                  m_frame_ready,
    output wire [`CFX_TXD_W-1:0] m_frame_data,

    output wire [`CFX_TX_SLOT_W:0] active_count,
    output wire                    busy
);

  localparam SLOTS = `CFX_TX_SLOTS;
  localparam SLOT_W = `CFX_TX_SLOT_W;
  localparam CONTEXTS = `CFX_TX_CONTEXTS;
  localparam CONTEXT_W = `CFX_TX_CONTEXT_W;
  localparam COUNT_W = CONTEXT_W + 1;
  localparam TXS_W = `CFX_TXS_W;
  localparam LOGIN_W = `CFX_SLOT_W;
  localparam RX_ID_W = `CFX_ESB_W;
  localparam REMAINING_W = 24;
  localparam ADDR_W = `CFX_ADDR_W;
  localparam LEN_W = `CFX_LEN_W;
  localparam FIFO_DEPTH = 4;
  localparam FIFO_COUNT_W = 3;
  localparam [LEN_W-1:0] SEGMENT_MIN = 12'd256;
  localparam [LEN_W-1:0] SEGMENT_MAX = MAX_PAYLOAD;

  localparam [1:0] STATE_FREE = 2'd0;
  localparam [1:0] STATE_STARTING = 2'd1;
  localparam [1:0] STATE_RUNNING = 2'd2;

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
  reg     [            SLOTS-1:0] fresh_reg;
  reg     [            SLOTS-1:0] fresh_next;
  reg     [            SLOTS-1:0] frame_only_reg;
  reg     [            SLOTS-1:0] frame_only_next;
  reg     [            SLOTS-1:0] early_reg;
  reg     [            SLOTS-1:0] early_next;
  reg     [            SLOTS-1:0] relative_reg;
  reg     [            SLOTS-1:0] relative_next;
  reg     [            SLOTS-1:0] login_valid_reg;
  reg     [            SLOTS-1:0] login_valid_next;
  reg     [   SLOTS*CONTEXTS-1:0] same_login_reg;
  reg     [   SLOTS*CONTEXTS-1:0] same_login_next;
  reg     [            SLOTS-1:0] concurrency_ok_reg;
  reg     [            SLOTS-1:0] concurrency_ok_next;
  reg     [  SLOTS*CONTEXT_W-1:0] context_reg;
  reg     [  SLOTS*CONTEXT_W-1:0] context_next;
  reg     [    SLOTS*RX_ID_W-1:0] rx_id_reg;
  reg     [    SLOTS*RX_ID_W-1:0] rx_id_next;
  reg     [          SLOTS*8-1:0] seq_id_reg;
  reg     [          SLOTS*8-1:0] seq_id_next;
  reg     [SLOTS*REMAINING_W-1:0] remaining_reg;
  reg     [SLOTS*REMAINING_W-1:0] remaining_next;
  reg     [     SLOTS*ADDR_W-1:0] addr_reg;
  reg     [     SLOTS*ADDR_W-1:0] addr_next;
  reg     [         SLOTS*16-1:0] seq_cnt_reg;
  reg     [         SLOTS*16-1:0] seq_cnt_next;
  reg     [         SLOTS*32-1:0] parameter_reg;
  reg     [         SLOTS*32-1:0] parameter_next;
  reg     [      SLOTS*LEN_W-1:0] segment_reg;
  reg     [      SLOTS*LEN_W-1:0] segment_next;
  reg     [    SLOTS*LOGIN_W-1:0] login_reg;
  reg     [    SLOTS*LOGIN_W-1:0] login_next;
  reg     [          SLOTS*8-1:0] limit_reg;
  reg     [          SLOTS*8-1:0] limit_next;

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
  reg     [        CONTEXT_W-1:0] compute_context_reg;
  reg     [      REMAINING_W-1:0] compute_remaining_reg;
  reg     [            LEN_W-1:0] compute_segment_reg;
  reg     [           ADDR_W-1:0] compute_addr_reg;
  reg     [                 15:0] compute_seq_cnt_reg;
  reg     [                 31:0] compute_parameter_reg;
  reg                             compute_fresh_reg;
  reg                             compute_last_reg;
  reg                             compute_relative_reg;

  reg     [             SLOT_W:0] active_count_reg;
  reg     [             SLOT_W:0] active_count_next;

  // ---- Working values --------------------------------------------------------
  reg     [            SLOTS-1:0] slot_free;
  reg                             free_any;
  reg     [           SLOT_W-1:0] free_slot;
  reg     [            SLOTS-1:0] slot_failed;
  reg     [            SLOTS-1:0] eligible;
  reg     [            SLOTS-1:0] eligible_high;
  reg                             pick_found;
  reg     [           SLOT_W-1:0] pick_slot;
  reg     [            SLOTS-1:0] release_ready;
  reg     [            SLOTS-1:0] park_ready;
  reg                             release_early;
  reg                             release_found;
  reg     [           SLOT_W-1:0] release_slot;
  reg     [            SLOTS-1:0] stop_match;
  reg     [            SLOTS-1:0] stop_early;
  reg                             answer_stop;
  reg     [            SLOTS-1:0] login_match;
  reg     [         CONTEXTS-1:0] context_match;
  reg                             column_valid;
  reg     [          LOGIN_W-1:0] column_login;
  reg     [        CONTEXT_W-1:0] column_context;
  reg     [           SLOT_W-1:0] column_slot;
  reg     [          COUNT_W-1:0] login_sending;
  reg     [                  7:0] login_limit;
  reg     [            TXS_W-1:0] dispatch_static;
  reg     [            LEN_W-1:0] started_segment;
  integer                         i;
  integer                         j;

  wire                            dispatch;
  wire                            dispatch_frame_only;
  wire                            dispatch_early;
  wire                            final_fire;
  wire                            hand_over;
  wire                            hand_frame_only;
  wire                            hand_early;
  wire    [        CONTEXT_W-1:0] hand_context;
  wire    [          LOGIN_W-1:0] pred_login;
  wire                            start_fire;
  wire                            started_ok;
  wire                            started_refused;
  wire    [        CONTEXT_W-1:0] started_context;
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
  // free slot and context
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

  // An early hand-over sends no start request. It waits out a cycle with a
  // start answer, because both write a column of the login rows. The start
  // of a parked command brings the context it already has.
  assign slot_one = free_any;
  assign slot_two = |(slot_free & (slot_free - 1'b1));
  assign start_free = !start_valid_reg;
  assign dispatch_frame_only = (s_dispatch_data[`CFX_CMD_OPCODE] == `CFX_CMD_SEND_FRAME);
  assign dispatch_early = s_dispatch_early && !dispatch_frame_only;
  assign s_final_ready = !rst && free_any && !start_valid_reg;
  assign final_fire = s_final_valid && s_final_ready;
  assign s_dispatch_ready = !rst && context_free && !final_fire &&
      ((dispatch_early || hold_any) ? slot_two : free_any) &&
      (dispatch_frame_only || dispatch_early || !start_valid_reg) &&
      !(dispatch_early && s_started_valid);
  assign dispatch = s_dispatch_valid && s_dispatch_ready;

  // a slot taken by either path
  assign hand_over = dispatch || final_fire;
  assign hand_frame_only = dispatch && dispatch_frame_only;
  assign hand_early = dispatch && dispatch_early;
  assign hand_context = final_fire ? s_final_context : free_context;
  assign pred_login = context_login[s_dispatch_pred*LOGIN_W+:LOGIN_W];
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
  assign started_context = context_reg[s_started_slot*CONTEXT_W+:CONTEXT_W];

  // ---- Stop match ----------------------------------------------------------------
  // A stop names the exchange and the SEQ_ID of its sequence, so that a stop
  // sent for an exchange's previous sequence cannot stop the next one. A
  // running slot stops choosing here, and its context marks itself. A slot
  // still waiting for its start answer keeps the stop and compares its SEQ_ID
  // with the answer.
  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      stop_match[i] = stop_valid_reg && asked_reg[i] && (state_reg[2*i+:2] == STATE_RUNNING) &&
          (rx_id_reg[i*RX_ID_W+:RX_ID_W] == stop_rx_id_reg) &&
          (seq_id_reg[i*8+:8] == stop_seq_reg);
      stop_early[i] = stop_valid_reg && asked_reg[i] && (state_reg[2*i+:2] == STATE_STARTING) &&
          (rx_id_reg[i*RX_ID_W+:RX_ID_W] == stop_rx_id_reg);
    end
    answer_stop = (stop_wait_reg[s_started_slot] &&
                   (stop_seq_id_reg[s_started_slot*8+:8] == s_started_seq_id)) ||
        (stop_early[s_started_slot] && (stop_seq_reg == s_started_seq_id));
  end

  // ---- Concurrent sequences of a login -------------------------------------------
  // Every sequence counts from its first choice to its end operation, retired
  // ones included. The count of a slot runs over a row of slot x context flags,
  // written when a start answer brings a login. It is taken from registered
  // flags, so a pick made from it is at least two cycles old. Picks are two
  // cycles apart and mark their sequence sending at once. A slot answered in
  // this cycle still has its previous occupant's row, so it waits one more
  // cycle.
  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      login_sending = {COUNT_W{1'b0}};
      for (j = 0; j < CONTEXTS; j = j + 1) begin
        if (same_login_reg[i*CONTEXTS+j] && context_sending[j]) begin
          login_sending = login_sending + 1'b1;
        end
      end
      login_limit = limit_reg[8*i+:8];
      if (login_limit == 8'd0) begin
        login_limit = 8'd1;
      end
      concurrency_ok_next[i] = (context_sending[context_reg[i*CONTEXT_W+:CONTEXT_W]] ||
          frame_only_reg[i] || ({{(8 - COUNT_W) {1'b0}}, login_sending} < login_limit)) &&
          !(started_ok && (s_started_slot == i[SLOT_W-1:0]));
    end
  end

  // The column of a context is written into the other slots' rows when its
  // start is answered, or when it is read ahead with its exchange's login.
  always @(*) begin
    column_valid   = started_ok || (dispatch && dispatch_early);
    column_login   = started_ok ? s_started_login_slot : pred_login;
    column_context = started_ok ? started_context : free_context;
    column_slot    = started_ok ? s_started_slot : free_slot;
    for (i = 0; i < SLOTS; i = i + 1) begin
      login_match[i] = login_valid_reg[i] && (login_reg[i*LOGIN_W+:LOGIN_W] == column_login);
    end
    for (j = 0; j < CONTEXTS; j = j + 1) begin
      context_match[j] = context_login_valid[j] &&
          (context_login[j*LOGIN_W+:LOGIN_W] == s_started_login_slot);
    end
  end

  // ---- Frame choice ----------------------------------------------------------------
  always @(*) begin
    pick_found = 1'b0;
    pick_slot  = {SLOT_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      slot_failed[i] = context_failed[context_reg[i*CONTEXT_W+:CONTEXT_W]];
      eligible[i] = (((state_reg[2*i+:2] == STATE_RUNNING) && !stop_reg[i] && !slot_failed[i] &&
          concurrency_ok_reg[i]) || early_reg[i]) && more_reg[i] &&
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
  assign frame_record[`CFX_TXD_CONTEXT] = compute_context_reg;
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

  // ---- Slot release ----------------------------------------------------------------------
  // A slot is released once nothing is left to choose. Its sequence retires
  // into its context, which ends it after the last frame has left, so the
  // slot can take the next command while that frame waits for its read data.
  // A slot that read ahead parks its context in the same way, and its
  // command waits in the queue for its start.
  always @(*) begin
    release_found = 1'b0;
    release_slot  = {SLOT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      release_ready[i] = (state_reg[2*i+:2] == STATE_RUNNING) &&
          (!more_reg[i] || stop_reg[i] || slot_failed[i]);
      park_ready[i] = early_reg[i] && !more_reg[i];
      if ((release_ready[i] || park_ready[i]) &&
          !(load_valid_reg && (load_slot_reg == i[SLOT_W-1:0])) &&
          !(compute_valid_reg && (compute_slot_reg == i[SLOT_W-1:0]))) begin
        release_found = 1'b1;
        release_slot  = i[SLOT_W-1:0];
      end
    end
    release_early = early_reg[release_slot];
  end

  // ---- Slot updates ----------------------------------------------------------------------
  always @(*) begin
    state_next        = state_reg;
    asked_next        = asked_reg;
    more_next         = more_reg;
    stop_next         = stop_reg | stop_match;
    stop_wait_next    = stop_wait_reg | stop_early;
    stop_seq_id_next  = stop_seq_id_reg;
    fresh_next        = fresh_reg;
    frame_only_next   = frame_only_reg;
    early_next        = early_reg;
    relative_next     = relative_reg;
    login_valid_next  = login_valid_reg;
    same_login_next   = same_login_reg;
    context_next      = context_reg;
    rx_id_next        = rx_id_reg;
    seq_id_next       = seq_id_reg;
    remaining_next    = remaining_reg;
    addr_next         = addr_reg;
    seq_cnt_next      = seq_cnt_reg;
    parameter_next    = parameter_reg;
    segment_next      = segment_reg;
    login_next        = login_reg;
    limit_next        = limit_reg;
    active_count_next = active_count_reg;
    start_valid_next  = start_valid_reg;
    start_slot_next   = start_slot_reg;
    start_rx_id_next  = start_rx_id_reg;
    start_tag_next    = start_tag_reg;
    pointer_next      = pointer_reg;
    load_valid_next   = pick;
    load_slot_next    = pick ? pick_slot : load_slot_reg;

    // new slot; a parked command has nothing left to choose
    if (hand_over) begin
      state_next[2*free_slot+:2] = hand_frame_only ? STATE_RUNNING : STATE_STARTING;
      asked_next[free_slot] = 1'b0;
      more_next[free_slot] = hand_frame_only || hand_early;
      stop_next[free_slot] = 1'b0;
      stop_wait_next[free_slot] = 1'b0;
      fresh_next[free_slot] = !final_fire;
      frame_only_next[free_slot] = hand_frame_only;
      early_next[free_slot] = hand_early;
      relative_next[free_slot] = dispatch && !dispatch_frame_only && command_flags[`CFX_TX_FLAG_RO];
      login_valid_next[free_slot] = 1'b0;
      context_next[free_slot*CONTEXT_W+:CONTEXT_W] = hand_context;
      rx_id_next[free_slot*RX_ID_W+:RX_ID_W] =
          final_fire ? s_final_rx_id : s_dispatch_data[RX_ID_W+15:16];
      remaining_next[free_slot*REMAINING_W+:REMAINING_W] = s_dispatch_data[REMAINING_W+63:64];
      addr_next[free_slot*ADDR_W+:ADDR_W] = s_dispatch_data[`CFX_CMD_TX_ADDR];
      seq_cnt_next[free_slot*16+:16] = header[111:96];
      parameter_next[free_slot*32+:32] =
          dispatch_frame_only ? header[191:160] : s_dispatch_data[`CFX_CMD_PARAMETER];
      segment_next[free_slot*LEN_W+:LEN_W] = SEGMENT_MAX;
      limit_next[free_slot*8+:8] = 8'd0;
      if (final_fire || (!dispatch_frame_only && !dispatch_early)) begin
        start_valid_next = 1'b1;
        start_slot_next  = free_slot;
        start_rx_id_next = final_fire ? s_final_rx_id : s_dispatch_data[RX_ID_W+15:16];
        start_tag_next   = final_fire ? final_tag : s_dispatch_data[`CFX_CMD_TAG];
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
      state_next[2*s_started_slot+:2] = STATE_RUNNING;
      more_next[s_started_slot] = fresh_reg[s_started_slot];
      stop_next[s_started_slot] = answer_stop;
      login_valid_next[s_started_slot] = 1'b1;
      seq_id_next[s_started_slot*8+:8] = s_started_seq_id;
      seq_cnt_next[s_started_slot*16+:16] = s_started_seq_cnt;
      segment_next[s_started_slot*LEN_W+:LEN_W] = started_segment;
      login_next[s_started_slot*LOGIN_W+:LOGIN_W] = s_started_login_slot;
      limit_next[s_started_slot*8+:8] = s_started_concurrent;
      for (j = 0; j < CONTEXTS; j = j + 1) begin
        same_login_next[s_started_slot*CONTEXTS+j] =
            context_match[j] && (j[CONTEXT_W-1:0] != started_context);
      end
    end
    if (column_valid) begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        same_login_next[i*CONTEXTS+{{(32-CONTEXT_W) {1'b0}}, column_context}] =
            login_match[i] && (i[SLOT_W-1:0] != column_slot);
      end
    end
    if (started_refused) begin
      state_next[2*s_started_slot+:2] = STATE_FREE;
      active_count_next = active_count_next - 1'b1;
    end

    // frame choice and computation
    if (pick) begin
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

    // release
    if (release_found) begin
      state_next[2*release_slot+:2] = STATE_FREE;
      early_next[release_slot] = 1'b0;
      login_valid_next[release_slot] = 1'b0;
      active_count_next = active_count_next - 1'b1;
    end

    if (hand_over) begin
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
      login_valid_reg    <= {SLOTS{1'b0}};
      early_reg          <= {SLOTS{1'b0}};
      concurrency_ok_reg <= {SLOTS{1'b0}};
      start_valid_reg    <= 1'b0;
      stop_valid_reg     <= 1'b0;
      pointer_reg        <= {SLOT_W{1'b0}};
      load_valid_reg     <= 1'b0;
      compute_valid_reg  <= 1'b0;
      active_count_reg   <= {(SLOT_W + 1) {1'b0}};
    end else begin
      state_reg          <= state_next;
      asked_reg          <= asked_next;
      more_reg           <= more_next;
      stop_reg           <= stop_next;
      stop_wait_reg      <= stop_wait_next;
      login_valid_reg    <= login_valid_next;
      early_reg          <= early_next;
      concurrency_ok_reg <= concurrency_ok_next;
      start_valid_reg    <= start_valid_next;
      stop_valid_reg     <= s_stop_valid;
      pointer_reg        <= pointer_next;
      load_valid_reg     <= load_valid_next;
      compute_valid_reg  <= load_valid_reg;
      active_count_reg   <= active_count_next;
    end
  end

  always @(posedge clk) begin
    stop_seq_id_reg <= stop_seq_id_next;
    fresh_reg       <= fresh_next;
    frame_only_reg  <= frame_only_next;
    relative_reg    <= relative_next;
    same_login_reg  <= same_login_next;
    context_reg     <= context_next;
    rx_id_reg       <= rx_id_next;
    seq_id_reg      <= seq_id_next;
    remaining_reg   <= remaining_next;
    addr_reg        <= addr_next;
    seq_cnt_reg     <= seq_cnt_next;
    parameter_reg   <= parameter_next;
    segment_reg     <= segment_next;
    login_reg       <= login_next;
    limit_reg       <= limit_next;
    start_slot_reg  <= start_slot_next;
    start_rx_id_reg <= start_rx_id_next;
    start_tag_reg   <= start_tag_next;
    stop_rx_id_reg  <= s_stop_rx_id;
    stop_seq_reg    <= s_stop_seq_id;
    load_slot_reg   <= load_slot_next;
  end

  // slot fields for the frame computation, with the last-frame compare made
  // here to keep it off the address add
  always @(posedge clk) begin
    if (load_valid_reg) begin
      compute_slot_reg <= load_slot_reg;
      compute_context_reg <= context_reg[load_slot_reg*CONTEXT_W+:CONTEXT_W];
      compute_remaining_reg <= remaining_reg[load_slot_reg*REMAINING_W+:REMAINING_W];
      compute_segment_reg <= segment_reg[load_slot_reg*LEN_W+:LEN_W];
      compute_addr_reg <= addr_reg[load_slot_reg*ADDR_W+:ADDR_W];
      compute_seq_cnt_reg <= seq_cnt_reg[load_slot_reg*16+:16];
      compute_parameter_reg <= parameter_reg[load_slot_reg*32+:32];
      compute_fresh_reg <= fresh_reg[load_slot_reg];
      compute_last_reg <= frame_only_reg[load_slot_reg] ||
          (remaining_reg[load_slot_reg*REMAINING_W+:REMAINING_W] <=
           {{(REMAINING_W - LEN_W) {1'b0}}, segment_reg[load_slot_reg*LEN_W+:LEN_W]});
      compute_relative_reg <= relative_reg[load_slot_reg];
    end
  end

  // ---- Outputs ---------------------------------------------------------------------------
  assign dispatch_context = free_context;
  assign m_refuse_valid = started_refused;
  assign m_refuse_context = started_context;

  assign m_start_valid = start_valid_reg;
  assign m_start_slot = start_slot_reg;
  assign m_start_rx_id = start_rx_id_reg;
  assign m_start_tag = start_tag_reg;

  assign m_alloc_valid = dispatch;
  assign m_alloc_early = dispatch_early;
  assign m_alloc_pred = s_dispatch_pred;
  assign m_alloc_static = dispatch_static;
  assign m_alloc_tag = s_dispatch_data[`CFX_CMD_TAG];
  assign m_alloc_seq_cnt = header[111:96];
  assign m_answer_valid = started_ok;
  assign m_answer_context = started_context;
  assign m_answer_stop = answer_stop;
  assign m_answer_segment = started_segment[LEN_W-1:LEN_W-`CFX_TX_SEGMENT_W];
  assign m_sending_valid = pick && !frame_only_reg[pick_slot];
  assign m_sending_context = context_reg[pick_slot*CONTEXT_W+:CONTEXT_W];
  assign m_push_valid = push;
  assign m_push_context = compute_context_reg;
  assign m_release_valid = release_found && !release_early;
  assign m_park_valid = release_found && release_early;
  assign m_park_context = context_reg[release_slot*CONTEXT_W+:CONTEXT_W];
  assign m_release_context = context_reg[release_slot*CONTEXT_W+:CONTEXT_W];
  assign m_release_unfinished = more_reg[release_slot];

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
