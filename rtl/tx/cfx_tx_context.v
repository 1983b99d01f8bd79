// ============================================================================
// cfx_tx_context.v : transmit sequences in flight and their end operations
// ============================================================================
`include "cfx_defs.vh"
`include "cfx_tx.vh"

module cfx_tx_context (
    input wire clk,
    input wire rst,

    // ---- Allocation at dispatch --------------------------------------------------
    output wire                         free_any,
    output wire [`CFX_TX_CONTEXT_W-1:0] free_context,
    input  wire                         s_alloc_valid,
    input  wire [       `CFX_TXS_W-1:0] s_alloc_static,
    input  wire [                 31:0] s_alloc_tag,
    input  wire [                 15:0] s_alloc_seq_cnt,
    input  wire [`CFX_TX_CONTEXT_W-1:0] final_context,
    output wire [                 31:0] final_tag,
    input  wire                         s_alloc_early,
    input  wire [`CFX_TX_CONTEXT_W-1:0] s_alloc_pred,

    // ---- Start answer and refusal ------------------------------------------------
    input wire                         s_answer_valid,
    input wire [`CFX_TX_CONTEXT_W-1:0] s_answer_context,
    input wire [                 23:0] s_answer_d_id,
    input wire [                 15:0] s_answer_ox_id,
    input wire [                  7:0] s_answer_seq_id,
    input wire [                 15:0] s_answer_seq_cnt,
    input wire [      `CFX_SLOT_W-1:0] s_answer_login,
    input wire                         s_answer_stop,
    input wire [`CFX_TX_SEGMENT_W-1:0] s_answer_segment,
    input wire                         s_refuse_valid,
    input wire [`CFX_TX_CONTEXT_W-1:0] s_refuse_context,

    // ---- Stop ------------------------------------------------------------------
    input wire                  s_stop_valid,
    input wire [`CFX_ESB_W-1:0] s_stop_rx_id,
    input wire [           7:0] s_stop_seq_id,

    // ---- Slot events -------------------------------------------------------------
    input wire                         s_sending_valid,
    input wire [`CFX_TX_CONTEXT_W-1:0] s_sending_context,
    input wire                         s_push_valid,
    input wire [`CFX_TX_CONTEXT_W-1:0] s_push_context,
    input wire                         s_release_valid,
    input wire [`CFX_TX_CONTEXT_W-1:0] s_release_context,
    input wire                         s_release_unfinished,
    input wire                         s_park_valid,
    input wire [`CFX_TX_CONTEXT_W-1:0] s_park_context,

    // ---- Frame builder -----------------------------------------------------------
    input  wire [`CFX_TX_CONTEXT_W-1:0] frame_context,
    output wire [       `CFX_TXS_W-1:0] frame_static,
    output wire [                 15:0] frame_first_seq_cnt,
    output wire [ `CFX_TX_CONTEXTS-1:0] context_drop,
    output wire [ `CFX_TX_CONTEXTS-1:0] context_hold,
    input  wire                         s_sent_valid,
    input  wire [`CFX_TX_CONTEXT_W-1:0] s_sent_context,
    input  wire [                 11:0] s_sent_length,
    input  wire [                 15:0] s_sent_seq_cnt,
    input  wire                         s_drop_valid,
    input  wire [`CFX_TX_CONTEXT_W-1:0] s_drop_context,
    input  wire                         s_drop_error,

    // ---- End operation -----------------------------------------------------------
    output wire                         m_end_valid,
    input  wire                         m_end_ready,
    output wire                         m_end_frame_only,
    output wire [                 15:0] m_end_rx_id,
    output wire [                 31:0] m_end_tag,
    output wire [                  7:0] m_end_opcode,
    output wire [ `CFX_TX_STATUS_W-1:0] m_end_status,
    output wire [                  3:0] m_end_flags,
    output wire [                  7:0] m_end_seq_id,
    output wire [                 15:0] m_end_first_seq_cnt,
    output wire [                 15:0] m_end_last_seq_cnt,
    output wire [                 31:0] m_end_bytes,
    output wire [                 15:0] m_end_ox_id,
    output wire [                 23:0] m_end_d_id,
    output wire [      `CFX_SLOT_W-1:0] m_end_login_slot,
    output wire                         m_retire_valid,
    output wire [`CFX_TX_CONTEXT_W-1:0] m_retire_context,

    // ---- Table state -------------------------------------------------------------
    output wire [                  `CFX_TX_CONTEXTS-1:0] context_failed,
    output wire [                  `CFX_TX_CONTEXTS-1:0] context_sending,
    output wire [                  `CFX_TX_CONTEXTS-1:0] context_login_valid,
    output wire [      `CFX_TX_CONTEXTS*`CFX_SLOT_W-1:0] context_login,
    output wire [       `CFX_TX_CONTEXTS*`CFX_ESB_W-1:0] context_rx_id,
    output wire [                  `CFX_TX_CONTEXTS-1:0] context_early,
    output wire [`CFX_TX_CONTEXTS*`CFX_TX_SEGMENT_W-1:0] context_segment,
    output wire                                          hold_any,
    output wire [                                   5:0] started_count,
    output wire                                          busy
);

  localparam CONTEXTS = `CFX_TX_CONTEXTS;
  localparam CONTEXT_W = `CFX_TX_CONTEXT_W;
  localparam TXS_W = `CFX_TXS_W;
  localparam INFLIGHT_W = `CFX_TX_INFLIGHT_W;
  localparam LOGIN_W = `CFX_SLOT_W;
  localparam RX_ID_W = `CFX_ESB_W;
  localparam LEN_W = `CFX_LEN_W;
  localparam SEGMENT_W = `CFX_TX_SEGMENT_W;

  localparam RX_ID_LSB = 0;
  localparam OX_ID_LSB = 16;
  localparam SEQ_ID_LSB = 40;
  localparam D_ID_LSB = 112;
  localparam FLAGS_LSB = 144;
  localparam FRAME_ONLY_BIT = 148;

  // ---- Context table -----------------------------------------------------------
  reg     [           CONTEXTS-1:0] used_reg;
  reg     [           CONTEXTS-1:0] used_next;
  reg     [           CONTEXTS-1:0] retired_reg;
  reg     [           CONTEXTS-1:0] retired_next;
  reg     [           CONTEXTS-1:0] stop_reg;
  reg     [           CONTEXTS-1:0] stop_next;
  reg     [           CONTEXTS-1:0] failed_reg;
  reg     [           CONTEXTS-1:0] failed_next;
  reg     [           CONTEXTS-1:0] dropped_reg;
  reg     [           CONTEXTS-1:0] dropped_next;
  reg     [           CONTEXTS-1:0] unfinished_reg;
  reg     [           CONTEXTS-1:0] unfinished_next;
  reg     [           CONTEXTS-1:0] sending_reg;
  reg     [           CONTEXTS-1:0] sending_next;
  reg     [           CONTEXTS-1:0] login_valid_reg;
  reg     [           CONTEXTS-1:0] login_valid_next;
  reg     [           CONTEXTS-1:0] hold_reg;
  reg     [           CONTEXTS-1:0] hold_next;
  reg     [           CONTEXTS-1:0] refused_reg;
  reg     [           CONTEXTS-1:0] refused_next;
  reg     [           CONTEXTS-1:0] chosen_reg;
  reg     [           CONTEXTS-1:0] chosen_next;
  reg     [ CONTEXTS*SEGMENT_W-1:0] segment_reg;
  reg     [ CONTEXTS*SEGMENT_W-1:0] segment_next;
  reg     [CONTEXTS*INFLIGHT_W-1:0] inflight_reg;
  reg     [CONTEXTS*INFLIGHT_W-1:0] inflight_next;
  reg     [     CONTEXTS*TXS_W-1:0] static_reg;
  reg     [     CONTEXTS*TXS_W-1:0] static_next;
  reg     [        CONTEXTS*32-1:0] tag_reg;
  reg     [        CONTEXTS*32-1:0] tag_next;
  reg     [        CONTEXTS*16-1:0] first_seq_cnt_reg;
  reg     [        CONTEXTS*16-1:0] first_seq_cnt_next;
  reg     [        CONTEXTS*16-1:0] last_seq_cnt_reg;
  reg     [        CONTEXTS*16-1:0] last_seq_cnt_next;
  reg     [        CONTEXTS*32-1:0] bytes_reg;
  reg     [        CONTEXTS*32-1:0] bytes_next;
  reg     [   CONTEXTS*LOGIN_W-1:0] login_reg;
  reg     [   CONTEXTS*LOGIN_W-1:0] login_next;

  // ---- Stop register -------------------------------------------------------------
  reg                               stop_valid_reg;
  reg     [            RX_ID_W-1:0] stop_rx_id_reg;
  reg     [                    7:0] stop_seq_id_reg;

  // ---- End register --------------------------------------------------------------
  reg                               end_valid_reg;
  reg                               end_valid_next;
  reg     [          CONTEXT_W-1:0] end_context_reg;
  reg     [          CONTEXT_W-1:0] end_context_next;
  reg     [          CONTEXT_W-1:0] end_pointer_reg;
  reg     [          CONTEXT_W-1:0] end_pointer_next;
  reg     [                    5:0] started_count_reg;
  wire    [                    5:0] started_count_next;
  reg                               end_frame_only_reg;
  reg     [                   15:0] end_rx_id_reg;
  reg     [                   31:0] end_tag_reg;
  reg     [                    7:0] end_status_reg;
  reg     [                    3:0] end_flags_reg;
  reg     [                    7:0] end_seq_id_reg;
  reg     [                   15:0] end_first_seq_cnt_reg;
  reg     [                   15:0] end_last_seq_cnt_reg;
  reg     [                   31:0] end_bytes_reg;
  reg     [                   15:0] end_ox_id_reg;
  reg     [                   23:0] end_d_id_reg;
  reg     [            LOGIN_W-1:0] end_login_reg;

  // ---- Working values ------------------------------------------------------------
  reg                               free_found;
  reg     [          CONTEXT_W-1:0] free_pick;
  reg     [           CONTEXTS-1:0] end_ready;
  reg     [           CONTEXTS-1:0] end_ready_high;
  reg     [           CONTEXTS-1:0] quiet_ready;
  reg                               end_found;
  reg     [          CONTEXT_W-1:0] end_pick;
  reg     [                    7:0] end_status;
  reg     [           CONTEXTS-1:0] stop_match;
  integer                           i;

  wire                              end_load;
  wire                              end_fire;

  // ---- Free context ----------------------------------------------------------------
  always @(*) begin
    free_found = 1'b0;
    free_pick  = {CONTEXT_W{1'b0}};
    for (i = CONTEXTS - 1; i >= 0; i = i - 1) begin
      if (!used_reg[i]) begin
        free_found = 1'b1;
        free_pick  = i[CONTEXT_W-1:0];
      end
    end
  end

  // ---- End choice --------------------------------------------------------------------
  // A retired sequence ends once each of its frames has been sent or dropped.
  // Ready contexts are taken round-robin, because freed contexts are reused
  // lowest first and would otherwise keep a high context waiting.
  always @(*) begin
    end_found = 1'b0;
    end_pick  = {CONTEXT_W{1'b0}};
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      end_ready[i] = retired_reg[i] && !refused_reg[i] &&
          (inflight_reg[i*INFLIGHT_W+:INFLIGHT_W] == {INFLIGHT_W{1'b0}});
      quiet_ready[i] = used_reg[i] && refused_reg[i] &&
          (inflight_reg[i*INFLIGHT_W+:INFLIGHT_W] == {INFLIGHT_W{1'b0}});
      end_ready_high[i] = end_ready[i] && (i[CONTEXT_W-1:0] >= end_pointer_reg);
    end
    for (i = CONTEXTS - 1; i >= 0; i = i - 1) begin
      if (end_ready[i]) begin
        end_found = 1'b1;
        end_pick  = i[CONTEXT_W-1:0];
      end
    end
    for (i = CONTEXTS - 1; i >= 0; i = i - 1) begin
      if (end_ready_high[i]) begin
        end_pick = i[CONTEXT_W-1:0];
      end
    end
  end

  always @(*) begin
    if (failed_reg[end_pick]) begin
      end_status = `CFX_TX_END_READ_ERROR;
    end else if (stop_reg[end_pick] && (unfinished_reg[end_pick] || dropped_reg[end_pick])) begin
      end_status = `CFX_TX_END_STOPPED;
    end else begin
      end_status = `CFX_TX_END_SENT;
    end
  end

  // ---- Stop match --------------------------------------------------------------------
  // A stop is compared with every sequence whose start answer has arrived,
  // retired ones included, because a sequence that gave its slot back can
  // still hold frames that are waiting for their read data or for the MAC.
  // The SEQ_ID keeps a late stop for the previous sequence of the exchange
  // off the next one. A sequence still waiting for its answer is matched by
  // its slot.
  always @(*) begin
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      stop_match[i] = stop_valid_reg && login_valid_reg[i] && !hold_reg[i] &&
          (static_reg[i*TXS_W+RX_ID_LSB+:RX_ID_W] == stop_rx_id_reg) &&
          (static_reg[i*TXS_W+SEQ_ID_LSB+:8] == stop_seq_id_reg);
    end
  end

  assign end_fire = end_valid_reg && m_end_ready;
  assign end_load = end_found && (!end_valid_reg || end_fire);

  // ---- Table updates -------------------------------------------------------------------
  always @(*) begin
    used_next          = used_reg;
    retired_next       = retired_reg;
    stop_next          = stop_reg;
    failed_next        = failed_reg;
    dropped_next       = dropped_reg;
    unfinished_next    = unfinished_reg;
    sending_next       = sending_reg;
    login_valid_next   = login_valid_reg;
    hold_next          = hold_reg;
    refused_next       = refused_reg;
    chosen_next        = chosen_reg;
    segment_next       = segment_reg;
    static_next        = static_reg;
    tag_next           = tag_reg;
    first_seq_cnt_next = first_seq_cnt_reg;
    last_seq_cnt_next  = last_seq_cnt_reg;
    bytes_next         = bytes_reg;
    login_next         = login_reg;
    end_valid_next     = end_valid_reg;
    end_context_next   = end_context_reg;
    end_pointer_next   = end_pointer_reg;

    // new sequence
    if (s_alloc_valid) begin
      used_next[free_pick] = 1'b1;
      retired_next[free_pick] = 1'b0;
      stop_next[free_pick] = 1'b0;
      failed_next[free_pick] = 1'b0;
      dropped_next[free_pick] = 1'b0;
      unfinished_next[free_pick] = 1'b0;
      sending_next[free_pick] = s_alloc_early;
      login_valid_next[free_pick] = s_alloc_early;
      hold_next[free_pick] = s_alloc_early;
      refused_next[free_pick] = 1'b0;
      chosen_next[free_pick] = 1'b0;
      static_next[free_pick*TXS_W+:TXS_W] = s_alloc_static;
      tag_next[free_pick*32+:32] = s_alloc_tag;
      first_seq_cnt_next[free_pick*16+:16] = s_alloc_seq_cnt;
      last_seq_cnt_next[free_pick*16+:16] = s_alloc_seq_cnt;
      bytes_next[free_pick*32+:32] = 32'd0;
      login_next[free_pick*LOGIN_W+:LOGIN_W] =
          s_alloc_early ? login_reg[s_alloc_pred*LOGIN_W+:LOGIN_W] : {LOGIN_W{1'b0}};
      segment_next[free_pick*SEGMENT_W+:SEGMENT_W] = segment_reg[s_alloc_pred*SEGMENT_W+:SEGMENT_W];
    end

    // start answer
    if (s_answer_valid) begin
      static_next[s_answer_context*TXS_W+D_ID_LSB+:24] = s_answer_d_id;
      static_next[s_answer_context*TXS_W+OX_ID_LSB+:16] = s_answer_ox_id;
      static_next[s_answer_context*TXS_W+SEQ_ID_LSB+:8] = s_answer_seq_id;
      first_seq_cnt_next[s_answer_context*16+:16] = s_answer_seq_cnt;
      last_seq_cnt_next[s_answer_context*16+:16] = s_answer_seq_cnt - 1'b1;
      login_next[s_answer_context*LOGIN_W+:LOGIN_W] = s_answer_login;
      login_valid_next[s_answer_context] = 1'b1;
      hold_next[s_answer_context] = 1'b0;
      stop_next[s_answer_context] = s_answer_stop;
      segment_next[s_answer_context*SEGMENT_W+:SEGMENT_W] = s_answer_segment;
    end

    // A refused context read ahead may still have its frame queued. It
    // drops that frame and is freed without an end operation.
    if (s_refuse_valid) begin
      hold_next[s_refuse_context] = 1'b0;
      refused_next[s_refuse_context] = 1'b1;
      login_valid_next[s_refuse_context] = 1'b0;
      sending_next[s_refuse_context] = 1'b0;
    end
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      if (quiet_ready[i]) begin
        used_next[i] = 1'b0;
        refused_next[i] = 1'b0;
      end
    end

    // slot events
    stop_next = stop_next | stop_match;
    if (s_sending_valid) begin
      sending_next[s_sending_context] = 1'b1;
    end
    if (s_release_valid) begin
      retired_next[s_release_context] = 1'b1;
      chosen_next[s_release_context] = 1'b1;
      unfinished_next[s_release_context] = s_release_unfinished;
    end
    if (s_park_valid) begin
      chosen_next[s_park_context] = 1'b1;
    end

    // frame results
    if (s_sent_valid) begin
      bytes_next[s_sent_context*32+:32] =
          bytes_reg[s_sent_context*32+:32] + {{(32 - LEN_W) {1'b0}}, s_sent_length};
      last_seq_cnt_next[s_sent_context*16+:16] = s_sent_seq_cnt;
    end
    if (s_drop_valid) begin
      dropped_next[s_drop_context] = 1'b1;
      if (s_drop_error) begin
        failed_next[s_drop_context] = 1'b1;
      end
    end

    // end
    if (end_fire) begin
      end_valid_next = 1'b0;
      used_next[end_context_reg] = 1'b0;
      sending_next[end_context_reg] = 1'b0;
      login_valid_next[end_context_reg] = 1'b0;
    end
    if (end_load) begin
      end_valid_next = 1'b1;
      end_context_next = end_pick;
      end_pointer_next = end_pick + 1'b1;
      retired_next[end_pick] = 1'b0;
    end
  end

  // sequences started whose end operation has not been taken
  assign started_count_next = started_count_reg + {5'd0, s_answer_valid} -
      {5'd0, end_fire && !end_frame_only_reg};

  // frames chosen and not yet sent or dropped
  always @(*) begin
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      inflight_next[i*INFLIGHT_W+:INFLIGHT_W] = inflight_reg[i*INFLIGHT_W+:INFLIGHT_W] +
          {{(INFLIGHT_W - 1) {1'b0}}, s_push_valid && (s_push_context == i[CONTEXT_W-1:0])} -
          {{(INFLIGHT_W - 1) {1'b0}}, s_sent_valid && (s_sent_context == i[CONTEXT_W-1:0])} -
          {{(INFLIGHT_W - 1) {1'b0}}, s_drop_valid && (s_drop_context == i[CONTEXT_W-1:0])};
    end
  end

  // ---- Registers -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      used_reg          <= {CONTEXTS{1'b0}};
      retired_reg       <= {CONTEXTS{1'b0}};
      stop_reg          <= {CONTEXTS{1'b0}};
      failed_reg        <= {CONTEXTS{1'b0}};
      dropped_reg       <= {CONTEXTS{1'b0}};
      unfinished_reg    <= {CONTEXTS{1'b0}};
      sending_reg       <= {CONTEXTS{1'b0}};
      login_valid_reg   <= {CONTEXTS{1'b0}};
      hold_reg          <= {CONTEXTS{1'b0}};
      refused_reg       <= {CONTEXTS{1'b0}};
      chosen_reg        <= {CONTEXTS{1'b0}};
      inflight_reg      <= {(CONTEXTS * INFLIGHT_W) {1'b0}};
      stop_valid_reg    <= 1'b0;
      end_valid_reg     <= 1'b0;
      end_pointer_reg   <= {CONTEXT_W{1'b0}};
      started_count_reg <= 6'd0;
    end else begin
      used_reg          <= used_next;
      retired_reg       <= retired_next;
      stop_reg          <= stop_next;
      failed_reg        <= failed_next;
      dropped_reg       <= dropped_next;
      unfinished_reg    <= unfinished_next;
      sending_reg       <= sending_next;
      login_valid_reg   <= login_valid_next;
      hold_reg          <= hold_next;
      refused_reg       <= refused_next;
      chosen_reg        <= chosen_next;
      inflight_reg      <= inflight_next;
      stop_valid_reg    <= s_stop_valid;
      end_valid_reg     <= end_valid_next;
      end_pointer_reg   <= end_pointer_next;
      started_count_reg <= started_count_next;
    end
  end

  always @(posedge clk) begin
    static_reg        <= static_next;
    tag_reg           <= tag_next;
    first_seq_cnt_reg <= first_seq_cnt_next;
    last_seq_cnt_reg  <= last_seq_cnt_next;
    bytes_reg         <= bytes_next;
    login_reg         <= login_next;
    segment_reg       <= segment_next;
    end_context_reg   <= end_context_next;
    stop_rx_id_reg    <= s_stop_rx_id;
    stop_seq_id_reg   <= s_stop_seq_id;
  end

  // end operation fields
  always @(posedge clk) begin
    if (end_load) begin
      end_frame_only_reg <= static_reg[end_pick*TXS_W+FRAME_ONLY_BIT];
      end_rx_id_reg <= static_reg[end_pick*TXS_W+RX_ID_LSB+:16];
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
  assign free_any = free_found;
  assign free_context = free_pick;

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
  assign m_retire_valid = end_fire;
  assign m_retire_context = end_context_reg;

  assign frame_static = static_reg[frame_context*TXS_W+:TXS_W];
  assign final_tag = tag_reg[final_context*32+:32];
  assign frame_first_seq_cnt = first_seq_cnt_reg[frame_context*16+:16];
  assign context_drop = stop_reg | failed_reg | refused_reg;
  assign context_hold = hold_reg;
  assign context_early = used_reg & chosen_reg & sending_reg & ~stop_reg & ~failed_reg & ~refused_reg;
  assign context_segment = segment_reg;
  assign hold_any = |hold_reg;
  assign started_count = started_count_reg;
  assign context_failed = failed_reg;
  assign context_sending = sending_reg;
  assign context_login_valid = login_valid_reg;
  assign context_login = login_reg;
  assign busy = |used_reg;

  genvar g;
  generate
    for (g = 0; g < CONTEXTS; g = g + 1) begin : g_rx_id
      assign context_rx_id[g*RX_ID_W+:RX_ID_W] = static_reg[g*TXS_W+RX_ID_LSB+:RX_ID_W];
    end
  endgenerate

endmodule
