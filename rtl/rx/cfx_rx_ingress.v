// ============================================================================
// cfx_rx_ingress.v : receive classification, records and payload buffer
// ============================================================================
`include "cfx_defs.vh"

module cfx_rx_ingress #(
    parameter EXCH_LOG2   = 12,
    parameter LOGIN_LOG2  = 9,
    parameter MAX_PAYLOAD = 2112
) (
    input wire clk,
    input wire rst,

    // ---- MAC receive --------------------------------------------------------
    input  wire                         s_rx_valid,
    output wire                         s_rx_ready,
    input  wire                         s_rx_header,
    input  wire [                  7:0] s_rx_r_ctl,
    input  wire [                 23:0] s_rx_d_id,
    input  wire [                  7:0] s_rx_cs_ctl,
    input  wire [                 23:0] s_rx_s_id,
    input  wire [                  7:0] s_rx_type,
    input  wire [                 23:0] s_rx_f_ctl,
    input  wire [                  7:0] s_rx_seq_id,
    input  wire [                  7:0] s_rx_df_ctl,
    input  wire [                 15:0] s_rx_seq_cnt,
    input  wire [                 15:0] s_rx_ox_id,
    input  wire [                 15:0] s_rx_rx_id,
    input  wire [                 31:0] s_rx_parameter,
    input  wire [     `CFX_FLAGS_W-2:0] s_rx_flags,
    input  wire                         s_rx_sof_initiate,
    input  wire [      `CFX_BEAT_W-1:0] s_rx_data,
    input  wire [`CFX_BEAT_BYTES_W-1:0] s_rx_bytes,
    input  wire                         s_rx_last,
    input  wire                         s_rx_crc_good,

    // ---- Configuration ------------------------------------------------------
    input wire        cfg_rx_enable,
    input wire [23:0] cfg_port_id,
    input wire [ 7:0] cfg_fcp_type,
    input wire        init_done,

    // ---- Operation records --------------------------------------------------
    output wire                   m_op_valid,
    input  wire                   m_op_ready,
    output wire [`CFX_RXOP_W-1:0] m_op_data,

    // ---- Payload buffer -----------------------------------------------------
    input  wire                           s_pbuf_rd_valid,
    output wire                           s_pbuf_rd_ready,
    input  wire [   `CFX_PBUF_SLOT_W-1:0] s_pbuf_rd_row,
    output wire                           m_pbuf_rd_valid,
    output wire [      2*`CFX_BEAT_W-1:0] m_pbuf_rd_data,
    output wire [      `CFX_HANDLE_W-1:0] pbuf_write_row,
    output wire [`CFX_FRAME_NUMBER_W-1:0] pbuf_write_frame,
    input  wire [      `CFX_HANDLE_W-1:0] s_pbuf_release_row,
    input  wire                           s_free_valid,
    output wire                           free_room,
    input  wire [      `CFX_HANDLE_W-1:0] s_free_start,
    input  wire [      `CFX_HANDLE_W-1:0] s_free_end,
    input  wire                           free_go,
    output wire [      `CFX_PBUF_ROW_W:0] rows_in_use,

    // ---- Drops and clock enable ---------------------------------------------
    output wire                   m_drop_valid,
    output wire [`CFX_DROP_W-1:0] m_drop_reason,
    output wire                   busy
);

  // ---- Sizes ----------------------------------------------------------------
  localparam MAX_BEATS = (MAX_PAYLOAD + `CFX_BEAT_BYTES - 1) / `CFX_BEAT_BYTES;
  localparam LAST_BEAT_BYTES = MAX_PAYLOAD - (MAX_BEATS - 1) * `CFX_BEAT_BYTES;
  localparam BEAT_COUNT_W = $clog2(MAX_BEATS + 1);
  localparam BEAT_SHIFT = $clog2(`CFX_BEAT_BYTES);
  localparam LENGTH_BEATS_W = `CFX_LEN_W - BEAT_SHIFT + 1;
  localparam PTR_W = `CFX_HANDLE_W;
  localparam FIFO_DEPTH = 4;
  localparam FIFO_COUNT_W = $clog2(FIFO_DEPTH) + 1;

  localparam [31:0] BEAT_FINAL_INDEX = MAX_BEATS - 1;
  localparam [31:0] FINAL_BEAT_BYTES = LAST_BEAT_BYTES;
  localparam [31:0] FIFO_ROOM_COUNT = FIFO_DEPTH - 2;
  localparam [31:0] MAX_BEAT_COUNT = MAX_BEATS;

  localparam [BEAT_COUNT_W-1:0] BEATS_STORED = MAX_BEAT_COUNT[BEAT_COUNT_W-1:0];
  localparam [BEAT_COUNT_W-1:0] BEAT_FINAL = BEAT_FINAL_INDEX[BEAT_COUNT_W-1:0];
  localparam [`CFX_BEAT_BYTES_W-1:0] FINAL_BYTES = FINAL_BEAT_BYTES[`CFX_BEAT_BYTES_W-1:0];
  localparam [FIFO_COUNT_W-1:0] FIFO_ROOM = FIFO_ROOM_COUNT[FIFO_COUNT_W-1:0];

  // ---- Classification -------------------------------------------------------
  wire                    is_context;
  wire                    is_abts;
  wire [`CFX_CLASS_W-1:0] rx_class;
  reg  [ `CFX_DROP_W-1:0] rx_drop;

  assign is_context = (s_rx_r_ctl[`CFX_RCTL_ROUTING] == `CFX_ROUTING_DEVICE_DATA) &&
      (s_rx_type == cfg_fcp_type) && !s_rx_flags[`CFX_FLAG_EXCH_CTX];
  assign is_abts = (s_rx_r_ctl == `CFX_RCTL_ABTS) && !s_rx_flags[`CFX_FLAG_EXCH_CTX];
  assign rx_class = is_context ? `CFX_CLASS_CONTEXT : is_abts ? `CFX_CLASS_ABTS : `CFX_CLASS_FIRMWARE;

  // D_ID is checked ahead of OX_ID; firmware frames are never filtered.
  always @(*) begin
    rx_drop = `CFX_DROP_NONE;
    if (is_context || is_abts) begin
      if (s_rx_d_id != cfg_port_id) begin
        rx_drop = `CFX_DROP_D_ID;
      end else if (s_rx_ox_id == `CFX_OX_ID_NONE) begin
        rx_drop = `CFX_DROP_OX_ID;
      end
    end
  end

  // ---- Acceptance state -----------------------------------------------------
  reg                       in_frame_reg;
  reg                       in_frame_next;
  reg                       frame_keep_reg;
  reg                       frame_keep_next;
  reg  [  BEAT_COUNT_W-1:0] beat_count_reg;
  reg  [  BEAT_COUNT_W-1:0] beat_count_next;
  reg  [LENGTH_BEATS_W-1:0] length_beats_reg;
  reg  [LENGTH_BEATS_W-1:0] length_beats_next;
  reg  [         PTR_W-1:0] alloc_row_reg;
  reg  [         PTR_W-1:0] alloc_row_next;

  wire                      transfer;
  wire                      header_transfer;
  wire                      beat_transfer;
  wire                      beat_stored;
  wire                      beat_row_start;
  wire                      beat_row_end;

  // A transfer while a header is expected and without s_rx_header is
  // accepted and ignored, so a frame cut by a reset of this block drains.
  assign transfer = s_rx_valid && s_rx_ready;
  assign header_transfer = transfer && !in_frame_reg && s_rx_header;
  assign beat_transfer = transfer && in_frame_reg;

  assign beat_stored = frame_keep_reg && (beat_count_reg < BEATS_STORED);
  assign beat_row_start = beat_stored && !beat_count_reg[0];
  assign beat_row_end = beat_stored &&
      (beat_count_reg[0] || s_rx_last || (beat_count_reg == BEAT_FINAL));

  always @(*) begin
    in_frame_next = in_frame_reg;
    frame_keep_next = frame_keep_reg;
    beat_count_next = beat_count_reg;
    length_beats_next = length_beats_reg;
    alloc_row_next = alloc_row_reg;

    if (header_transfer) begin
      in_frame_next = !s_rx_last;
      frame_keep_next = (rx_drop == `CFX_DROP_NONE);
      beat_count_next = {BEAT_COUNT_W{1'b0}};
      length_beats_next = {LENGTH_BEATS_W{1'b0}};
    end

    if (beat_transfer) begin
      in_frame_next = !s_rx_last;
      if (beat_count_reg != BEATS_STORED) begin
        beat_count_next = beat_count_reg + 1'b1;
      end
      if (!(&length_beats_reg)) begin
        length_beats_next = length_beats_reg + 1'b1;
      end
      if (beat_row_start) begin
        alloc_row_next = alloc_row_reg + 1'b1;
      end
    end
  end

  // ---- Stage A: the accepted transfer ---------------------------------------
  reg                         a_valid_reg;
  reg                         a_header_reg;
  reg                         a_last_reg;
  reg                         a_keep_reg;
  reg                         a_stored_reg;
  reg                         a_odd_reg;
  reg                         a_row_end_reg;
  reg [     BEAT_COUNT_W-1:0] a_beat_reg;
  reg [   LENGTH_BEATS_W-1:0] a_length_beats_reg;
  reg [      `CFX_DROP_W-1:0] a_drop_reg;
  reg [`CFX_BEAT_BYTES_W-1:0] a_bytes_reg;
  reg                         a_crc_good_reg;
  reg [      `CFX_BEAT_W-1:0] a_data_reg;

  // Header of the current frame, held until its next header
  reg [       `CFX_HDR_W-1:0] hdr_reg;
  reg [     `CFX_FLAGS_W-1:0] flags_reg;
  reg [     `CFX_CLASS_W-1:0] class_reg;
  reg [            PTR_W-1:0] handle_reg;

  always @(posedge clk) begin
    if (transfer) begin
      a_beat_reg         <= beat_count_reg;
      a_length_beats_reg <= length_beats_reg;
      a_bytes_reg        <= s_rx_bytes;
      a_crc_good_reg     <= s_rx_crc_good;
      a_data_reg         <= s_rx_data;
    end
    if (header_transfer) begin
      hdr_reg <= {
        s_rx_r_ctl,
        s_rx_d_id,
        s_rx_cs_ctl,
        s_rx_s_id,
        s_rx_type,
        s_rx_f_ctl,
        s_rx_seq_id,
        s_rx_df_ctl,
        s_rx_seq_cnt,
        s_rx_ox_id,
        s_rx_rx_id,
        s_rx_parameter
      };
      flags_reg <= {s_rx_sof_initiate, s_rx_flags};
      class_reg <= rx_class;
      a_drop_reg <= rx_drop;
      handle_reg <= alloc_row_reg;
    end
  end

  // ---- Record and event decisions -------------------------------------------
  reg                            end_pending_reg;
  reg                            end_crc_good_reg;
  reg  [`CFX_FRAME_NUMBER_W-1:0] frame_next_reg;
  reg  [`CFX_FRAME_NUMBER_W-1:0] frame_next_next;
  reg  [`CFX_FRAME_NUMBER_W-1:0] frame_current_reg;
  reg  [`CFX_FRAME_NUMBER_W-1:0] frame_current_next;
  reg                            drop_valid_reg;
  reg  [        `CFX_DROP_W-1:0] drop_reason_reg;
  reg  [`CFX_FRAME_NUMBER_W-1:0] written_frame_reg;

  wire                           header_push;
  wire                           end_push;
  wire                           record_push;
  wire                           record_room;
  wire                           bubble;
  wire                           oversize;
  wire [           `CFX_LEN_W:0] length_sum;
  wire [         `CFX_LEN_W-1:0] length;

  assign header_push = a_valid_reg && a_header_reg && a_keep_reg;
  assign end_push = a_valid_reg && !a_header_reg && a_last_reg && a_keep_reg;
  assign record_push = header_push || end_push || end_pending_reg;

  // A frame without payload pushes its end pass one cycle after its header
  // pass. Holding s_rx_ready low for that cycle keeps one push per cycle.
  assign bubble = header_push && a_last_reg;

  // The stored beat index saturates at MAX_BEATS, which stands for any later
  // beat. The length counts every beat, so an oversize frame still gives the
  // offset that follows it, and saturates at the largest value of the field.
  assign oversize = (a_beat_reg == BEATS_STORED) ||
      ((a_beat_reg == BEAT_FINAL) && (a_bytes_reg > FINAL_BYTES));
  assign length_sum = {1'b0, a_length_beats_reg[LENGTH_BEATS_W-2:0], {BEAT_SHIFT{1'b0}}} +
      {{(`CFX_LEN_W + 1 - `CFX_BEAT_BYTES_W) {1'b0}}, a_bytes_reg};
  assign length = (a_length_beats_reg[LENGTH_BEATS_W-1] || length_sum[`CFX_LEN_W]) ?
      {`CFX_LEN_W{1'b1}} : length_sum[`CFX_LEN_W-1:0];

  always @(*) begin
    frame_next_next    = frame_next_reg;
    frame_current_next = frame_current_reg;
    if (header_push) begin
      frame_next_next    = frame_next_reg + 1'b1;
      frame_current_next = frame_next_reg;
    end
  end

  // ---- Record ---------------------------------------------------------------
  wire [  `CFX_TAG_SET_W-1:0] tag_set;
  wire [`CFX_LOGIN_SET_W-1:0] login_set;
  reg  [     `CFX_RXOP_W-1:0] record;

  cfx_rx_hash #(
      .EXCH_LOG2 (EXCH_LOG2),
      .LOGIN_LOG2(LOGIN_LOG2)
  ) hash (
      .s_id     (hdr_reg[`CFX_HDR_S_ID]),
      .ox_id    (hdr_reg[`CFX_HDR_OX_ID]),
      .tag_set  (tag_set),
      .login_set(login_set)
  );

  always @(*) begin
    record                      = {`CFX_RXOP_W{1'b0}};
    record[`CFX_RXOP_KIND]      = header_push ? `CFX_OP_HEADER : `CFX_OP_END;
    record[`CFX_RXOP_CLASS]     = class_reg;
    record[`CFX_RXOP_HANDLE]    = handle_reg;
    record[`CFX_RXOP_FRAME]     = header_push ? frame_next_reg : frame_current_reg;
    record[`CFX_RXOP_TAG_SET]   = tag_set;
    record[`CFX_RXOP_LOGIN_SET] = login_set;
    record[`CFX_RXOP_FLAGS]     = flags_reg;
    record[`CFX_RXOP_HDR]       = hdr_reg;
    if (end_push) begin
      record[`CFX_RXOP_LENGTH]   = length;
      record[`CFX_RXOP_CRC_GOOD] = a_crc_good_reg;
      record[`CFX_RXOP_OVERSIZE] = oversize;
    end else if (end_pending_reg) begin
      record[`CFX_RXOP_CRC_GOOD] = end_crc_good_reg;
    end
  end

  // ---- Output FIFO ----------------------------------------------------------
  // A transfer accepted now pushes at most one record next cycle and, without
  // payload, one more the cycle after, so two free places are kept.
  wire [FIFO_COUNT_W-1:0] fifo_count;

  // The room check keeps every push off a full FIFO; the bound checker
  // asserts it on this ready.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign record_room = (fifo_count + {{(FIFO_COUNT_W - 1) {1'b0}}, record_push}) <= FIFO_ROOM;

  cfx_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(`CFX_RXOP_W)
  ) record_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(record_push),
      .s_ready(fifo_ready),
      .s_data (record),
      .m_valid(m_op_valid),
      .m_ready(m_op_ready),
      .m_data (m_op_data),
      .count  (fifo_count)
  );

  // ---- Payload rows ---------------------------------------------------------
  // A frame takes consecutive slots of the slot ring, which is released in
  // frame order, and each slot takes a row from the free list. The placement
  // engine returns the rows of a frame once they have been read, ahead of the
  // ring's release where it can.
  reg  [`CFX_PBUF_ROW_W-1:0] row_reg;
  reg  [  `CFX_PBUF_ROW_W:0] rows_in_use_reg;

  wire [          PTR_W-1:0] slots_in_use;
  wire [`CFX_PBUF_ROW_W-1:0] alloc_row;
  wire [  `CFX_PBUF_ROW_W:0] rows_taken;
  wire [  `CFX_PBUF_ROW_W:0] slots_scaled;
  wire                       row_available;
  wire                       alloc_take;
  wire                       next_beat_needs_row;
  wire                       map_valid;
  wire                       map_ready;
  wire [`CFX_PBUF_ROW_W-1:0] map_row;
  wire                       rows_busy;
  wire                       pbuf_busy;

  assign alloc_take = beat_transfer && beat_row_start;

  cfx_rx_rows rows (
      .clk          (clk),
      .rst          (rst),
      .alloc_take   (alloc_take),
      .alloc_slot   (alloc_row_reg[`CFX_PBUF_SLOT_W-1:0]),
      .alloc_row    (alloc_row),
      .row_available(row_available),
      .s_read_valid (s_pbuf_rd_valid),
      .s_read_ready (s_pbuf_rd_ready),
      .s_read_slot  (s_pbuf_rd_row),
      .m_read_valid (map_valid),
      .m_read_ready (map_ready),
      .m_read_row   (map_row),
      .release_row  (s_pbuf_release_row),
      .s_free_valid (s_free_valid),
      .free_room    (free_room),
      .s_free_start (s_free_start),
      .s_free_end   (s_free_end),
      .free_go      (free_go),
      .rows_in_use  (rows_taken),
      .busy         (rows_busy)
  );

  always @(posedge clk) begin
    if (alloc_take) begin
      row_reg <= alloc_row;
    end
  end

  cfx_rx_pbuf pbuf (
      .clk            (clk),
      .rst            (rst),
      .s_beat_valid   (a_valid_reg && a_stored_reg),
      .s_beat_odd     (a_odd_reg),
      .s_beat_row_end (a_row_end_reg),
      .s_beat_row     (row_reg),
      .s_beat_data    (a_data_reg),
      .s_pbuf_rd_valid(map_valid),
      .s_pbuf_rd_ready(map_ready),
      .s_pbuf_rd_row  (map_row),
      .m_pbuf_rd_valid(m_pbuf_rd_valid),
      .m_pbuf_rd_data (m_pbuf_rd_data),
      .pbuf_write_row (pbuf_write_row),
      .busy           (pbuf_busy)
  );

  // Every allocated slot counts as in use until the placement engine releases
  // it. A full ring holds CFX_PBUF_SLOTS slots, which sets the top bit of the
  // count. The use reported to the placement engine is the larger of the
  // rows taken and a quarter of the slots taken.
  assign slots_in_use = alloc_row_reg - s_pbuf_release_row;
  assign slots_scaled = slots_in_use[PTR_W-1:PTR_W-`CFX_PBUF_ROW_W-1];
  assign next_beat_needs_row = in_frame_reg && frame_keep_reg &&
      (beat_count_reg < BEATS_STORED) && !beat_count_reg[0];

  assign s_rx_ready = !rst && init_done && cfg_rx_enable && record_room && !bubble &&
      !(next_beat_needs_row && (slots_in_use[PTR_W-1] || !row_available));

  always @(posedge clk) begin
    if (rst) begin
      rows_in_use_reg <= {(`CFX_PBUF_ROW_W + 1) {1'b0}};
    end else begin
      rows_in_use_reg <= (rows_taken > slots_scaled) ? rows_taken : slots_scaled;
    end
  end

  assign rows_in_use = rows_in_use_reg;

  // ---- Registers ------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      in_frame_reg      <= 1'b0;
      frame_keep_reg    <= 1'b0;
      beat_count_reg    <= {BEAT_COUNT_W{1'b0}};
      length_beats_reg  <= {LENGTH_BEATS_W{1'b0}};
      alloc_row_reg     <= {PTR_W{1'b0}};
      a_valid_reg       <= 1'b0;
      a_header_reg      <= 1'b0;
      a_last_reg        <= 1'b0;
      a_keep_reg        <= 1'b0;
      a_stored_reg      <= 1'b0;
      a_odd_reg         <= 1'b0;
      a_row_end_reg     <= 1'b0;
      end_pending_reg   <= 1'b0;
      end_crc_good_reg  <= 1'b0;
      frame_next_reg    <= {`CFX_FRAME_NUMBER_W{1'b0}};
      frame_current_reg <= {`CFX_FRAME_NUMBER_W{1'b0}};
      drop_valid_reg    <= 1'b0;
      drop_reason_reg   <= `CFX_DROP_NONE;
      written_frame_reg <= {`CFX_FRAME_NUMBER_W{1'b0}};
    end else begin
      in_frame_reg      <= in_frame_next;
      frame_keep_reg    <= frame_keep_next;
      beat_count_reg    <= beat_count_next;
      length_beats_reg  <= length_beats_next;
      alloc_row_reg     <= alloc_row_next;
      a_valid_reg       <= header_transfer || beat_transfer;
      a_header_reg      <= header_transfer;
      a_last_reg        <= s_rx_last;
      a_keep_reg        <= header_transfer ? (rx_drop == `CFX_DROP_NONE) : frame_keep_reg;
      a_stored_reg      <= beat_transfer && beat_stored;
      a_odd_reg         <= beat_count_reg[0];
      a_row_end_reg     <= beat_row_end;
      end_pending_reg   <= bubble;
      end_crc_good_reg  <= bubble ? a_crc_good_reg : end_crc_good_reg;
      frame_next_reg    <= frame_next_next;
      frame_current_reg <= frame_current_next;
      // A dropped frame is counted at its last transfer, where its CRC flag
      // arrives, because a bad CRC outranks the header reason.
      drop_valid_reg    <= a_valid_reg && a_last_reg && !a_keep_reg;
      drop_reason_reg   <= a_crc_good_reg ? a_drop_reg : `CFX_DROP_CRC;
      // The final row of a frame is written while its last transfer is in
      // stage A, so the count moves with the row pointer.
      if (a_valid_reg && a_last_reg && a_keep_reg) begin
        written_frame_reg <= written_frame_reg + 1'b1;
      end
    end
  end

  assign pbuf_write_frame = written_frame_reg;

  assign m_drop_valid = drop_valid_reg;
  assign m_drop_reason = drop_reason_reg;

  assign busy = a_valid_reg || end_pending_reg || m_op_valid || drop_valid_reg || pbuf_busy ||
      rows_busy;

endmodule
