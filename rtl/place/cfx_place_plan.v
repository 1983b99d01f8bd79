// ============================================================================
// cfx_place_plan.v : frame burst planning and buffer release points
// ============================================================================
`include "cfx_defs.vh"

module cfx_place_plan #(
    parameter MAX_PAYLOAD = 2112,
    parameter SEQUENCE_W  = 20,
    parameter INDEX_W     = 10
) (
    input wire clk,
    input wire rst,

    // ---- Frame contexts ----------------------------------------------------
    input  wire                           s_context_valid,
    output wire                           s_context_ready,
    input  wire [        `CFX_DEST_W-1:0] s_context_dest,
    input  wire                           s_context_mode,
    input  wire [         SEQUENCE_W-1:0] s_context_sequence,
    input  wire [           `CFX_LEN_W:0] s_context_limit,
    input  wire [                    1:0] s_context_fill,
    input  wire [`CFX_FRAME_NUMBER_W-1:0] s_context_number,
    input  wire [      `CFX_HANDLE_W-1:0] s_context_handle,
    input  wire [        `CFX_ADDR_W-1:0] s_context_addr,
    input  wire [ `CFX_PAGE_NUMBER_W-1:0] s_context_page1,
    input  wire                           s_context_cross,
    input  wire [           `CFX_LEN_W:0] s_context_first_bytes,

    // ---- Verdicts ----------------------------------------------------------
    input  wire                       s_verdict_valid,
    output wire                       s_verdict_ready,
    input  wire                       s_verdict_write,
    input  wire [     `CFX_LEN_W-1:0] s_verdict_length,
    input  wire [`CFX_UNS_SLOT_W-1:0] s_verdict_slot,
    input  wire [     `CFX_HDR_W-1:0] s_verdict_header,
    input  wire [   `CFX_FLAGS_W-1:0] s_verdict_flags,
    input  wire [               15:0] s_verdict_rx_id,
    input  wire [   `CFX_CLASS_W-1:0] s_verdict_class,

    // ---- Cut-through frames stopped by their exchange's end ----------------
    input  wire               s_stop_valid,
    output wire               s_stop_ready,
    input  wire [INDEX_W-1:0] s_stop_frame,

    // ---- Payload buffer progress (registered copies) -----------------------
    input wire [      `CFX_HANDLE_W-1:0] write_row,
    input wire [`CFX_FRAME_NUMBER_W-1:0] write_frame,
    input wire [        `CFX_ADDR_W-1:0] cfg_uns_base,

    // ---- Bursts and frame ends ---------------------------------------------
    output wire                           m_burst_valid,
    input  wire                           m_burst_ready,
    output wire                           m_burst_write,
    output wire                           m_burst_ring,
    output wire [           `CFX_LEN_W:0] m_burst_start,
    output wire [           `CFX_LEN_W:0] m_burst_bytes,
    output wire [`CFX_UNS_SLOT_SHIFT-1:0] m_burst_addr_low,
    output wire [ `CFX_PAGE_NUMBER_W-1:0] m_burst_addr_high,
    output wire [`CFX_FRAME_NUMBER_W-1:0] m_burst_number,
    output wire                           m_burst_frame_start,
    output wire                           m_burst_complete,
    output wire                           m_burst_count,
    output wire [      `CFX_HANDLE_W-1:0] m_burst_release_row,
    output wire [         SEQUENCE_W-1:0] m_burst_sequence,
    output wire [            INDEX_W-1:0] m_burst_index,
    output wire [      `CFX_HANDLE_W-1:0] m_burst_handle,

    // ---- Ring slots --------------------------------------------------------
    output wire                       m_ring_valid,
    input  wire                       m_ring_ready,
    output wire [`CFX_UNS_SLOT_W-1:0] m_ring_slot,
    output wire [     `CFX_HDR_W-1:0] m_ring_header,
    output wire [     `CFX_LEN_W-1:0] m_ring_length,
    output wire [               15:0] m_ring_rx_id,
    output wire [   `CFX_FLAGS_W-1:0] m_ring_flags,
    output wire [   `CFX_CLASS_W-1:0] m_ring_class,
    output wire [                2:0] m_ring_bursts,
    output wire [        INDEX_W-1:0] m_ring_frame,

    // ---- Discarded cut-through frames --------------------------------------
    output wire                           kill_valid,
    output wire [`CFX_FRAME_NUMBER_W-1:0] kill_frame,

    output wire busy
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
  localparam SLOT_INDEX_W = `CFX_UNS_SLOT_W - 1;
  localparam PAGE_BYTES = 4096;
  localparam PAGE_BEATS_W = PAGE_OFFSET_W - BEAT_BYTES_LOG2;
  localparam STORED_ROWS_W = `CFX_LEN_W - ROW_BYTES_LOG2 + 1;
  localparam RING_PAYLOAD_OFFSET = `CFX_UNS_DESC_BYTES;
  localparam [BYTE_W-1:0] PAYLOAD_MAX = MAX_PAYLOAD[BYTE_W-1:0];
  localparam [BYTE_W-1:0] BYTE_LIMIT = {BYTE_W{1'b1}};

  // ---- Registered buffer progress --------------------------------------------
  reg                            closed_valid_reg;
  reg  [`CFX_FRAME_NUMBER_W-1:0] closed_frame_reg;
  reg  [      `CFX_HANDLE_W-1:0] closed_row_reg;
  reg  [      `CFX_HANDLE_W-1:0] last_write_row_reg;
  reg  [`CFX_FRAME_NUMBER_W-1:0] last_write_frame_reg;

  // ---- Current frame ---------------------------------------------------------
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
  reg  [            INDEX_W-1:0] next_index_reg;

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
  wire [      `CFX_HANDLE_W-1:0] closed_rows_of_context;
  wire                           context_closed_known;
  wire                           context_storing;
  wire [      `CFX_HANDLE_W-1:0] storing_rows_of_context;
  wire [            KNOWN_W-1:0] known_bytes;
  wire [            KNOWN_W-1:0] fill_guard;
  wire [            KNOWN_W-1:0] known_data;
  wire [            KNOWN_W-1:0] limit_wide;
  wire [             BYTE_W-1:0] known_capped;
  wire                           cut_data;

  assign frame_open = (last_write_frame_reg == number_reg);
  assign open_rows = last_write_row_reg - handle_reg;
  assign closed_rows_of_context = closed_row_reg - s_context_handle;
  assign known_bytes = {known_rows_reg, {ROW_BYTES_LOG2{1'b0}}};
  assign limit_wide = {{(KNOWN_W - BYTE_W) {1'b0}}, limit_reg};
  assign cut_data = (dest_reg == `CFX_DEST_DATA) && (mode_reg == `CFX_MODE_CUT);

  assign context_closed_known = closed_valid_reg && (closed_frame_reg == s_context_number);

  // A frame that loads while it is stored, or in the cycle its final row is
  // written and before the closed-frame register names it, takes the rows up
  // to the last write row.
  assign context_storing = (last_write_frame_reg == s_context_number);
  assign storing_rows_of_context = last_write_row_reg - s_context_handle;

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

  wire [      BYTE_W-1:0] end_bound;
  wire [      BYTE_W-1:0] room_allowed;
  wire [      BYTE_W-1:0] room_segment;
  wire [PAGE_BEATS_W-1:0] addr_beat;
  wire                    near_page_end;
  wire [      BYTE_W-1:0] page_room;
  wire [      BYTE_W-1:0] addr_lane;
  wire [      BYTE_W-1:0] burst_room;
  wire [      BYTE_W-1:0] room_burst;
  wire [      BYTE_W-1:0] room_shape;
  wire [      BYTE_W-1:0] burst_bytes;
  wire                    allowed_cut;

  assign end_bound     = verdict_reg ? end_reg : allowed_reg;
  assign room_segment  = segment_end_reg - position_reg;
  assign addr_beat     = addr_low_reg[PAGE_OFFSET_W-1:BEAT_BYTES_LOG2];
  assign near_page_end = (addr_beat > LAST_FULL_BURST_BEAT);
  assign page_room     = PAGE_BYTES_WIDE - {1'b0, addr_low_reg};
  assign addr_lane     = {{(BYTE_W - LANE_W) {1'b0}}, addr_low_reg[LANE_W-1:0]};
  assign burst_room    = BURST_BYTES_WIDE - addr_lane;
  assign room_burst    = near_page_end ? page_room : burst_room;
  assign room_shape    = (room_segment < room_burst) ? room_segment : room_burst;

  assign room_allowed  = (end_bound > position_reg) ? end_bound - position_reg : {BYTE_W{1'b0}};
  assign allowed_cut   = (room_allowed <= room_shape);
  assign burst_bytes   = allowed_cut ? room_allowed : room_shape;

  // A burst cut only by the known bytes waits for more rows unless that end is
  // final: verdict in, frame closed at ingress, or the write limit reached.
  wire shaped;
  wire end_final;
  wire may_write;
  wire take;
  wire emit;

  assign shaped = (room_shape <= room_allowed);
  assign end_final = verdict_reg || !open_delay2_reg || (allowed_reg == limit_reg);
  assign may_write = verdict_reg || cut_data;

  // A verdict taken this cycle holds the burst back, so a discard verdict
  // reaches every burst of its frame.
  assign emit = frame_valid_reg && !discard_reg && !stopped_reg && may_write &&
                (burst_bytes != {BYTE_W{1'b0}}) && (shaped || end_final) && m_burst_ready && !take;

  wire [     BYTE_W-1:0] position_after;
  wire [PAGE_OFFSET_W:0] addr_low_sum;
  wire                   segment_done;
  wire                   frame_end;
  wire                   complete;
  wire                   stop_mark;
  wire                   take_slot;
  wire                   load;

  assign position_after = position_reg + (emit ? burst_bytes : {BYTE_W{1'b0}});
  assign addr_low_sum = {1'b0, addr_low_reg} + burst_bytes[PAGE_OFFSET_W:0];
  assign segment_done = emit && !second_page_reg && cross_reg && (burst_bytes == room_segment);
  // With the verdict in, the frame ends with the burst that reaches the
  // allowed end. The size compare tells this without an adder.
  assign frame_end = discard_reg || (room_allowed == {BYTE_W{1'b0}}) || (emit && allowed_cut);
  assign complete = frame_valid_reg && verdict_reg && frame_end && m_burst_ready;
  assign stop_mark = frame_valid_reg && stopped_reg && !counted_reg && !complete && m_burst_ready;
  assign take_slot = (dest_reg == `CFX_DEST_RING) && s_verdict_write;
  assign load = s_context_valid && (!frame_valid_reg || complete);

  assign take = frame_valid_reg && !verdict_reg && s_verdict_valid && (!take_slot || m_ring_ready);
  assign s_context_ready = load;
  assign s_verdict_ready = take;

  // ---- Stopped frames --------------------------------------------------------
  // A stopped frame emits no further burst and sends one mark down the burst
  // path in place of its completion, which counts it as planned for the
  // events. Its verdict, which comes later, completes it as a discard and
  // releases its rows. Stops name frames in index order.
  wire               stop_head_valid;
  wire [INDEX_W-1:0] stop_head_frame;
  wire               stop_head_current;
  wire               stop_pop;
  wire [        1:0] stop_count;

  cfx_fifo #(
      .DEPTH(2),
      .WIDTH(INDEX_W)
  ) stop_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_stop_valid),
      .s_ready(s_stop_ready),
      .s_data (s_stop_frame),
      .m_valid(stop_head_valid),
      .m_ready(stop_pop),
      .m_data (stop_head_frame),
      .count  (stop_count)
  );

  assign stop_head_current = frame_valid_reg && stop_head_valid && (stop_head_frame == index_reg);
  assign stop_pop = complete && stop_head_current;

  // ---- Verdict ---------------------------------------------------------------
  localparam [BYTE_W-1:0] ROW_ROUND = (1 << ROW_BYTES_LOG2) - 1;
  localparam [BYTE_W-1:0] BURST_ROUND = BURST_BYTES - 1;

  wire [   `CFX_LEN_W-1:0] fill_wide;
  wire [   `CFX_LEN_W-1:0] stored_length;
  wire [   `CFX_LEN_W-1:0] data_length;
  wire [       BYTE_W-1:0] data_end;
  wire [       BYTE_W-1:0] data_end_safe;
  wire [       BYTE_W-1:0] stored_round_rows;
  wire [       BYTE_W-1:0] stored_round_bursts;
  wire [STORED_ROWS_W-1:0] stored_rows;
  wire [       BYTE_W-1:0] ring_bursts_wide;
  wire [ SLOT_INDEX_W-1:0] slot_index;
  wire [       PAGE_W-1:0] slot_page;
  wire                     ring_push;

  assign fill_wide = {{(`CFX_LEN_W - 2) {1'b0}}, fill_reg};
  assign slot_index = s_verdict_slot[`CFX_UNS_SLOT_INDEX];
  assign ring_push = take && take_slot;

  assign stored_length = ({1'b0, s_verdict_length} > PAYLOAD_MAX) ?
                         PAYLOAD_MAX[`CFX_LEN_W-1:0] : s_verdict_length;
  assign data_length = (s_verdict_length > fill_wide) ? s_verdict_length - fill_wide :
                                                        {`CFX_LEN_W{1'b0}};
  assign data_end = ({1'b0, data_length} < limit_reg) ? {1'b0, data_length} : limit_reg;
  assign data_end_safe = (data_end < position_reg) ? position_reg : data_end;
  assign stored_round_rows = {1'b0, stored_length} + ROW_ROUND;
  assign stored_round_bursts = {1'b0, stored_length} + BURST_ROUND;
  assign stored_rows = stored_round_rows[BYTE_W-1:ROW_BYTES_LOG2];
  assign ring_bursts_wide = stored_round_bursts >> $clog2(BURST_BYTES);
  assign slot_page = cfg_uns_base[`CFX_ADDR_W-1:PAGE_OFFSET_W] +
                     {{(PAGE_W - SLOT_INDEX_W) {1'b0}}, slot_index};

  assign m_ring_valid = ring_push;
  assign m_ring_slot = s_verdict_slot;
  assign m_ring_header = s_verdict_header;
  assign m_ring_length = s_verdict_length;
  assign m_ring_rx_id = s_verdict_rx_id;
  assign m_ring_flags = s_verdict_flags;
  assign m_ring_class = s_verdict_class;
  assign m_ring_bursts = ring_bursts_wide[2:0];
  assign m_ring_frame = index_reg;

  assign kill_valid = take && !s_verdict_write && cut_data && emitted_reg;
  assign kill_frame = number_reg;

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
    stopped_next        = stopped_reg || stop_head_current;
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
          discard_next = !s_verdict_write || stopped_reg;
          end_next     = data_end_safe;
        end
        `CFX_DEST_RING: begin
          discard_next     = !s_verdict_write;
          end_next         = {1'b0, stored_length};
          addr_high_next   = slot_page;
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
      if (context_closed_known) begin
        known_rows_next = closed_rows_of_context;
      end else if (context_storing) begin
        known_rows_next = storing_rows_of_context;
      end else begin
        known_rows_next = {`CFX_HANDLE_W{1'b0}};
      end
      open_delay1_next = 1'b1;
      open_delay2_next = 1'b1;
      allowed_next     = {BYTE_W{1'b0}};
      frame_start_next = 1'b1;
      emitted_next     = 1'b0;
      stopped_next     = 1'b0;
      counted_next     = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      index_reg <= next_index_reg;
    end
  end

  // ---- Burst output ----------------------------------------------------------
  assign m_burst_valid       = emit || complete || stop_mark;
  assign m_burst_write       = emit;
  assign m_burst_ring        = (dest_reg == `CFX_DEST_RING);
  assign m_burst_start       = position_reg;
  assign m_burst_bytes       = burst_bytes;
  assign m_burst_addr_low    = addr_low_reg;
  assign m_burst_addr_high   = addr_high_reg;
  assign m_burst_number      = number_reg;
  assign m_burst_frame_start = frame_start_reg;
  assign m_burst_complete    = complete;
  assign m_burst_count       = stop_mark || (complete && !counted_reg);
  assign m_burst_release_row = release_row_reg;
  assign m_burst_sequence    = sequence_reg;
  assign m_burst_index       = index_reg;
  assign m_burst_handle      = handle_reg;

  assign busy                = frame_valid_reg;

  wire unused_bits;

  assign unused_bits = &{
    1'b0,
    ring_bursts_wide[BYTE_W-1:3],
    stored_round_rows[ROW_BYTES_LOG2-1:0],
    cfg_uns_base[PAGE_OFFSET_W-1:0],
    stop_count,
    addr_low_sum[0]
    };

  // ---- Registers -------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      closed_valid_reg     <= 1'b0;
      frame_valid_reg      <= 1'b0;
      next_index_reg       <= {INDEX_W{1'b0}};
      last_write_frame_reg <= {`CFX_FRAME_NUMBER_W{1'b0}};
      last_write_row_reg   <= {`CFX_HANDLE_W{1'b0}};
    end else begin
      if (write_frame != last_write_frame_reg) begin
        closed_valid_reg <= 1'b1;
      end
      frame_valid_reg <= frame_valid_next;
      if (load) begin
        next_index_reg <= next_index_reg + 1'b1;
      end
      last_write_frame_reg <= write_frame;
      last_write_row_reg   <= write_row;
    end
  end

  always @(posedge clk) begin
    if (write_frame != last_write_frame_reg) begin
      closed_frame_reg <= last_write_frame_reg;
      closed_row_reg   <= last_write_row_reg;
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
