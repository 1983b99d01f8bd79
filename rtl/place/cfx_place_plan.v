// ============================================================================
// cfx_place_plan.v : frame burst planning and buffer release points
// ============================================================================
`include "cfx_defs.vh"

module cfx_place_plan #(
    parameter MAX_PAYLOAD = 2112,
    parameter SEQUENCE_W  = 20,
    parameter INDEX_W     = 10,
    parameter TALLY_W     = 4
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
    input  wire [        `CFX_OFFSET_W:0] s_context_start,
    input  wire [        `CFX_OFFSET_W:0] s_context_end,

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
    input wire [      `CFX_PBUF_ROW_W:0] rows_in_use,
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
    output wire                           m_burst_lane,
    output wire                           m_burst_complete,
    output wire [            TALLY_W-1:0] m_burst_count,
    output wire [      `CFX_HANDLE_W-1:0] m_burst_release_row,
    output wire [         SEQUENCE_W-1:0] m_burst_sequence,
    output wire [            INDEX_W-1:0] m_burst_index,
    output wire [      `CFX_HANDLE_W-1:0] m_burst_handle,

    // ---- Write path state for a held frame --------------------------------
    input wire burst_done,
    input wire cut_coming,

    // ---- Ring slots --------------------------------------------------------
    output wire                       m_ring_valid,
    input  wire                       m_ring_ready,
    output wire [`CFX_UNS_SLOT_W-1:0] m_ring_slot,
    output wire [     `CFX_HDR_W-1:0] m_ring_header,
    output wire [     `CFX_LEN_W-1:0] m_ring_length,
    output wire [               15:0] m_ring_rx_id,
    output wire [   `CFX_FLAGS_W-1:0] m_ring_flags,
    output wire [   `CFX_CLASS_W-1:0] m_ring_class,
    output wire                       m_ring_payload,
    output wire [        INDEX_W-1:0] m_ring_frame,

    // ---- Discarded cut-through frames --------------------------------------
    output wire                           kill_valid,
    output wire [`CFX_FRAME_NUMBER_W-1:0] kill_frame,

    output wire busy
);

  // ---- Sizes -----------------------------------------------------------------
  localparam BYTE_W = `CFX_LEN_W + 1;
  localparam PAGE_W = `CFX_PAGE_NUMBER_W;
  localparam PAGE_OFFSET_W = `CFX_UNS_SLOT_SHIFT;
  localparam SLOT_INDEX_W = `CFX_UNS_SLOT_W - 1;
  localparam ESB_W = SEQUENCE_W - 8;
  localparam [TALLY_W-1:0] WAITING_MAX = {TALLY_W{1'b1}} - 1'b1;
  localparam [`CFX_HANDLE_W-1:0] TIGHT_ROWS = `CFX_PBUF_ROWS - (`CFX_PBUF_ROWS >> 2);
  localparam SETTLE_W = 4;
  localparam PATH_W = 5;
  localparam [PATH_W-1:0] SETTLE_PATH = 3;

  // ---- Registered buffer progress --------------------------------------------
  reg                            closed_valid_reg;
  reg  [`CFX_FRAME_NUMBER_W-1:0] closed_frame_reg;
  reg  [      `CFX_HANDLE_W-1:0] closed_row_reg;
  reg  [      `CFX_HANDLE_W-1:0] last_write_row_reg;
  reg  [`CFX_FRAME_NUMBER_W-1:0] last_write_frame_reg;

  // A frame that loads while it is stored, or in the cycle its final row is
  // written and before the closed-frame register names it, takes the rows up
  // to the last write row.
  wire                           context_closed_known;
  wire                           context_storing;
  wire [      `CFX_HANDLE_W-1:0] load_known_rows;

  assign context_closed_known = closed_valid_reg && (closed_frame_reg == s_context_number);
  assign context_storing = (last_write_frame_reg == s_context_number);
  assign load_known_rows = context_closed_known ? closed_row_reg - s_context_handle :
                           context_storing ? last_write_row_reg - s_context_handle :
                           {`CFX_HANDLE_W{1'b0}};

  // ---- Slot order ------------------------------------------------------------
  // held_older_reg is set while the held slot's frame is older than the cut
  // slot's, and cut_older_reg while the cut slot's frame is the older one.
  reg                            held_older_reg;
  reg                            cut_older_reg;
  reg  [            INDEX_W-1:0] next_index_reg;

  // ---- Queued held frame -----------------------------------------------------
  // A held, ring or dropped frame that finds the held slot busy waits here
  // with its verdict, so the cut-through frames behind it can enter the cut
  // slot. A ring frame takes its ring slot with the verdict. It enters the
  // held slot when that slot's frame completes, and takes its stored verdict
  // in the next cycle. queued_after_cut_reg is set while the cut slot's frame
  // is older than the queued frame.
  reg                            queued_valid_reg;
  reg                            queued_after_cut_reg;
  reg  [        `CFX_DEST_W-1:0] queued_dest_reg;
  reg                            queued_mode_reg;
  reg  [         SEQUENCE_W-1:0] queued_sequence_reg;
  reg  [           `CFX_LEN_W:0] queued_limit_reg;
  reg  [                    1:0] queued_fill_reg;
  reg  [`CFX_FRAME_NUMBER_W-1:0] queued_number_reg;
  reg  [      `CFX_HANDLE_W-1:0] queued_handle_reg;
  reg  [        `CFX_ADDR_W-1:0] queued_addr_reg;
  reg  [ `CFX_PAGE_NUMBER_W-1:0] queued_page1_reg;
  reg                            queued_cross_reg;
  reg  [           `CFX_LEN_W:0] queued_first_bytes_reg;
  reg  [        `CFX_OFFSET_W:0] queued_range_start_reg;
  reg  [        `CFX_OFFSET_W:0] queued_range_end_reg;
  reg  [            INDEX_W-1:0] queued_index_reg;
  reg                            queued_verdict_reg;
  reg                            queued_write_reg;
  reg  [         `CFX_LEN_W-1:0] queued_length_reg;
  reg  [ `CFX_PAGE_NUMBER_W-1:0] queued_slot_page_reg;
  reg                            held_stored_reg;

  wire                           queued_load;
  wire                           queued_take;
  wire                           held_promote;
  wire                           held_slot_load;
  wire [        `CFX_DEST_W-1:0] held_in_dest;
  wire                           held_in_mode;
  wire [         SEQUENCE_W-1:0] held_in_sequence;
  wire [           `CFX_LEN_W:0] held_in_limit;
  wire [                    1:0] held_in_fill;
  wire [`CFX_FRAME_NUMBER_W-1:0] held_in_number;
  wire [      `CFX_HANDLE_W-1:0] held_in_handle;
  wire [        `CFX_ADDR_W-1:0] held_in_addr;
  wire [ `CFX_PAGE_NUMBER_W-1:0] held_in_page1;
  wire                           held_in_cross;
  wire [           `CFX_LEN_W:0] held_in_first_bytes;
  wire [      `CFX_HANDLE_W-1:0] held_in_known_rows;
  wire [            INDEX_W-1:0] held_in_index;
  wire                           held_in_write;
  wire [         `CFX_LEN_W-1:0] held_in_length;
  wire [ `CFX_PAGE_NUMBER_W-1:0] held_in_slot_page;
  wire [             PAGE_W-1:0] slot_page;
  wire                           held_ring_ready;
  wire                           queued_ring_take;

  // the select is the registered queue state, since a frame loads into the
  // held slot from the context port only while the queue is empty
  assign held_in_dest        = queued_valid_reg ? queued_dest_reg : s_context_dest;
  assign held_in_mode        = queued_valid_reg ? queued_mode_reg : s_context_mode;
  assign held_in_sequence    = queued_valid_reg ? queued_sequence_reg : s_context_sequence;
  assign held_in_limit       = queued_valid_reg ? queued_limit_reg : s_context_limit;
  assign held_in_fill        = queued_valid_reg ? queued_fill_reg : s_context_fill;
  assign held_in_number      = queued_valid_reg ? queued_number_reg : s_context_number;
  assign held_in_handle      = queued_valid_reg ? queued_handle_reg : s_context_handle;
  assign held_in_addr        = queued_valid_reg ? queued_addr_reg : s_context_addr;
  assign held_in_page1       = queued_valid_reg ? queued_page1_reg : s_context_page1;
  assign held_in_cross       = queued_valid_reg ? queued_cross_reg : s_context_cross;
  assign held_in_first_bytes = queued_valid_reg ? queued_first_bytes_reg : s_context_first_bytes;
  assign held_in_known_rows  = queued_valid_reg ? {`CFX_HANDLE_W{1'b0}} : load_known_rows;
  assign held_in_index       = queued_valid_reg ? queued_index_reg : next_index_reg;
  assign held_in_write       = held_stored_reg ? queued_write_reg : s_verdict_write;
  assign held_in_length      = held_stored_reg ? queued_length_reg : s_verdict_length;
  assign held_in_slot_page   = held_stored_reg ? queued_slot_page_reg : slot_page;
  assign held_ring_ready     = held_stored_reg || m_ring_ready;

  // ---- Slots -----------------------------------------------------------------
  // Cut-through data frames are planned in the cut slot and every other frame
  // in the held slot. Frames enter the slots in index order, so each slot
  // holds its frames in index order, and a cut-through frame can be planned
  // while an older frame waits for its verdict or for the write channel.
  wire                           held_load;
  wire                           held_take;
  wire                           held_hold_bursts;
  wire                           held_hold_complete;
  wire                           held_grant;
  wire                           held_want;
  wire                           held_emit;
  wire                           held_complete;
  wire                           held_stop_mark;
  wire                           held_valid;
  wire                           held_verdict_in;
  wire                           held_counted;
  wire                           held_data;
  wire                           held_ring;
  wire                           held_cut;
  wire [         SEQUENCE_W-1:0] held_sequence;
  wire [            INDEX_W-1:0] held_index;
  wire [             BYTE_W-1:0] held_start;
  wire [             BYTE_W-1:0] held_bytes;
  wire [      PAGE_OFFSET_W-1:0] held_addr_low;
  wire [             PAGE_W-1:0] held_addr_high;
  wire [`CFX_FRAME_NUMBER_W-1:0] held_number;
  wire                           held_frame_start;
  wire [      `CFX_HANDLE_W-1:0] held_release_row;
  wire [      `CFX_HANDLE_W-1:0] held_handle;
  wire                           held_emitted;

  wire                           cut_load;
  wire                           cut_take;
  wire                           cut_stop_hit;
  wire                           cut_hold_complete;
  wire                           cut_grant;
  wire                           cut_want;
  wire                           cut_emit;
  wire                           cut_complete;
  wire                           cut_stop_mark;
  wire                           cut_valid;
  wire                           cut_verdict_in;
  wire                           cut_counted;
  wire                           cut_data;
  wire                           cut_ring;
  wire                           cut_cut;
  wire [         SEQUENCE_W-1:0] cut_sequence;
  wire [            INDEX_W-1:0] cut_index;
  wire [             BYTE_W-1:0] cut_start;
  wire [             BYTE_W-1:0] cut_bytes;
  wire [      PAGE_OFFSET_W-1:0] cut_addr_low;
  wire [             PAGE_W-1:0] cut_addr_high;
  wire [`CFX_FRAME_NUMBER_W-1:0] cut_number;
  wire                           cut_frame_start;
  wire [      `CFX_HANDLE_W-1:0] cut_release_row;
  wire [      `CFX_HANDLE_W-1:0] cut_handle;
  wire                           cut_emitted;

  wire                           held_verdict_valid;
  wire                           cut_verdict_valid;
  wire                           throttle;
  wire                           held_throttle;

  cfx_place_frame #(
      .MAX_PAYLOAD(MAX_PAYLOAD),
      .SEQUENCE_W (SEQUENCE_W),
      .INDEX_W    (INDEX_W)
  ) held_slot (
      .clk                  (clk),
      .rst                  (rst),
      .load                 (held_slot_load),
      .load_index           (held_in_index),
      .load_known_rows      (held_in_known_rows),
      .s_context_dest       (held_in_dest),
      .s_context_mode       (held_in_mode),
      .s_context_sequence   (held_in_sequence),
      .s_context_limit      (held_in_limit),
      .s_context_fill       (held_in_fill),
      .s_context_number     (held_in_number),
      .s_context_handle     (held_in_handle),
      .s_context_addr       (held_in_addr),
      .s_context_page1      (held_in_page1),
      .s_context_cross      (held_in_cross),
      .s_context_first_bytes(held_in_first_bytes),
      .last_write_row       (last_write_row_reg),
      .last_write_frame     (last_write_frame_reg),
      .verdict_valid        (held_verdict_valid),
      .take                 (held_take),
      .verdict_write        (held_in_write),
      .verdict_length       (held_in_length),
      .verdict_slot_page    (held_in_slot_page),
      .ring_ready           (held_ring_ready),
      .stop_hit             (1'b0),
      .hold_bursts          (held_hold_bursts),
      .hold_complete        (held_hold_complete),
      .throttle             (held_throttle),
      .grant                (held_grant),
      .want                 (held_want),
      .emit                 (held_emit),
      .complete             (held_complete),
      .stop_mark            (held_stop_mark),
      .frame_valid          (held_valid),
      .verdict_in           (held_verdict_in),
      .counted              (held_counted),
      .data_frame           (held_data),
      .ring_frame           (held_ring),
      .cut_data             (held_cut),
      .frame_sequence       (held_sequence),
      .index                (held_index),
      .burst_start          (held_start),
      .burst_bytes          (held_bytes),
      .burst_addr_low       (held_addr_low),
      .burst_addr_high      (held_addr_high),
      .burst_number         (held_number),
      .burst_frame_start    (held_frame_start),
      .burst_release_row    (held_release_row),
      .burst_handle         (held_handle),
      .emitted              (held_emitted)
  );

  cfx_place_frame #(
      .MAX_PAYLOAD(MAX_PAYLOAD),
      .SEQUENCE_W (SEQUENCE_W),
      .INDEX_W    (INDEX_W)
  ) cut_slot (
      .clk                  (clk),
      .rst                  (rst),
      .load                 (cut_load),
      .load_index           (next_index_reg),
      .load_known_rows      (load_known_rows),
      .s_context_dest       (s_context_dest),
      .s_context_mode       (s_context_mode),
      .s_context_sequence   (s_context_sequence),
      .s_context_limit      (s_context_limit),
      .s_context_fill       (s_context_fill),
      .s_context_number     (s_context_number),
      .s_context_handle     (s_context_handle),
      .s_context_addr       (s_context_addr),
      .s_context_page1      (s_context_page1),
      .s_context_cross      (s_context_cross),
      .s_context_first_bytes(s_context_first_bytes),
      .last_write_row       (last_write_row_reg),
      .last_write_frame     (last_write_frame_reg),
      .verdict_valid        (cut_verdict_valid),
      .take                 (cut_take),
      .verdict_write        (s_verdict_write),
      .verdict_length       (s_verdict_length),
      .verdict_slot_page    (slot_page),
      .ring_ready           (1'b1),
      .stop_hit             (cut_stop_hit),
      .hold_bursts          (1'b0),
      .hold_complete        (cut_hold_complete),
      .throttle             (1'b0),
      .grant                (cut_grant),
      .want                 (cut_want),
      .emit                 (cut_emit),
      .complete             (cut_complete),
      .stop_mark            (cut_stop_mark),
      .frame_valid          (cut_valid),
      .verdict_in           (cut_verdict_in),
      .counted              (cut_counted),
      .data_frame           (cut_data),
      .ring_frame           (cut_ring),
      .cut_data             (cut_cut),
      .frame_sequence       (cut_sequence),
      .index                (cut_index),
      .burst_start          (cut_start),
      .burst_bytes          (cut_bytes),
      .burst_addr_low       (cut_addr_low),
      .burst_addr_high      (cut_addr_high),
      .burst_number         (cut_number),
      .burst_frame_start    (cut_frame_start),
      .burst_release_row    (cut_release_row),
      .burst_handle         (cut_handle),
      .emitted              (cut_emitted)
  );

  // ---- Loads -----------------------------------------------------------------
  // A cut-through frame of the held frame's exchange and another SEQ_ID waits
  // for the held frame when the buffer bytes they can write overlap, so
  // writes of two sequences to the same bytes keep their frame order. Frames
  // of one sequence never overlap.
  reg [`CFX_OFFSET_W:0] held_range_start_reg;
  reg [`CFX_OFFSET_W:0] held_range_end_reg;

  wire context_cut;
  wire same_exchange;
  wire other_sequence;
  wire ranges_meet;
  wire held_overlap;
  wire queued_same_exchange;
  wire queued_other_sequence;
  wire queued_ranges_meet;
  wire queued_overlap;
  wire overlap_wait;
  wire waiting_full;
  wire held_free;
  wire cut_free;

  assign context_cut = (s_context_dest == `CFX_DEST_DATA) && (s_context_mode == `CFX_MODE_CUT);
  assign same_exchange = (held_sequence[ESB_W-1:0] == s_context_sequence[ESB_W-1:0]);
  assign other_sequence = (held_sequence[SEQUENCE_W-1:ESB_W] !=
                           s_context_sequence[SEQUENCE_W-1:ESB_W]);
  assign ranges_meet = (s_context_start < held_range_end_reg) &&
                       (held_range_start_reg < s_context_end);
  assign held_overlap = held_valid && held_data && same_exchange && other_sequence && ranges_meet;
  assign queued_same_exchange = (queued_sequence_reg[ESB_W-1:0] == s_context_sequence[ESB_W-1:0]);
  assign queued_other_sequence = (queued_sequence_reg[SEQUENCE_W-1:ESB_W] !=
                                  s_context_sequence[SEQUENCE_W-1:ESB_W]);
  assign queued_ranges_meet = (s_context_start < queued_range_end_reg) &&
                              (queued_range_start_reg < s_context_end);
  assign queued_overlap = queued_valid_reg && (queued_dest_reg == `CFX_DEST_DATA) &&
                          queued_same_exchange && queued_other_sequence && queued_ranges_meet;
  assign overlap_wait = held_overlap || queued_overlap;
  assign held_free = !held_valid || held_complete;
  assign cut_free = !cut_valid || cut_complete;

  assign cut_load = s_context_valid && context_cut && cut_free && !overlap_wait;
  assign held_load = s_context_valid && !context_cut && held_free && !queued_valid_reg;
  assign queued_load = s_context_valid && !context_cut && held_valid &&
                       !held_complete && !queued_valid_reg;
  assign held_promote = queued_valid_reg && held_free;
  assign held_slot_load = held_load || held_promote;
  assign s_context_ready = cut_load || held_load || queued_load;

  // ---- Verdicts --------------------------------------------------------------
  // Verdicts come in index order, so each belongs to the oldest frame still
  // without one. The held slot's frame is older than the queued frame.
  wire held_needs;
  wire queued_needs;
  wire cut_needs;

  assign held_needs = held_valid && !held_verdict_in;
  assign queued_needs = queued_valid_reg && !queued_verdict_reg;
  assign cut_needs = cut_valid && !cut_verdict_in;
  assign held_verdict_valid = held_stored_reg ||
                              (s_verdict_valid && held_needs && !(cut_needs && cut_older_reg));
  assign queued_ring_take = (queued_dest_reg == `CFX_DEST_RING) && s_verdict_write;
  assign queued_take = s_verdict_valid && queued_needs && !held_needs &&
                       !(cut_needs && queued_after_cut_reg) &&
                       (!queued_ring_take || m_ring_ready);
  assign cut_verdict_valid = s_verdict_valid && cut_needs && !(held_needs && held_older_reg) &&
                             !(queued_needs && !queued_after_cut_reg);
  assign s_verdict_ready = (held_take && !held_stored_reg) || queued_take || cut_take;

  // ---- Stopped frames --------------------------------------------------------
  // A stopped frame emits no further burst and sends one mark down the burst
  // path in place of its completion, which counts it as planned for the
  // events. Its verdict, which comes later, completes it as a discard and
  // releases its rows. Stops name cut-through frames in index order.
  wire               stop_head_valid;
  wire [INDEX_W-1:0] stop_head_frame;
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

  assign cut_stop_hit = cut_valid && stop_head_valid && (stop_head_frame == cut_index);
  assign stop_pop = cut_complete && cut_stop_hit;

  // ---- Burst path ------------------------------------------------------------
  // The cut slot has the burst path first. A held frame younger than the cut
  // slot's frame waits for it. While a cut-through frame is loaded or on its
  // way, a held data or ring frame is throttled: it sends bursts of at most
  // two beats, and each only into an empty write path, in which every write
  // burst planned before it has sent its last W beat. The held burst then
  // starts a busy period of the path alone, so with AWREADY and WREADY high
  // it delays the cut-through bursts behind it by its two beats and the row
  // fetch again at the two changes of slot, four cycles, once per busy
  // period. A ring burst adds the wait of the next data address for its last
  // beat. An empty path means that every cut-through frame has caught up
  // with its rows and its verdict, so these delays do not add up along a
  // stream of back-to-back frames. Otherwise a held frame sends full bursts,
  // also while the next cut-through frame waits for it.
  //
  // Once three quarters of the payload buffer are in use, the held frame
  // takes the burst path ahead of the cut slot at full speed. Its rows are
  // released only after it is written, and the frames behind it keep their
  // places in the receive order until then, so waiting longer would stall
  // the link. The last quarter holds the payload
  // that arrives while it is written, at the cost of the latency of the
  // cut-through frames behind it. Nor is it throttled for frames that cannot
  // enter a slot before it completes, or while a full waiting count (below)
  // holds the cut slot until it completes.
  //
  // The record of the next frame reaches the intake about as late as the
  // verdict of the frame before it, so the held slot stays throttled while a
  // queued frame waits for its verdict, and for 15 cycles after the verdict
  // of the held or queued frame and after the cut slot empties. Full bursts
  // queued in those cycles would delay a cut-through frame that follows by
  // up to 64 cycles. While only the cycles after a verdict hold the
  // throttle, a throttled burst may join a path of up to SETTLE_PATH bursts,
  // so a short held frame is not paced by the round trip of every two-beat
  // burst.
  reg  [SETTLE_W-1:0] settle_reg;
  reg  [  PATH_W-1:0] path_bursts_reg;
  wire                settling;
  wire                burst_sent;
  wire                path_empty;
  wire                path_open;
  wire                head_blocked;
  wire                buffer_tight;

  assign buffer_tight = ({2'b00, rows_in_use} >= TIGHT_ROWS) || cut_hold_complete;
  assign head_blocked = s_context_valid &&
                        (context_cut ? overlap_wait :
                                       held_valid && queued_valid_reg);
  assign settling = (settle_reg != {SETTLE_W{1'b0}});
  assign throttle = (cut_valid || ((queued_needs || cut_coming || settling) && !head_blocked)) &&
                    !buffer_tight && !cut_hold_complete;
  assign held_throttle = throttle && (held_data || held_ring);
  assign burst_sent = m_burst_valid && m_burst_ready && m_burst_write;
  assign path_empty = (path_bursts_reg == {PATH_W{1'b0}});
  assign path_open = (cut_valid || cut_coming || queued_needs) ? path_empty :
                     (path_bursts_reg <= SETTLE_PATH);
  assign held_hold_bursts = cut_older_reg || (throttle && !path_open);
  assign held_hold_complete = cut_older_reg;

  assign cut_grant = cut_want && !(buffer_tight && held_want) && m_burst_ready;
  assign held_grant = held_want && (buffer_tight || !cut_want) && m_burst_ready;

  // ---- Completion order ------------------------------------------------------
  // Completions reach the burst path in index order. A cut-through frame that
  // ends, or is stopped, while an older held frame is in planning adds to the
  // waiting count and leaves its release row, and the held frame's completion
  // then counts them all and releases their rows. The cut-through frames
  // behind a queued frame wait in the queued count instead, which becomes the
  // held slot's count when the queued frame enters the slot. The frames
  // counted with a held frame so directly follow it in index order.
  reg  [      TALLY_W-1:0] waiting_count_reg;
  reg                      waiting_rows_reg;
  reg  [`CFX_HANDLE_W-1:0] waiting_release_reg;
  reg  [      TALLY_W-1:0] queued_count_reg;
  reg                      queued_rows_reg;
  reg  [`CFX_HANDLE_W-1:0] queued_release_reg;
  wire                     queued_full;
  wire                     cut_to_queued;

  wire                     cut_defer;
  wire                     cut_counts;
  wire                     held_counts;

  assign waiting_full = (waiting_count_reg == WAITING_MAX);
  assign cut_defer = held_older_reg;
  assign queued_full = (queued_count_reg == WAITING_MAX);
  assign cut_to_queued = queued_valid_reg && !queued_after_cut_reg;
  assign cut_hold_complete = held_older_reg && (cut_to_queued ? queued_full : waiting_full);
  assign cut_counts = cut_stop_mark || (cut_complete && !cut_counted);
  assign held_counts = held_complete && !held_counted;

  // ---- Burst output ----------------------------------------------------------
  wire held_record;
  wire cut_record;

  assign held_record = held_emit || held_complete;
  assign cut_record = cut_emit || (!cut_defer && (cut_complete || cut_stop_mark));

  assign m_burst_valid = cut_grant ? cut_record : held_record;
  assign m_burst_write = cut_grant ? cut_emit : held_emit;
  assign m_burst_lane = cut_grant;
  assign m_burst_ring = !cut_grant && held_ring;
  assign m_burst_start = cut_grant ? cut_start : held_start;
  assign m_burst_bytes = cut_grant ? cut_bytes : held_bytes;
  assign m_burst_addr_low = cut_grant ? cut_addr_low : held_addr_low;
  assign m_burst_addr_high = cut_grant ? cut_addr_high : held_addr_high;
  assign m_burst_number = cut_grant ? cut_number : held_number;
  assign m_burst_frame_start = cut_grant ? cut_frame_start : held_frame_start;
  assign m_burst_complete = cut_grant ? (cut_complete && !cut_defer) : held_complete;
  assign m_burst_count = cut_grant ? {{(TALLY_W - 1) {1'b0}}, cut_counts && !cut_defer} :
                         held_complete ? waiting_count_reg + held_counts : {TALLY_W{1'b0}};
  assign m_burst_release_row = cut_grant ? cut_release_row :
                               waiting_rows_reg ? waiting_release_reg : held_release_row;
  assign m_burst_sequence = cut_grant ? cut_sequence : held_sequence;
  assign m_burst_index = cut_grant ? cut_index : held_index;
  assign m_burst_handle = cut_grant ? cut_handle : held_handle;

  // ---- Ring slots ------------------------------------------------------------
  wire [SLOT_INDEX_W-1:0] slot_index;

  assign slot_index = s_verdict_slot[`CFX_UNS_SLOT_INDEX];
  assign slot_page = cfg_uns_base[`CFX_ADDR_W-1:PAGE_OFFSET_W] +
                     {{(PAGE_W - SLOT_INDEX_W) {1'b0}}, slot_index};

  assign m_ring_valid = (held_take && held_ring && s_verdict_write && !held_stored_reg) ||
                        (queued_take && queued_ring_take);
  assign m_ring_slot = s_verdict_slot;
  assign m_ring_header = s_verdict_header;
  assign m_ring_length = s_verdict_length;
  assign m_ring_rx_id = s_verdict_rx_id;
  assign m_ring_flags = s_verdict_flags;
  assign m_ring_class = s_verdict_class;
  assign m_ring_payload = (s_verdict_length != {`CFX_LEN_W{1'b0}});
  assign m_ring_frame = queued_take ? queued_index_reg : held_index;

  // ---- Discarded cut-through frames ------------------------------------------
  assign kill_valid = cut_take && !s_verdict_write && cut_emitted;
  assign kill_frame = cut_number;

  assign busy = held_valid || cut_valid || queued_valid_reg;

  wire unused_bits;

  assign unused_bits = &{
    1'b0,
    cfg_uns_base[PAGE_OFFSET_W-1:0],
    stop_count,
    held_stop_mark,
    held_cut,
    held_emitted,
    cut_data,
    cut_ring,
    cut_cut
    };

  // ---- Registers -------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      closed_valid_reg     <= 1'b0;
      next_index_reg       <= {INDEX_W{1'b0}};
      last_write_frame_reg <= {`CFX_FRAME_NUMBER_W{1'b0}};
      last_write_row_reg   <= {`CFX_HANDLE_W{1'b0}};
      held_older_reg       <= 1'b0;
      cut_older_reg        <= 1'b0;
      waiting_count_reg    <= {TALLY_W{1'b0}};
      waiting_rows_reg     <= 1'b0;
      queued_valid_reg     <= 1'b0;
      queued_after_cut_reg <= 1'b0;
      queued_verdict_reg   <= 1'b0;
      held_stored_reg      <= 1'b0;
      queued_count_reg     <= {TALLY_W{1'b0}};
      queued_rows_reg      <= 1'b0;
      settle_reg           <= {SETTLE_W{1'b0}};
      path_bursts_reg      <= {PATH_W{1'b0}};
    end else begin
      if (burst_sent && !burst_done) begin
        path_bursts_reg <= path_bursts_reg + 1'b1;
      end else if (burst_done && !burst_sent) begin
        path_bursts_reg <= path_bursts_reg - 1'b1;
      end
      if (held_take || queued_take || cut_valid) begin
        settle_reg <= {SETTLE_W{1'b1}};
      end else if (settle_reg != {SETTLE_W{1'b0}}) begin
        settle_reg <= settle_reg - 1'b1;
      end
      if (write_frame != last_write_frame_reg) begin
        closed_valid_reg <= 1'b1;
      end
      if (cut_load || held_load || queued_load) begin
        next_index_reg <= next_index_reg + 1'b1;
      end

      if (queued_load) begin
        queued_valid_reg <= 1'b1;
      end else if (held_promote) begin
        queued_valid_reg <= 1'b0;
      end
      if (queued_load) begin
        queued_after_cut_reg <= cut_valid && !cut_complete;
      end else if (cut_complete) begin
        queued_after_cut_reg <= 1'b0;
      end
      if (held_promote) begin
        queued_verdict_reg <= 1'b0;
      end else if (queued_take) begin
        queued_verdict_reg <= 1'b1;
      end
      if (held_promote) begin
        held_stored_reg <= queued_verdict_reg || queued_take;
      end else if (held_take) begin
        held_stored_reg <= 1'b0;
      end
      last_write_frame_reg <= write_frame;
      last_write_row_reg   <= write_row;

      if (cut_load) begin
        held_older_reg <= (held_valid && !held_complete) || queued_valid_reg;
      end else if (held_complete) begin
        held_older_reg <= cut_to_queued;
      end
      if (held_load) begin
        cut_older_reg <= cut_valid && !cut_complete;
      end else if (held_promote) begin
        cut_older_reg <= queued_after_cut_reg;
      end else if (cut_complete) begin
        cut_older_reg <= 1'b0;
      end

      if (held_complete) begin
        waiting_count_reg <= queued_valid_reg ? queued_count_reg : {TALLY_W{1'b0}};
        waiting_rows_reg  <= queued_valid_reg && queued_rows_reg;
        queued_count_reg  <= {TALLY_W{1'b0}};
        queued_rows_reg   <= 1'b0;
      end else if (cut_grant && cut_defer && cut_to_queued) begin
        queued_count_reg <= queued_count_reg + {{(TALLY_W - 1) {1'b0}}, cut_counts};
        if (cut_complete) begin
          queued_rows_reg <= 1'b1;
        end
      end else if (cut_grant && cut_defer) begin
        waiting_count_reg <= waiting_count_reg + {{(TALLY_W - 1) {1'b0}}, cut_counts};
        if (cut_complete) begin
          waiting_rows_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (write_frame != last_write_frame_reg) begin
      closed_frame_reg <= last_write_frame_reg;
      closed_row_reg   <= last_write_row_reg;
    end
    if (held_complete && queued_valid_reg) begin
      waiting_release_reg <= queued_release_reg;
    end else if (cut_grant && cut_defer && cut_complete && !cut_to_queued) begin
      waiting_release_reg <= cut_release_row;
    end
    if (cut_grant && cut_defer && cut_complete && cut_to_queued) begin
      queued_release_reg <= cut_release_row;
    end
    if (held_promote) begin
      held_range_start_reg <= queued_range_start_reg;
      held_range_end_reg   <= queued_range_end_reg;
    end else if (held_load) begin
      held_range_start_reg <= s_context_start;
      held_range_end_reg   <= s_context_end;
    end
    if (queued_load) begin
      queued_dest_reg        <= s_context_dest;
      queued_mode_reg        <= s_context_mode;
      queued_sequence_reg    <= s_context_sequence;
      queued_limit_reg       <= s_context_limit;
      queued_fill_reg        <= s_context_fill;
      queued_number_reg      <= s_context_number;
      queued_handle_reg      <= s_context_handle;
      queued_addr_reg        <= s_context_addr;
      queued_page1_reg       <= s_context_page1;
      queued_cross_reg       <= s_context_cross;
      queued_first_bytes_reg <= s_context_first_bytes;
      queued_range_start_reg <= s_context_start;
      queued_range_end_reg   <= s_context_end;
      queued_index_reg       <= next_index_reg;
    end
    if (queued_take) begin
      queued_write_reg <= s_verdict_write;
      queued_length_reg <= s_verdict_length;
      queued_slot_page_reg <= slot_page;
    end
  end

endmodule
