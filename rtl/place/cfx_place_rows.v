// ============================================================================
// cfx_place_rows.v : early return of rows read by cut-through frames
// ============================================================================
`include "cfx_defs.vh"

module cfx_place_rows (
    input wire clk,
    input wire rst,

    // ---- Bursts taken by the command stage ----------------------------------
    input  wire                     burst_accept,
    input  wire                     burst_lane,
    input  wire                     burst_write,
    input  wire [     `CFX_LEN_W:0] burst_start,
    input  wire [     `CFX_LEN_W:0] burst_bytes,
    input  wire                     burst_complete,
    input  wire [`CFX_HANDLE_W-1:0] burst_release_row,
    input  wire [`CFX_HANDLE_W-1:0] burst_handle,
    output wire                     hold,

    // ---- Row fetches done by the write generator ----------------------------
    input wire fetch_accept,

    // ---- Ranges to return -----------------------------------------------------
    output wire                     m_free_valid,
    input  wire                     free_room,
    output wire [`CFX_HANDLE_W-1:0] m_free_start,
    output wire [`CFX_HANDLE_W-1:0] m_free_end,
    output wire                     free_go,

    output wire busy
);

  // ---- Sizes -----------------------------------------------------------------
  localparam PTR_W = `CFX_HANDLE_W;
  localparam BYTE_W = `CFX_LEN_W + 1;
  localparam ROW_BYTES_LOG2 = 6;
  localparam ROWS_W = BYTE_W - ROW_BYTES_LOG2 + 1;
  localparam SEQ_W = 8;
  localparam TAG_DEPTH = 16;

  localparam [PTR_W:0] SLOT_COUNT = `CFX_PBUF_SLOTS;

  // ---- Record stage ----------------------------------------------------------
  // The cut-through slot plans one frame at a time, so a new handle on its
  // lane, or a completion whose release row passes the frame, ends the frame
  // that the lane was writing. Its rows up to the last one fetched are
  // returned once the write generator has fetched for its last burst.
  reg               record_valid_reg;
  reg               record_lane_reg;
  reg               record_write_reg;
  reg  [ROWS_W-1:0] record_high_reg;
  reg               record_complete_reg;
  reg  [ PTR_W-1:0] record_release_reg;
  reg  [ PTR_W-1:0] record_handle_reg;
  reg  [ SEQ_W-1:0] record_seq_reg;
  reg  [ SEQ_W-1:0] accept_seq_reg;
  reg  [ SEQ_W-1:0] fetch_seq_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [BYTE_W-1:0] burst_last;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROWS_W-1:0] burst_high;

  assign burst_last = burst_start + burst_bytes - 1'b1;
  assign burst_high = {1'b0, burst_last[BYTE_W-1:ROW_BYTES_LOG2]} + 1'b1;

  // ---- Frame of the cut-through lane -----------------------------------------
  reg               track_valid_reg;
  reg  [ PTR_W-1:0] track_handle_reg;
  reg  [ROWS_W-1:0] track_rows_reg;
  reg  [ SEQ_W-1:0] track_tag_reg;
  reg               pend_valid_reg;
  reg  [ PTR_W-1:0] pend_start_reg;
  reg  [ PTR_W-1:0] pend_end_reg;
  reg  [ SEQ_W-1:0] pend_tag_reg;

  wire              new_frame;
  wire              ended_rows;
  wire              joined_valid;
  wire [ PTR_W-1:0] joined_handle;
  wire [ROWS_W-1:0] joined_rows;
  wire [ROWS_W-1:0] written_rows;
  wire [ SEQ_W-1:0] joined_tag;
  wire [ PTR_W-1:0] joined_end;
  wire [ PTR_W-1:0] passed_rows;
  wire              passed;
  wire              closed_rows;
  wire [ PTR_W-1:0] ended_end;

  assign new_frame = record_valid_reg && record_lane_reg && track_valid_reg &&
                     (record_handle_reg != track_handle_reg);
  assign ended_end = track_handle_reg + {{(PTR_W - ROWS_W) {1'b0}}, track_rows_reg};
  assign ended_rows = new_frame && (track_rows_reg != {ROWS_W{1'b0}});

  assign written_rows = (record_write_reg && (record_high_reg > track_rows_reg)) ?
                        record_high_reg : track_rows_reg;
  assign joined_valid = track_valid_reg || (record_valid_reg && record_lane_reg);
  assign joined_handle = (record_valid_reg && record_lane_reg) ? record_handle_reg :
                         track_handle_reg;
  assign joined_rows = !(record_valid_reg && record_lane_reg) ? track_rows_reg :
                       (new_frame || !track_valid_reg) ?
                       (record_write_reg ? record_high_reg : {ROWS_W{1'b0}}) : written_rows;
  assign joined_tag = (record_valid_reg && record_lane_reg) ? record_seq_reg : track_tag_reg;
  assign joined_end = joined_handle + {{(PTR_W - ROWS_W) {1'b0}}, joined_rows};

  // A completion releases in frame order up to its release row, and that
  // row passes the lane's frame only once the frame has ended.
  assign passed_rows = record_release_reg - joined_handle;
  assign passed = record_valid_reg && record_complete_reg && joined_valid &&
                  (passed_rows != {PTR_W{1'b0}}) && ({1'b0, passed_rows} <= SLOT_COUNT);
  assign closed_rows = passed && (joined_rows != {ROWS_W{1'b0}});

  // ---- Range output ----------------------------------------------------------
  // A record that both starts and ends a frame of the lane ends two frames,
  // and the second range waits one cycle, while no record is taken.
  wire                       tag_valid;
  wire                       tag_ready;
  wire [          SEQ_W-1:0] tag_head;
  wire [          SEQ_W-1:0] tag_in;
  wire [          SEQ_W-1:0] fetched_since;
  wire                       push;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(TAG_DEPTH):0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign m_free_valid = pend_valid_reg || ended_rows || closed_rows;
  assign m_free_start = pend_valid_reg ? pend_start_reg : ended_rows ? track_handle_reg :
                        joined_handle;
  assign m_free_end = pend_valid_reg ? pend_end_reg : ended_rows ? ended_end : joined_end;
  assign tag_in = pend_valid_reg ? pend_tag_reg : ended_rows ? track_tag_reg : joined_tag;
  assign push = m_free_valid;

  assign hold = pend_valid_reg || (ended_rows && closed_rows) || !free_room;

  cfx_fifo #(
      .DEPTH(TAG_DEPTH),
      .WIDTH(SEQ_W)
  ) tag_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push),
      .s_ready(tag_ready),
      .s_data (tag_in),
      .m_valid(tag_valid),
      .m_ready(free_go),
      .m_data (tag_head),
      .count  (tag_count)
  );

  // A range may return once the fetch of its last burst is done, because
  // fetches follow the bursts one for one.
  assign fetched_since = fetch_seq_reg - tag_head;
  assign free_go = tag_valid && (fetched_since != {SEQ_W{1'b0}}) && !fetched_since[SEQ_W-1];

  // ---- Registers -------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      record_valid_reg <= 1'b0;
      accept_seq_reg   <= {SEQ_W{1'b0}};
      fetch_seq_reg    <= {SEQ_W{1'b0}};
      track_valid_reg  <= 1'b0;
      pend_valid_reg   <= 1'b0;
    end else begin
      record_valid_reg <= burst_accept;
      if (burst_accept) begin
        accept_seq_reg <= accept_seq_reg + 1'b1;
      end
      if (fetch_accept) begin
        fetch_seq_reg <= fetch_seq_reg + 1'b1;
      end
      if (passed) begin
        track_valid_reg <= 1'b0;
      end else begin
        track_valid_reg <= joined_valid;
      end
      pend_valid_reg <= ended_rows && closed_rows;
    end
  end

  always @(posedge clk) begin
    if (burst_accept) begin
      record_lane_reg     <= burst_lane;
      record_write_reg    <= burst_write;
      record_high_reg     <= burst_high;
      record_complete_reg <= burst_complete;
      record_release_reg  <= burst_release_row;
      record_handle_reg   <= burst_handle;
      record_seq_reg      <= accept_seq_reg;
    end
    track_handle_reg <= joined_handle;
    track_rows_reg   <= joined_rows;
    track_tag_reg    <= joined_tag;
    pend_start_reg   <= joined_handle;
    pend_end_reg     <= joined_end;
    pend_tag_reg     <= joined_tag;
  end

  assign busy = record_valid_reg || pend_valid_reg || tag_valid;

  wire unused_ready;

  assign unused_ready = &{1'b0, tag_ready};

endmodule
