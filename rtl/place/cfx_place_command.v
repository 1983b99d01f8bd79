// ============================================================================
// cfx_place_command.v : burst address, fetch and beat commands
// ============================================================================
`include "cfx_defs.vh"

module cfx_place_command #(
    parameter SEQUENCE_W = 20,
    parameter INDEX_W = 10,
    parameter TALLY_W = 4
) (
    input wire clk,
    input wire rst,

    // ---- Planned bursts and frame ends -------------------------------------
    input  wire                           s_burst_valid,
    output wire                           s_burst_ready,
    input  wire                           s_burst_write,
    input  wire                           s_burst_ring,
    input  wire [           `CFX_LEN_W:0] s_burst_start,
    input  wire [           `CFX_LEN_W:0] s_burst_bytes,
    input  wire [`CFX_UNS_SLOT_SHIFT-1:0] s_burst_addr_low,
    input  wire [ `CFX_PAGE_NUMBER_W-1:0] s_burst_addr_high,
    input  wire [`CFX_FRAME_NUMBER_W-1:0] s_burst_number,
    input  wire                           s_burst_frame_start,
    input  wire                           s_burst_lane,
    input  wire                           s_burst_complete,
    input  wire [            TALLY_W-1:0] s_burst_count,
    input  wire [      `CFX_HANDLE_W-1:0] s_burst_release_row,
    input  wire [         SEQUENCE_W-1:0] s_burst_sequence,
    input  wire [            INDEX_W-1:0] s_burst_index,
    input  wire [      `CFX_HANDLE_W-1:0] s_burst_handle,

    // ---- Write addresses ---------------------------------------------------
    output wire                   m_aw_valid,
    input  wire                   m_aw_ready,
    output wire                   m_aw_ring,
    output wire                   m_aw_last,
    output wire [`CFX_ADDR_W-1:0] m_aw_addr,
    output wire [            3:0] m_aw_len,

    // ---- Row fetch commands ------------------------------------------------
    output wire                       m_fetch_valid,
    input  wire                       m_fetch_ready,
    output wire [  `CFX_HANDLE_W-1:0] m_fetch_row,
    output wire [`CFX_PBUF_ROW_W-1:0] m_fetch_count,
    output wire                       m_fetch_release,
    output wire [  `CFX_HANDLE_W-1:0] m_fetch_release_row,

    // ---- Beat commands -----------------------------------------------------
    output wire                           m_beat_valid,
    input  wire                           m_beat_ready,
    output wire                           m_beat_ring,
    output wire [                    3:0] m_beat_last,
    output wire [    `CFX_PBUF_ROW_W-1:0] m_beat_first_beat,
    output wire [  `CFX_BEAT_BYTES_W-2:0] m_beat_rotate,
    output wire [  `CFX_BEAT_BYTES_W-2:0] m_beat_first_lane,
    output wire [  `CFX_BEAT_BYTES_W-2:0] m_beat_last_lane,
    output wire [    `CFX_PBUF_ROW_W-1:0] m_beat_need_low,
    output wire [    `CFX_PBUF_ROW_W-1:0] m_beat_need_high,
    output wire [`CFX_FRAME_NUMBER_W-1:0] m_beat_frame,
    output wire                           m_beat_restart,
    output wire [    `CFX_PBUF_ROW_W-1:0] m_beat_restart_row,
    output wire                           m_beat_switch,

    // ---- Data burst owners -------------------------------------------------
    output wire                  m_owner_valid,
    input  wire                  m_owner_ready,
    output wire                  m_owner_lane,
    output wire [SEQUENCE_W-1:0] m_owner_sequence,
    output wire [   INDEX_W-1:0] m_owner_frame,

    // ---- Progress for events -----------------------------------------------
    output wire [INDEX_W-1:0] frames_completed,

    output wire busy
);

  // ---- Sizes -----------------------------------------------------------------
  localparam BYTE_W = `CFX_LEN_W + 1;
  localparam PAGE_W = `CFX_PAGE_NUMBER_W;
  localparam ROW_BYTES_LOG2 = 6;
  localparam BEAT_BYTES_LOG2 = 5;
  localparam LANE_W = `CFX_BEAT_BYTES_W - 1;
  localparam COUNT_W = `CFX_PBUF_ROW_W;
  localparam PAGE_OFFSET_W = `CFX_UNS_SLOT_SHIFT;

  // ---- Burst stage -----------------------------------------------------------
  reg                            stage_valid_reg;
  reg                            stage_write_reg;
  reg                            stage_ring_reg;
  reg  [             BYTE_W-1:0] stage_start_reg;
  reg  [             BYTE_W-1:0] stage_bytes_reg;
  reg  [      PAGE_OFFSET_W-1:0] stage_addr_low_reg;
  reg  [             PAGE_W-1:0] stage_addr_high_reg;
  reg  [`CFX_FRAME_NUMBER_W-1:0] stage_number_reg;
  reg                            stage_frame_start_reg;
  reg                            stage_lane_reg;
  reg                            stage_complete_reg;
  reg  [            TALLY_W-1:0] stage_count_reg;
  reg  [      `CFX_HANDLE_W-1:0] stage_release_row_reg;
  reg  [         SEQUENCE_W-1:0] stage_sequence_reg;
  reg  [            INDEX_W-1:0] stage_index_reg;
  reg  [      `CFX_HANDLE_W-1:0] stage_handle_reg;
  reg  [            COUNT_W-1:0] rows_fetched_reg;
  reg                            last_lane_reg;
  reg  [            INDEX_W-1:0] frames_completed_reg;

  wire                           stage_load;
  wire                           stage_push;

  assign s_burst_ready = !stage_valid_reg || stage_push;
  assign stage_load    = s_burst_valid && s_burst_ready;

  // ---- Burst fields ----------------------------------------------------------
  localparam ROW_PAD = COUNT_W - BYTE_W + ROW_BYTES_LOG2;
  localparam BEAT_PAD = COUNT_W - BYTE_W + BEAT_BYTES_LOG2;

  wire [              BYTE_W-1:0] stage_last_byte;
  wire [             COUNT_W-1:0] stage_high_row;
  wire                            stage_switch;
  wire                            stage_restart;
  wire [             COUNT_W-1:0] stage_first_row;
  wire [             COUNT_W-1:0] stage_start_row;
  wire [             COUNT_W-1:0] stage_row_count;
  wire [              LANE_W-1:0] stage_lane;
  wire [              BYTE_W-1:0] stage_lane_wide;
  wire [              BYTE_W-1:0] stage_span;
  wire [                BYTE_W:0] stage_base;
  wire [BYTE_W-BEAT_BYTES_LOG2:0] stage_first_beat_wide;
  wire [              LANE_W-1:0] stage_rotate;
  wire [              LANE_W-1:0] stage_last_lane;
  wire [             COUNT_W-1:0] stage_need_low;
  wire [             COUNT_W-1:0] stage_need_high;

  assign stage_last_byte = stage_start_reg + stage_bytes_reg - 1'b1;
  assign stage_lane = stage_addr_low_reg[LANE_W-1:0];
  assign stage_lane_wide = {{(BYTE_W - LANE_W) {1'b0}}, stage_lane};
  assign stage_span = stage_lane_wide + stage_bytes_reg - 1'b1;
  assign stage_base = {1'b0, stage_start_reg} - {1'b0, stage_lane_wide};
  assign stage_first_beat_wide = stage_base[BYTE_W:BEAT_BYTES_LOG2];
  assign stage_rotate = stage_start_reg[LANE_W-1:0] - stage_lane;

  assign stage_high_row = {{ROW_PAD{1'b0}}, stage_last_byte[BYTE_W-1:ROW_BYTES_LOG2]} + 1'b1;

  // Bursts of the two planning slots interleave. A burst that follows one of
  // the other slot, or starts a frame, fetches again from its own first row,
  // because the row window then holds rows of another frame.
  assign stage_switch = (stage_lane_reg != last_lane_reg);
  assign stage_restart = stage_frame_start_reg || stage_switch;
  assign stage_first_row = {{ROW_PAD{1'b0}}, stage_start_reg[BYTE_W-1:ROW_BYTES_LOG2]};
  assign stage_start_row = stage_restart ? stage_first_row : rows_fetched_reg;
  assign stage_row_count = (stage_write_reg && (stage_high_row > stage_start_row)) ?
                           stage_high_row - stage_start_row : {COUNT_W{1'b0}};
  assign stage_last_lane = stage_lane + stage_bytes_reg[LANE_W-1:0] - 1'b1;
  assign stage_need_low = {{BEAT_PAD{1'b0}}, stage_start_reg[BYTE_W-1:BEAT_BYTES_LOG2]};
  assign stage_need_high = {{BEAT_PAD{1'b0}}, stage_last_byte[BYTE_W-1:BEAT_BYTES_LOG2]};

  // ---- Output queues ---------------------------------------------------------
  localparam AW_W = 2 + `CFX_ADDR_W - BEAT_BYTES_LOG2 + 4;
  localparam FETCH_W = `CFX_HANDLE_W + COUNT_W + 1 + `CFX_HANDLE_W;
  localparam BEAT_W = 1 + 4 + COUNT_W + 3 * LANE_W + 2 * COUNT_W + `CFX_FRAME_NUMBER_W + 2 + COUNT_W;

  wire                     aw_in_ready;
  wire                     fetch_in_ready;
  wire                     beat_in_ready;
  wire [         AW_W-1:0] aw_in;
  wire [      FETCH_W-1:0] fetch_in;
  wire [       BEAT_W-1:0] beat_in;
  wire [`CFX_HANDLE_W-1:0] fetch_row;

  assign fetch_row = stage_handle_reg + {{(`CFX_HANDLE_W - COUNT_W) {1'b0}}, stage_start_row};

  assign aw_in = {
    stage_ring_reg,
    stage_complete_reg,
    stage_addr_high_reg,
    stage_addr_low_reg[PAGE_OFFSET_W-1:BEAT_BYTES_LOG2],
    stage_span[BEAT_BYTES_LOG2+3:BEAT_BYTES_LOG2]
  };
  assign fetch_in = {fetch_row, stage_row_count, stage_complete_reg, stage_release_row_reg};
  assign beat_in = {
    stage_ring_reg,
    stage_span[BEAT_BYTES_LOG2+3:BEAT_BYTES_LOG2],
    stage_first_beat_wide[COUNT_W-1:0],
    stage_rotate,
    stage_lane,
    stage_last_lane,
    stage_need_low,
    stage_need_high,
    stage_number_reg,
    stage_restart,
    stage_first_row,
    stage_switch
  };

  wire stage_data_write;
  wire stage_room;

  assign stage_data_write = stage_write_reg && !stage_ring_reg;
  assign stage_room = fetch_in_ready && (!stage_write_reg || (aw_in_ready && beat_in_ready)) &&
    (!stage_data_write || m_owner_ready);

  assign stage_push = stage_valid_reg && stage_room;

  assign m_owner_valid = stage_push && stage_data_write;
  assign m_owner_sequence = stage_sequence_reg;
  assign m_owner_lane = stage_lane_reg;
  assign m_owner_frame = stage_index_reg;

  wire [   AW_W-1:0] aw_out;
  wire [FETCH_W-1:0] fetch_out;
  wire [ BEAT_W-1:0] beat_out;
  wire [        2:0] aw_count;
  wire [        2:0] fetch_count;
  wire [        2:0] beat_count;

  cfx_fifo #(
      .DEPTH(4),
      .WIDTH(AW_W)
  ) aw_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(stage_push && stage_write_reg),
      .s_ready(aw_in_ready),
      .s_data (aw_in),
      .m_valid(m_aw_valid),
      .m_ready(m_aw_ready),
      .m_data (aw_out),
      .count  (aw_count)
  );

  cfx_fifo #(
      .DEPTH(4),
      .WIDTH(FETCH_W)
  ) fetch_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(stage_push),
      .s_ready(fetch_in_ready),
      .s_data (fetch_in),
      .m_valid(m_fetch_valid),
      .m_ready(m_fetch_ready),
      .m_data (fetch_out),
      .count  (fetch_count)
  );

  cfx_fifo #(
      .DEPTH(4),
      .WIDTH(BEAT_W)
  ) beat_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(stage_push && stage_write_reg),
      .s_ready(beat_in_ready),
      .s_data (beat_in),
      .m_valid(m_beat_valid),
      .m_ready(m_beat_ready),
      .m_data (beat_out),
      .count  (beat_count)
  );

  assign {m_aw_ring, m_aw_last, m_aw_addr[`CFX_ADDR_W-1:BEAT_BYTES_LOG2], m_aw_len} = aw_out;
  assign m_aw_addr[BEAT_BYTES_LOG2-1:0] = {BEAT_BYTES_LOG2{1'b0}};
  assign {m_fetch_row, m_fetch_count, m_fetch_release, m_fetch_release_row} = fetch_out;
  assign {
    m_beat_ring,
    m_beat_last,
    m_beat_first_beat,
    m_beat_rotate,
    m_beat_first_lane,
    m_beat_last_lane,
    m_beat_need_low,
    m_beat_need_high,
    m_beat_frame,
    m_beat_restart,
    m_beat_restart_row,
    m_beat_switch
  } = beat_out;

  assign frames_completed = frames_completed_reg;

  assign busy = stage_valid_reg || m_aw_valid || m_fetch_valid || m_beat_valid;

  wire unused_counts;

  assign unused_counts = &{
    1'b0,
    aw_count,
    fetch_count,
    beat_count,
    stage_base[BEAT_BYTES_LOG2-1:0],
    stage_first_beat_wide[BYTE_W-BEAT_BYTES_LOG2:COUNT_W],
    stage_last_byte[BEAT_BYTES_LOG2-1:0],
    stage_span[BYTE_W-1:BEAT_BYTES_LOG2+4],
    stage_span[BEAT_BYTES_LOG2-1:0]
    };

  // ---- Registers -------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      stage_valid_reg      <= 1'b0;
      frames_completed_reg <= {INDEX_W{1'b0}};
      rows_fetched_reg     <= {COUNT_W{1'b0}};
      last_lane_reg        <= 1'b0;
    end else begin
      if (stage_load) begin
        stage_valid_reg <= 1'b1;
      end else if (stage_push) begin
        stage_valid_reg <= 1'b0;
      end
      if (stage_push && stage_write_reg) begin
        rows_fetched_reg <= (stage_high_row > stage_start_row) ? stage_high_row : stage_start_row;
        last_lane_reg    <= stage_lane_reg;
      end
      if (stage_push) begin
        frames_completed_reg <= frames_completed_reg +
                                {{(INDEX_W - TALLY_W) {1'b0}}, stage_count_reg};
      end
    end
  end

  always @(posedge clk) begin
    if (stage_load) begin
      stage_write_reg       <= s_burst_write;
      stage_ring_reg        <= s_burst_ring;
      stage_start_reg       <= s_burst_start;
      stage_bytes_reg       <= s_burst_bytes;
      stage_addr_low_reg    <= s_burst_addr_low;
      stage_addr_high_reg   <= s_burst_addr_high;
      stage_number_reg      <= s_burst_number;
      stage_frame_start_reg <= s_burst_frame_start;
      stage_lane_reg        <= s_burst_lane;
      stage_complete_reg    <= s_burst_complete;
      stage_count_reg       <= s_burst_count;
      stage_release_row_reg <= s_burst_release_row;
      stage_sequence_reg    <= s_burst_sequence;
      stage_index_reg       <= s_burst_index;
      stage_handle_reg      <= s_burst_handle;
    end
  end

endmodule
