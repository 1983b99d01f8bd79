// ============================================================================
// cfx_place_intake.v : record intake and verdict queue
// ============================================================================
`include "cfx_defs.vh"

module cfx_place_intake #(
    parameter EXCH_LOG2 = 12,
    parameter INDEX_W   = 10
) (
    input wire clk,
    input wire rst,

    // ---- Records from the sequence tracker ---------------------------------
    input  wire                   s_plop_valid,
    output wire                   s_plop_ready,
    input  wire [`CFX_PLOP_W-1:0] s_plop_data,

    // ---- Frame commands and events, on the head record ---------------------
    output wire [`CFX_PLOP_W-1:0] record,
    output wire                   m_frame_valid,
    input  wire                   m_frame_ready,
    output wire                   m_event_valid,
    input  wire                   m_event_ready,
    output wire [    INDEX_W-1:0] m_event_tag,

    // ---- Verdicts ----------------------------------------------------------
    output wire                       m_verdict_valid,
    input  wire                       m_verdict_ready,
    output wire                       m_verdict_write,
    output wire [     `CFX_LEN_W-1:0] m_verdict_length,
    output wire [`CFX_UNS_SLOT_W-1:0] m_verdict_slot,
    output wire [     `CFX_HDR_W-1:0] m_verdict_header,
    output wire [   `CFX_FLAGS_W-1:0] m_verdict_flags,
    output wire [               15:0] m_verdict_rx_id,
    output wire [   `CFX_CLASS_W-1:0] m_verdict_class,

    // ---- Payload buffer progress -------------------------------------------
    input  wire [      `CFX_HANDLE_W-1:0] pbuf_write_row,
    input  wire [`CFX_FRAME_NUMBER_W-1:0] pbuf_write_frame,
    output wire [      `CFX_HANDLE_W-1:0] write_row,
    output wire [`CFX_FRAME_NUMBER_W-1:0] write_frame,

    // ---- Cut-through frames stopped by their exchange's end ----------------
    output wire               m_stop_valid,
    input  wire               m_stop_ready,
    output wire [INDEX_W-1:0] m_stop_frame,

    // ---- Index span --------------------------------------------------------
    input wire verdict_hold,

    output wire run,
    output wire busy
);

  localparam VERDICT_W = 1 + `CFX_LEN_W + `CFX_UNS_SLOT_W + `CFX_HDR_W + `CFX_FLAGS_W + 16 +
                         `CFX_CLASS_W;
  localparam [1:0] KIND_FRAME = `CFX_PL_FRAME;
  localparam [1:0] KIND_VERDICT = `CFX_PL_VERDICT;
  localparam [1:0] KIND_EVENT = `CFX_PL_EVENT;

  // ---- Reset state of the ports ----------------------------------------------
  // Ports take no transfer while the unit is in reset.
  reg run_reg;

  always @(posedge clk) begin
    run_reg <= !rst;
  end

  assign run = run_reg;

  // ---- Buffer progress -------------------------------------------------------
  reg [      `CFX_HANDLE_W-1:0] write_row_reg;
  reg [`CFX_FRAME_NUMBER_W-1:0] write_frame_reg;

  always @(posedge clk) begin
    if (rst) begin
      write_row_reg   <= {`CFX_HANDLE_W{1'b0}};
      write_frame_reg <= {`CFX_FRAME_NUMBER_W{1'b0}};
    end else begin
      write_row_reg   <= pbuf_write_row;
      write_frame_reg <= pbuf_write_frame;
    end
  end

  assign write_row   = write_row_reg;
  assign write_frame = write_frame_reg;

  // ---- Record queue ----------------------------------------------------------
  wire       record_in_ready;
  wire       record_valid;
  wire       record_pop;
  wire [1:0] record_count;

  cfx_fifo #(
      .DEPTH(2),
      .WIDTH(`CFX_PLOP_W)
  ) record_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_plop_valid && run_reg),
      .s_ready(record_in_ready),
      .s_data (s_plop_data),
      .m_valid(record_valid),
      .m_ready(record_pop),
      .m_data (record),
      .count  (record_count)
  );

  assign s_plop_ready = record_in_ready && run_reg;

  // ---- Record kinds ----------------------------------------------------------
  wire [`CFX_PL_KIND_W-1:0] record_kind;
  wire                      is_frame;
  wire                      is_verdict;
  wire                      is_event;
  wire                      verdict_in_ready;
  wire                      verdict_open;
  wire                      record_known;
  wire                      record_taken;
  wire                      stop_step;
  wire                      stop_waits;

  assign record_kind = record[`CFX_PLOP_KIND];
  assign is_frame = (record_kind == KIND_FRAME);
  assign is_verdict = (record_kind == KIND_VERDICT);
  assign is_event = (record_kind == KIND_EVENT);

  assign m_frame_valid = record_valid && is_frame;
  assign m_event_valid = record_valid && is_event && !stop_waits;
  assign verdict_open = verdict_in_ready && !verdict_hold;

  assign record_known = is_frame || is_verdict || is_event;
  assign record_taken = (is_frame && m_frame_ready) || (is_verdict && verdict_open) ||
    (is_event && !stop_waits && m_event_ready);

  // a record of an unknown kind is dropped
  assign record_pop = record_valid && (record_taken || !record_known);

  // ---- Frame in its window ---------------------------------------------------
  // The context pipeline takes the end pass of a frame before the header pass
  // of the next, so at most one frame record is without its verdict. A close,
  // abort or termination of its exchange stops that frame if it is written
  // cut-through: the entry is held for one cycle while the frame is counted
  // as resolved and its index is sent to planning, which emits no further
  // burst of it. The entry then waits only for the bursts already planned,
  // and the frame's own verdict, which drops it, no longer counts.
  reg  [  INDEX_W-1:0] verdict_count_reg;
  reg                  open_valid_reg;
  reg                  open_cut_reg;
  reg                  open_stopped_reg;
  reg  [EXCH_LOG2-1:0] open_esb_reg;

  wire [         15:0] event_rx_id;
  wire [ `CFX_ESB_W:0] record_esb;
  wire [          7:0] event_type;
  wire                 event_stops;
  wire                 stop_matches;

  assign event_rx_id = record[`CFX_CPL_RX_ID];
  assign record_esb = {1'b0, record[`CFX_PLOP_ESB]};
  assign event_type = record[`CFX_CPL_TYPE];
  assign event_stops = (event_type == `CFX_CPL_ABORTED) || (event_type == `CFX_CPL_TERMINATED) ||
                       ((event_type == `CFX_CPL_COMMAND_DONE) &&
                        (record[`CFX_CPL_CMD_OPCODE] == `CFX_CMD_CLOSE_EXCHANGE));
  assign stop_matches = open_valid_reg && open_cut_reg && !open_stopped_reg &&
                        (event_rx_id[EXCH_LOG2-1:0] == open_esb_reg);
  assign stop_waits = event_stops && stop_matches;
  assign stop_step = record_valid && is_event && stop_waits && m_stop_ready && !verdict_hold;

  assign m_stop_valid = stop_step;
  assign m_stop_frame = verdict_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      open_valid_reg   <= 1'b0;
      open_stopped_reg <= 1'b0;
    end else begin
      if (record_pop && is_frame) begin
        open_valid_reg   <= 1'b1;
        open_stopped_reg <= 1'b0;
      end else if (record_pop && is_verdict) begin
        open_valid_reg <= 1'b0;
      end else if (stop_step) begin
        open_stopped_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (record_pop && is_frame) begin
      open_cut_reg <= (record[`CFX_PLOP_DEST] == `CFX_DEST_DATA) &&
                      (record[`CFX_PLOP_MODE] == `CFX_MODE_CUT);
      open_esb_reg <= record_esb[EXCH_LOG2-1:0];
    end
  end

  // events are tagged with the number of frames resolved before them: each
  // verdict counts, except that of a stopped frame, which counted at its stop
  always @(posedge clk) begin
    if (rst) begin
      verdict_count_reg <= {INDEX_W{1'b0}};
    end else if ((record_pop && is_verdict && !(open_valid_reg && open_stopped_reg)) ||
                 stop_step) begin
      verdict_count_reg <= verdict_count_reg + 1'b1;
    end
  end

  assign m_event_tag = verdict_count_reg;

  // ---- Verdict queue ---------------------------------------------------------
  wire [VERDICT_W-1:0] verdict;
  wire [          1:0] verdict_count;

  cfx_fifo #(
      .DEPTH(2),
      .WIDTH(VERDICT_W)
  ) verdict_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(record_valid && is_verdict && !verdict_hold),
      .s_ready(verdict_in_ready),
      .s_data({
        record[`CFX_PLOP_WRITE],
        record[`CFX_PLOP_LENGTH],
        record[`CFX_PLOP_RING_SLOT],
        record[`CFX_PLOP_RING_HDR],
        record[`CFX_PLOP_RING_FLAGS],
        record[`CFX_PLOP_RING_RX_ID],
        record[`CFX_PLOP_RING_CLASS]
      }),
      .m_valid(m_verdict_valid),
      .m_ready(m_verdict_ready),
      .m_data(verdict),
      .count(verdict_count)
  );

  assign {m_verdict_write, m_verdict_length, m_verdict_slot, m_verdict_header, m_verdict_flags,
          m_verdict_rx_id, m_verdict_class} = verdict;

  assign busy = record_valid || m_verdict_valid;

  wire unused_counts;

  assign unused_counts = &{
    1'b0, record_count, verdict_count, event_rx_id[15:EXCH_LOG2], record_esb[`CFX_ESB_W:EXCH_LOG2]
  };

endmodule
