// ============================================================================
// cfx_place_frame.v : one planning slot, bursts of a frame
// ============================================================================
`include "cfx_defs.vh"

module cfx_place_frame #(
    parameter MAX_PAYLOAD = 2112,
    parameter SEQUENCE_W  = 20,
    parameter INDEX_W     = 10
) (
    input wire clk,
    input wire rst,

    // ---- Frame context -----------------------------------------------------
    input wire                           load,
    input wire [            INDEX_W-1:0] load_index,
    input wire [      `CFX_HANDLE_W-1:0] load_known_rows,
    input wire [        `CFX_DEST_W-1:0] s_context_dest,
    input wire                           s_context_mode,
    input wire [         SEQUENCE_W-1:0] s_context_sequence,
    input wire [           `CFX_LEN_W:0] s_context_limit,
    input wire [                    1:0] s_context_fill,
    input wire [`CFX_FRAME_NUMBER_W-1:0] s_context_number,
    input wire [      `CFX_HANDLE_W-1:0] s_context_handle,
    input wire [        `CFX_ADDR_W-1:0] s_context_addr,
    input wire [ `CFX_PAGE_NUMBER_W-1:0] s_context_page1,
    input wire                           s_context_cross,
    input wire [           `CFX_LEN_W:0] s_context_first_bytes,

    // ---- Payload buffer progress (registered copies) -----------------------
    input wire [      `CFX_HANDLE_W-1:0] last_write_row,
    input wire [`CFX_FRAME_NUMBER_W-1:0] last_write_frame,

    // ---- Verdict -----------------------------------------------------------
    input  wire                          verdict_valid,
    output wire                          take,
    input  wire                          verdict_write,
    input  wire [        `CFX_LEN_W-1:0] verdict_length,
    input  wire [`CFX_PAGE_NUMBER_W-1:0] verdict_slot_page,
    input  wire                          ring_ready,

    // ---- Stop of this frame ------------------------------------------------
    input wire stop_hit,

    // ---- Burst path --------------------------------------------------------
    input  wire hold_bursts,
    input  wire hold_complete,
    input  wire throttle,
    input  wire grant,
    output wire want,
    output wire emit,
    output wire complete,
    output wire stop_mark,

    // ---- Frame state -------------------------------------------------------
    output wire                  frame_valid,
    output wire                  verdict_in,
    output wire                  counted,
    output wire                  data_frame,
    output wire                  ring_frame,
    output wire                  cut_data,
    output wire [SEQUENCE_W-1:0] frame_sequence,
    output wire [   INDEX_W-1:0] index,

    // ---- Burst fields ------------------------------------------------------
    output wire [           `CFX_LEN_W:0] burst_start,
    output wire [           `CFX_LEN_W:0] burst_bytes,
    output wire [`CFX_UNS_SLOT_SHIFT-1:0] burst_addr_low,
    output wire [ `CFX_PAGE_NUMBER_W-1:0] burst_addr_high,
    output wire [`CFX_FRAME_NUMBER_W-1:0] burst_number,
    output wire                           burst_frame_start,
    output wire [      `CFX_HANDLE_W-1:0] burst_release_row,
    output wire [      `CFX_HANDLE_W-1:0] burst_handle,
    output wire                           emitted
);

  // ---- Sizes -----------------------------------------------------------------
  localparam BYTE_W = `CFX_LEN_W + 1;
  localparam PAGE_W = `CFX_PAGE_NUMBER_W;
  localparam ROW_BYTES_LOG2 = 6;
  localparam BEAT_BYTES_LOG2 = 5;
  localparam LANE_W = `CFX_BEAT_BYTES_W - 1;
  localparam KNOWN_W = `CFX_HANDLE_W + ROW_BYTES_LOG2;
  localparam BURST_BYTES = 512;
  localparam PAGE_OFFSET_W = `CFX_UNS_SLOT_SHIFT;
  localparam PAGE_BYTES = 4096;
  localparam PAGE_BEATS_W = PAGE_OFFSET_W - BEAT_BYTES_LOG2;
  localparam STORED_ROWS_W = `CFX_LEN_W - ROW_BYTES_LOG2 + 1;
  localparam RING_PAYLOAD_OFFSET = `CFX_UNS_DESC_BYTES;
  localparam THROTTLE_BYTES = 2 << BEAT_BYTES_LOG2;
  localparam [BYTE_W-1:0] PAYLOAD_MAX = MAX_PAYLOAD[BYTE_W-1:0];
  localparam [BYTE_W-1:0] BYTE_LIMIT = {BYTE_W{1'b1}};

  // ---- Frame -----------------------------------------------------------------
  reg                            frame_valid_reg;
  reg  [        `CFX_DEST_W-1:0] dest_reg;
  reg                            mode_reg;
  reg  [         SEQUENCE_W-1:0] sequence_reg;
  reg  [             BYTE_W-1:0] limit_reg;
  reg  [                    1:0] fill_reg;
  reg  [`CFX_FRAME_NUMBER_W-1:0] number_reg;
  reg  [      `CFX_HANDLE_W-1:0] handle_reg;
  reg                            cross_reg;
  reg  [             PAGE_W-1:0] page1_reg;
  reg                            second_page_reg;
  reg  [             BYTE_W-1:0] segment_end_reg;
  reg  [             BYTE_W-1:0] position_reg;
  reg  [      PAGE_OFFSET_W-1:0] addr_low_reg;
  reg  [             PAGE_W-1:0] addr_high_reg;
  reg  [             PAGE_W-1:0] addr_next_page_reg;
  reg                            verdict_reg;
  reg                            discard_reg;
  reg  [             BYTE_W-1:0] end_reg;
  reg  [      `CFX_HANDLE_W-1:0] release_row_reg;
  reg  [      `CFX_HANDLE_W-1:0] known_rows_reg;
  reg                            open_delay1_reg;
  reg                            open_delay2_reg;
  reg  [             BYTE_W-1:0] allowed_reg;
  reg                            frame_start_reg;
  reg                            emitted_reg;
  reg                            stopped_reg;
  reg                            counted_reg;
  reg  [            INDEX_W-1:0] index_reg;

  reg                            frame_valid_next;
  reg  [        `CFX_DEST_W-1:0] dest_next;
  reg                            mode_next;
  reg  [         SEQUENCE_W-1:0] sequence_next;
  reg  [             BYTE_W-1:0] limit_next;
  reg  [                    1:0] fill_next;
  reg  [`CFX_FRAME_NUMBER_W-1:0] number_next;
  reg  [      `CFX_HANDLE_W-1:0] handle_next;
  reg                            cross_next;
  reg  [             PAGE_W-1:0] page1_next;
  reg                            second_page_next;
  reg  [             BYTE_W-1:0] segment_end_next;
  reg  [             BYTE_W-1:0] position_next;
  reg  [      PAGE_OFFSET_W-1:0] addr_low_next;
  reg  [             PAGE_W-1:0] addr_high_next;
  reg  [             PAGE_W-1:0] addr_next_page_next;
  reg                            verdict_next;
  reg                            discard_next;
  reg  [             BYTE_W-1:0] end_next;
  reg  [      `CFX_HANDLE_W-1:0] release_row_next;
  reg  [      `CFX_HANDLE_W-1:0] known_rows_next;
  reg                            open_delay1_next;
  reg                            open_delay2_next;
  reg  [             BYTE_W-1:0] allowed_next;
  reg                            frame_start_next;
  reg                            emitted_next;
  reg                            stopped_next;
  reg                            counted_next;

  // ---- Known rows of a frame still being stored ------------------------------
  // While ingress stores frame f, every row from its handle up to the write
  // row is a full row of f. The count is frozen when the frame closes, since
  // the final row may hold fill bytes or belong to the next frame.
  wire                           frame_open;
  wire [      `CFX_HANDLE_W-1:0] open_rows;
  wire [            KNOWN_W-1:0] known_bytes;
  wire [            KNOWN_W-1:0] fill_guard;
  wire [            KNOWN_W-1:0] known_data;
  wire [            KNOWN_W-1:0] limit_wide;
  wire [             BYTE_W-1:0] known_capped;

  assign frame_open = (last_write_frame == number_reg);
  assign open_rows = last_write_row - handle_reg;
  assign known_bytes = {known_rows_reg, {ROW_BYTES_LOG2{1'b0}}};
  assign limit_wide = {{(KNOWN_W - BYTE_W) {1'b0}}, limit_reg};
  assign cut_data = (dest_reg == `CFX_DEST_DATA) && (mode_reg == `CFX_MODE_CUT);

  // fill bytes can reach back fill-1 bytes into the last known row
  assign fill_guard = (fill_reg == 2'd0) ? {KNOWN_W{1'b0}} :
                      {{(KNOWN_W - 2) {1'b0}}, fill_reg - 2'd1};
  assign known_data = (known_bytes > fill_guard) ? known_bytes - fill_guard : {KNOWN_W{1'b0}};
  assign known_capped = (known_data > limit_wide) ? limit_reg : known_data[BYTE_W-1:0];

  // ---- Burst size ------------------------------------------------------------
  localparam LAST_FULL_BURST = (PAGE_BYTES - BURST_BYTES) >> BEAT_BYTES_LOG2;
  localparam [PAGE_BEATS_W-1:0] LAST_FULL_BURST_BEAT = LAST_FULL_BURST[PAGE_BEATS_W-1:0];
  localparam [BYTE_W-1:0] PAGE_BYTES_WIDE = PAGE_BYTES;
  localparam [BYTE_W-1:0] BURST_BYTES_WIDE = BURST_BYTES;
  localparam [BYTE_W-1:0] THROTTLE_BYTES_WIDE = THROTTLE_BYTES;

  wire [      BYTE_W-1:0] end_bound;
  wire [      BYTE_W-1:0] room_allowed;
  wire [      BYTE_W-1:0] room_segment;
  wire [PAGE_BEATS_W-1:0] addr_beat;
  wire                    near_page_end;
  wire [      BYTE_W-1:0] page_room;
  wire [      BYTE_W-1:0] addr_lane;
  wire [      BYTE_W-1:0] burst_room;
  wire [      BYTE_W-1:0] throttle_room;
  wire [      BYTE_W-1:0] room_burst;
  wire [      BYTE_W-1:0] room_limited;
  wire [      BYTE_W-1:0] room_shape;
  wire [      BYTE_W-1:0] bytes;
  wire                    allowed_cut;

  assign end_bound     = verdict_reg ? end_reg : allowed_reg;
  assign room_segment  = segment_end_reg - position_reg;
  assign addr_beat     = addr_low_reg[PAGE_OFFSET_W-1:BEAT_BYTES_LOG2];
  assign near_page_end = (addr_beat > LAST_FULL_BURST_BEAT);
  assign page_room     = PAGE_BYTES_WIDE - {1'b0, addr_low_reg};
  assign addr_lane     = {{(BYTE_W - LANE_W) {1'b0}}, addr_low_reg[LANE_W-1:0]};
  assign burst_room    = BURST_BYTES_WIDE - addr_lane;
  assign throttle_room = THROTTLE_BYTES_WIDE - addr_lane;
  assign room_burst    = near_page_end ? page_room : burst_room;

  // A throttled burst ends within two beats, so it holds the write channel
  // for at most two cycles ahead of a cut-through burst.
  assign room_limited  = (throttle && (throttle_room < room_burst)) ? throttle_room : room_burst;
  assign room_shape    = (room_segment < room_limited) ? room_segment : room_limited;

  assign room_allowed  = (end_bound > position_reg) ? end_bound - position_reg : {BYTE_W{1'b0}};
  assign allowed_cut   = (room_allowed <= room_shape);
  assign bytes         = allowed_cut ? room_allowed : room_shape;

  // A burst cut only by the known bytes waits for more rows unless that end is
  // final: verdict in, frame closed at ingress, or the write limit reached.
  wire shaped;
  wire end_final;
  wire may_write;
  wire emit_ready;
  wire frame_end;
  wire complete_ready;
  wire stop_ready;
  wire take_slot;

  assign shaped = (room_shape <= room_allowed);
  assign end_final = verdict_reg || !open_delay2_reg || (allowed_reg == limit_reg);
  assign may_write = verdict_reg || cut_data;

  // A verdict taken this cycle holds the burst back, so a discard verdict
  // reaches every burst of its frame.
  assign emit_ready = frame_valid_reg && !discard_reg && !stopped_reg && may_write &&
                      (bytes != {BYTE_W{1'b0}}) && (shaped || end_final) && !take && !hold_bursts;

  // With the verdict in, the frame ends with the burst that reaches the
  // allowed end. The size compare tells this without an adder.
  assign frame_end = discard_reg || (room_allowed == {BYTE_W{1'b0}}) || (emit_ready && allowed_cut);
  assign complete_ready = frame_valid_reg && verdict_reg && frame_end && !hold_complete;
  assign stop_ready = frame_valid_reg && stopped_reg && !counted_reg && !complete_ready &&
                      !hold_complete;

  assign want = emit_ready || complete_ready || stop_ready;
  assign emit = emit_ready && grant;
  assign complete = complete_ready && grant;
  assign stop_mark = stop_ready && grant;

  assign take_slot = (dest_reg == `CFX_DEST_RING) && verdict_write;
  assign take = frame_valid_reg && !verdict_reg && verdict_valid && (!take_slot || ring_ready);

  wire [     BYTE_W-1:0] position_after;
  wire [PAGE_OFFSET_W:0] addr_low_sum;
  wire                   segment_done;

  assign position_after = position_reg + bytes;
  assign addr_low_sum   = {1'b0, addr_low_reg} + bytes[PAGE_OFFSET_W:0];
  assign segment_done   = !second_page_reg && cross_reg && (bytes == room_segment);

  // ---- Verdict ---------------------------------------------------------------
  localparam [BYTE_W-1:0] ROW_ROUND = (1 << ROW_BYTES_LOG2) - 1;

  wire [   `CFX_LEN_W-1:0] fill_wide;
  wire [   `CFX_LEN_W-1:0] stored_length;
  wire [   `CFX_LEN_W-1:0] data_length;
  wire [       BYTE_W-1:0] data_end;
  wire [       BYTE_W-1:0] data_end_safe;
  wire [       BYTE_W-1:0] stored_round_rows;
  wire [STORED_ROWS_W-1:0] stored_rows;

  assign fill_wide = {{(`CFX_LEN_W - 2) {1'b0}}, fill_reg};
  assign stored_length = ({1'b0, verdict_length} > PAYLOAD_MAX) ?
                         PAYLOAD_MAX[`CFX_LEN_W-1:0] : verdict_length;
  assign data_length = (verdict_length > fill_wide) ? verdict_length - fill_wide :
                                                      {`CFX_LEN_W{1'b0}};
  assign data_end = ({1'b0, data_length} < limit_reg) ? {1'b0, data_length} : limit_reg;
  assign data_end_safe = (data_end < position_reg) ? position_reg : data_end;
  assign stored_round_rows = {1'b0, stored_length} + ROW_ROUND;
  assign stored_rows = stored_round_rows[BYTE_W-1:ROW_BYTES_LOG2];

  // ---- Frame state -----------------------------------------------------------
  always @(*) begin
    frame_valid_next    = frame_valid_reg;
    dest_next           = dest_reg;
    mode_next           = mode_reg;
    sequence_next       = sequence_reg;
    limit_next          = limit_reg;
    fill_next           = fill_reg;
    number_next         = number_reg;
    handle_next         = handle_reg;
    cross_next          = cross_reg;
    page1_next          = page1_reg;
    second_page_next    = second_page_reg;
    segment_end_next    = segment_end_reg;
    position_next       = position_reg;
    addr_low_next       = addr_low_reg;
    addr_high_next      = addr_high_reg;
    addr_next_page_next = addr_next_page_reg;
    verdict_next        = verdict_reg;
    discard_next        = discard_reg;
    end_next            = end_reg;
    release_row_next    = release_row_reg;
    known_rows_next     = known_rows_reg;
    open_delay1_next    = frame_open;
    open_delay2_next    = open_delay1_reg;
    allowed_next        = cut_data ? known_capped : {BYTE_W{1'b0}};
    frame_start_next    = frame_start_reg;
    emitted_next        = emitted_reg;
    stopped_next        = stopped_reg || stop_hit;
    counted_next        = counted_reg || stop_mark;

    if (frame_valid_reg && frame_open) begin
      known_rows_next = open_rows;
    end

    // bursts
    if (emit) begin
      position_next    = position_after;
      frame_start_next = 1'b0;
      emitted_next     = 1'b1;
      if (segment_done) begin
        second_page_next = 1'b1;
        addr_high_next   = page1_reg;
        addr_low_next    = {PAGE_OFFSET_W{1'b0}};
        segment_end_next = BYTE_LIMIT;
      end else begin
        addr_low_next = addr_low_sum[PAGE_OFFSET_W-1:0];
        if (addr_low_sum[PAGE_OFFSET_W]) begin
          addr_high_next = addr_next_page_reg;
        end
      end
    end

    // verdict
    if (take) begin
      verdict_next     = 1'b1;
      release_row_next = handle_reg + {{(`CFX_HANDLE_W - STORED_ROWS_W) {1'b0}}, stored_rows};
      case (dest_reg)
        `CFX_DEST_DATA: begin
          discard_next = !verdict_write || stopped_reg;
          end_next     = data_end_safe;
        end
        `CFX_DEST_RING: begin
          discard_next     = !verdict_write;
          end_next         = {1'b0, stored_length};
          addr_high_next   = verdict_slot_page;
          addr_low_next    = RING_PAYLOAD_OFFSET[PAGE_OFFSET_W-1:0];
          segment_end_next = BYTE_LIMIT;
        end
        default: begin
          discard_next = 1'b1;
          end_next     = position_reg;
        end
      endcase
    end

    if (complete) begin
      frame_valid_next = 1'b0;
    end

    // next frame
    if (load) begin
      frame_valid_next    = 1'b1;
      dest_next           = s_context_dest;
      mode_next           = s_context_mode;
      sequence_next       = s_context_sequence;
      limit_next          = s_context_limit;
      fill_next           = s_context_fill;
      number_next         = s_context_number;
      handle_next         = s_context_handle;
      cross_next          = s_context_cross;
      page1_next          = s_context_page1;
      second_page_next    = 1'b0;
      segment_end_next    = s_context_cross ? s_context_first_bytes : BYTE_LIMIT;
      position_next       = {BYTE_W{1'b0}};
      addr_low_next       = s_context_addr[PAGE_OFFSET_W-1:0];
      addr_high_next      = s_context_addr[`CFX_ADDR_W-1:PAGE_OFFSET_W];
      addr_next_page_next = s_context_addr[`CFX_ADDR_W-1:PAGE_OFFSET_W] + 1'b1;
      verdict_next        = 1'b0;
      discard_next        = 1'b0;
      end_next            = {BYTE_W{1'b0}};
      known_rows_next     = load_known_rows;
      open_delay1_next    = 1'b1;
      open_delay2_next    = 1'b1;
      allowed_next        = {BYTE_W{1'b0}};
      frame_start_next    = 1'b1;
      emitted_next        = 1'b0;
      stopped_next        = 1'b0;
      counted_next        = 1'b0;
    end
  end

  // ---- Outputs ---------------------------------------------------------------
  assign frame_valid       = frame_valid_reg;
  assign verdict_in        = verdict_reg;
  assign counted           = counted_reg;
  assign data_frame        = (dest_reg == `CFX_DEST_DATA);
  assign ring_frame        = (dest_reg == `CFX_DEST_RING);
  assign frame_sequence    = sequence_reg;
  assign index             = index_reg;

  assign burst_start       = position_reg;
  assign burst_bytes       = bytes;
  assign burst_addr_low    = addr_low_reg;
  assign burst_addr_high   = addr_high_reg;
  assign burst_number      = number_reg;
  assign burst_frame_start = frame_start_reg;
  assign burst_release_row = release_row_reg;
  assign burst_handle      = handle_reg;
  assign emitted           = emitted_reg;

  wire unused_bits;

  assign unused_bits = &{1'b0, stored_round_rows[ROW_BYTES_LOG2-1:0], addr_low_sum[0]};

  // ---- Registers -------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      frame_valid_reg <= 1'b0;
    end else begin
      frame_valid_reg <= frame_valid_next;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      index_reg <= load_index;
    end

    dest_reg           <= dest_next;
    mode_reg           <= mode_next;
    sequence_reg       <= sequence_next;
    limit_reg          <= limit_next;
    fill_reg           <= fill_next;
    number_reg         <= number_next;
    handle_reg         <= handle_next;
    cross_reg          <= cross_next;
    page1_reg          <= page1_next;
    second_page_reg    <= second_page_next;
    segment_end_reg    <= segment_end_next;
    position_reg       <= position_next;
    addr_low_reg       <= addr_low_next;
    addr_high_reg      <= addr_high_next;
    addr_next_page_reg <= addr_next_page_next;
    verdict_reg        <= verdict_next;
    discard_reg        <= discard_next;
    end_reg            <= end_next;
    release_row_reg    <= release_row_next;
    known_rows_reg     <= known_rows_next;
    open_delay1_reg    <= open_delay1_next;
    open_delay2_reg    <= open_delay2_next;
    allowed_reg        <= allowed_next;
    frame_start_reg    <= frame_start_next;
    emitted_reg        <= emitted_next;
    stopped_reg        <= stopped_next;
    counted_reg        <= counted_next;
  end

endmodule
