// ============================================================================
// cfx_place_event.v : completion release order and write error marks
// ============================================================================
`include "cfx_defs.vh"

module cfx_place_event #(
    parameter EXCH_LOG2 = 12,
    parameter SEQ_ID_W  = 8,
    parameter INDEX_W   = 10
) (
    input wire clk,
    input wire rst,
    input wire run,

    // ---- Events from the sequence tracker ----------------------------------
    input  wire                  s_event_valid,
    output wire                  s_event_ready,
    input  wire [`CFX_CPL_W-1:0] s_event_data,
    input  wire [   INDEX_W-1:0] s_event_tag,

    // ---- Data burst owners, in planning order of each slot ------------------
    input  wire                 s_owner_valid,
    output wire                 s_owner_ready,
    input  wire                 s_owner_lane,
    input  wire [EXCH_LOG2-1:0] s_owner_esb,
    input  wire [ SEQ_ID_W-1:0] s_owner_seq_id,
    input  wire [  INDEX_W-1:0] s_owner_frame,

    // ---- Data write beats and responses ------------------------------------
    input wire       data_beat,
    input wire       data_beat_strobed,
    input wire       data_beat_last,
    input wire       data_response,
    input wire [1:0] data_response_code,

    // ---- Progress ----------------------------------------------------------
    input  wire [INDEX_W-1:0] frames_completed,
    input  wire               slot_pending,
    input  wire [INDEX_W-1:0] slot_frame,
    input  wire [INDEX_W-1:0] next_index,
    output wire               verdict_hold,

    // ---- Completion entries ------------------------------------------------
    output wire                  m_event_valid,
    input  wire                  m_event_ready,
    output wire [`CFX_CPL_W-1:0] m_event_data,

    // ---- Room for the entries of a timer check -----------------------------
    output wire check_room,

    output wire busy
);

  // ---- Sizes -----------------------------------------------------------------
  // Events after an unsolicited slot wait for its payload responses and then
  // its descriptor response, about 280 cycles at a 128-cycle response time,
  // so both tables cover that time at one event per 128-byte frame. Each
  // planning slot has its own queue of 256 data bursts, because one RAM macro
  // of that depth is smaller than 128 entries in flops. The queues also hold
  // every burst planned while the marks are cleared after reset.
  localparam BURSTS = 256;
  localparam EVENTS = 128;
  localparam EVENT_PTR_W = $clog2(EVENTS) + 1;

  // A mark entry holds the SEQ_IDs of up to two sequences of one exchange
  // with a failed data write, and an overflow bit. Two exchanges share a row
  // so that the default build fits one 2,048-deep macro.
  localparam MARK_ENTRY_W = 2 * (SEQ_ID_W + 1) + 1;
  localparam MARK_POSITION_W = 1;
  localparam MARK_WORD_W = MARK_ENTRY_W << MARK_POSITION_W;
  localparam MARK_ROW_W = EXCH_LOG2 - MARK_POSITION_W;
  localparam MARK_ROWS = 1 << MARK_ROW_W;

  // mark entry fields
  localparam MARK_ID0_LO = 0;
  localparam MARK_VALID0 = SEQ_ID_W;
  localparam MARK_ID1_LO = SEQ_ID_W + 1;
  localparam MARK_VALID1 = 2 * SEQ_ID_W + 1;
  localparam MARK_OVERFLOW = 2 * SEQ_ID_W + 2;

  // event classes for the write error mark
  localparam [1:0] MARK_NONE = 2'd0;
  localparam [1:0] MARK_SEQUENCE = 2'd1;
  localparam [1:0] MARK_EXCHANGE = 2'd2;
  localparam [1:0] MARK_CLEAR = 2'd3;

  localparam [1:0] ST_INIT = 2'd0;
  localparam [1:0] ST_IDLE = 2'd1;
  localparam [1:0] ST_MARK = 2'd2;
  localparam [1:0] ST_OUT = 2'd3;

  // ---- Frame order -----------------------------------------------------------
  // Frame indexes wrap, and every index compared here lies within half the
  // index range of every other, so a wrapped difference gives the order.
  function precedes;
    input [INDEX_W-1:0] frame;
    input [INDEX_W-1:0] tag;
    reg [INDEX_W-1:0] difference;
    begin
      difference = frame - tag;
      precedes   = difference[INDEX_W-1];
    end
  endfunction

  // ---- Data bursts -----------------------------------------------------------
  // Every data burst has an entry from planning until the mark processor has
  // applied its response. Cut-through frames are planned ahead of an older
  // held frame, so each planning slot keeps its own queue of entries, in
  // index order, in one half of the owner RAM. Responses return in issue
  // order, and a short issue queue names the slot of each burst and whether
  // any of its strobes was set. Responses of a frame are applied only after
  // every event that came before the frame's verdict. A head register holds
  // the entry at each slot's apply pointer, read ahead as the pointer moves.
  localparam LANE_BURSTS = BURSTS;
  localparam LANE_PTR_W = $clog2(LANE_BURSTS) + 1;
  localparam ISSUE = 64;
  localparam ISSUE_PTR_W = $clog2(ISSUE) + 1;
  localparam OWNER_W = EXCH_LOG2 + SEQ_ID_W + INDEX_W;

  reg  [   2*BURSTS-1:0] owner_error_reg;
  reg  [      ISSUE-1:0] issue_lane_reg;
  reg  [      ISSUE-1:0] issue_strobed_reg;
  reg                    burst_strobed_reg;
  reg  [ISSUE_PTR_W-1:0] issue_push_ptr_reg;
  reg  [ISSUE_PTR_W-1:0] issue_beat_ptr_reg;
  reg  [ISSUE_PTR_W-1:0] issue_response_ptr_reg;
  reg                    mark_lane_reg;

  wire [ISSUE_PTR_W-2:0] issue_push_index;
  wire [ISSUE_PTR_W-2:0] issue_beat_index;
  wire [ISSUE_PTR_W-2:0] issue_response_index;
  wire                   issue_full;
  wire                   response_lane;
  wire                   owner_push;
  wire [    OWNER_W-1:0] owner_rdata;

  assign issue_push_index = issue_push_ptr_reg[ISSUE_PTR_W-2:0];
  assign issue_beat_index = issue_beat_ptr_reg[ISSUE_PTR_W-2:0];
  assign issue_response_index = issue_response_ptr_reg[ISSUE_PTR_W-2:0];
  assign issue_full = (issue_push_ptr_reg ==
                       {~issue_response_ptr_reg[ISSUE_PTR_W-1], issue_response_index});
  assign response_lane = issue_lane_reg[issue_response_index];

  // per slot: 0 held, 1 cut-through
  reg  [LANE_PTR_W-1:0] plan_ptr_reg    [0:1];
  reg  [LANE_PTR_W-1:0] response_ptr_reg[0:1];
  reg  [LANE_PTR_W-1:0] apply_ptr_reg   [0:1];
  reg  [   OWNER_W-1:0] owner_head_reg  [0:1];
  reg  [           1:0] loaded_reg;
  reg  [           1:0] on_ram_reg;

  wire [LANE_PTR_W-1:0] apply_after     [0:1];
  wire [   OWNER_W-1:0] owner_head      [0:1];
  wire [   INDEX_W-1:0] lane_frame      [0:1];
  wire [           1:0] lane_pending;
  wire [           1:0] lane_responded;
  wire [           1:0] lane_full;
  wire [           1:0] lane_ready;
  wire [           1:0] lane_step;
  wire [           1:0] lane_read_want;
  wire [           1:0] lane_early;
  wire [           1:0] lane_done;

  reg                   apply_step;
  wire                  apply_ready;
  wire                  apply_pick;
  wire                  apply_lane;
  wire [LANE_PTR_W-2:0] apply_index;
  wire                  owner_read;
  wire                  read_lane;
  wire [LANE_PTR_W-2:0] read_index;
  wire [LANE_PTR_W-2:0] push_index;

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      assign apply_after[lane] = apply_ptr_reg[lane] + 1'b1;
      assign owner_head[lane] = on_ram_reg[lane] ? owner_rdata : owner_head_reg[lane];
      assign lane_frame[lane] = owner_head[lane][INDEX_W-1:0];
      assign lane_pending[lane] = (apply_ptr_reg[lane] != plan_ptr_reg[lane]);
      assign lane_responded[lane] = (apply_ptr_reg[lane] != response_ptr_reg[lane]);
      assign lane_full[lane] = (plan_ptr_reg[lane] ==
                                {~apply_ptr_reg[lane][LANE_PTR_W-1],
                                 apply_ptr_reg[lane][LANE_PTR_W-2:0]});
      assign lane_step[lane] = apply_step && (apply_lane == lane);
      assign lane_read_want[lane] = lane_step[lane] ? (apply_after[lane] != plan_ptr_reg[lane]) :
                                    (!loaded_reg[lane] && lane_pending[lane]);
    end
  endgenerate

  assign owner_push = s_owner_valid && s_owner_ready;
  assign s_owner_ready = !lane_full[s_owner_lane] && !issue_full;

  // Planning writes take the port first, and the read ahead waits a cycle.
  // When both slots want a read, the one that just stepped goes first.
  assign owner_read = !owner_push && (lane_read_want[0] || lane_read_want[1]);
  assign read_lane = (lane_read_want[0] && lane_read_want[1]) ? lane_step[1] : lane_read_want[1];
  assign read_index = lane_step[read_lane] ? apply_after[read_lane][LANE_PTR_W-2:0] :
                      apply_ptr_reg[read_lane][LANE_PTR_W-2:0];
  assign push_index = plan_ptr_reg[s_owner_lane][LANE_PTR_W-2:0];

  cfx_ram_sp #(
      .DEPTH(2 * BURSTS),
      .WIDTH(OWNER_W)
  ) owners (
      .clk  (clk),
      .en   (owner_push || owner_read),
      .we   (owner_push),
      .addr (owner_push ? {s_owner_lane, push_index} : {read_lane, read_index}),
      .wdata({s_owner_seq_id, s_owner_esb, s_owner_frame}),
      .rdata(owner_rdata)
  );

  wire [EXCH_LOG2-1:0] apply_esb;
  wire [ SEQ_ID_W-1:0] apply_seq_id;

  assign apply_seq_id = owner_head[apply_lane][OWNER_W-1:EXCH_LOG2+INDEX_W];
  assign apply_esb    = owner_head[apply_lane][EXCH_LOG2+INDEX_W-1:INDEX_W];

  // ---- Events ----------------------------------------------------------------
  // An event carries the number of verdicts before it. It leaves once every
  // frame with a lower index is planned and all their data bursts and ring
  // slots are acknowledged. The event RAM keeps the tag beside the entry, and
  // the head entry is read ahead and held on the RAM output until it leaves.
  localparam ENTRY_W = `CFX_CPL_W + INDEX_W;

  reg  [EVENT_PTR_W-1:0] tail_ptr_reg;
  reg  [EVENT_PTR_W-1:0] head_ptr_reg;
  reg                    head_loaded_reg;

  wire [EVENT_PTR_W-2:0] tail_index;
  wire [EVENT_PTR_W-2:0] head_index;
  wire                   events_full;
  wire                   head_valid;
  wire [    ENTRY_W-1:0] event_rdata;
  wire [ `CFX_CPL_W-1:0] head_data;
  wire [    INDEX_W-1:0] head_tag;
  wire                   frames_done;
  wire                   bursts_done;
  wire                   slots_done;

  assign tail_index  = tail_ptr_reg[EVENT_PTR_W-2:0];
  assign head_index  = head_ptr_reg[EVENT_PTR_W-2:0];
  assign events_full = (tail_ptr_reg == {~head_ptr_reg[EVENT_PTR_W-1], head_index});
  assign head_valid  = (head_ptr_reg != tail_ptr_reg);
  assign head_data   = event_rdata[`CFX_CPL_W-1:0];
  assign head_tag    = event_rdata[ENTRY_W-1:`CFX_CPL_W];
  assign frames_done = !precedes(frames_completed, head_tag);
  assign bursts_done = lane_done[0] && lane_done[1];
  assign slots_done  = !slot_pending || !precedes(slot_frame, head_tag);

  // ---- Event classes ---------------------------------------------------------
  wire [`CFX_CPL_TYPE_W-1:0] head_type;
  wire                       head_sequence;
  wire                       head_exchange;
  wire                       head_close;
  wire [                1:0] head_mark;
  wire [               15:0] head_rx_id;
  wire [      EXCH_LOG2-1:0] head_esb;
  wire [               16:0] head_rx_id_wide;
  wire [       SEQ_ID_W-1:0] head_seq_id;

  assign head_type = head_data[`CFX_CPL_TYPE];
  assign head_sequence = (head_type == `CFX_CPL_SEQ_DELIVERED) ||
                         (head_type == `CFX_CPL_SEQ_DISCARDED);
  assign head_exchange = (head_type == `CFX_CPL_ABORTED) || (head_type == `CFX_CPL_TERMINATED);
  assign head_close = (head_type == `CFX_CPL_COMMAND_DONE) &&
                      (head_data[`CFX_CPL_CMD_OPCODE] == `CFX_CMD_CLOSE_EXCHANGE);
  assign head_mark = head_sequence ? MARK_SEQUENCE : head_exchange ? MARK_EXCHANGE :
                     head_close ? MARK_CLEAR : MARK_NONE;
  assign head_rx_id = head_data[`CFX_CPL_RX_ID];
  assign head_rx_id_wide = {1'b0, head_rx_id};
  assign head_esb = head_rx_id_wide[EXCH_LOG2-1:0];
  assign head_seq_id = head_data[`CFX_CPL_SEQ_ID];

  // ---- Write error marks -----------------------------------------------------
  // A failed burst adds its SEQ_ID to the entry of its exchange. A sequence
  // result reports and removes its own SEQ_ID, while an abort, a termination
  // or a close empties the entry. A third SEQ_ID sets the overflow bit, which
  // reports every later result of the exchange until the entry is emptied.
  function [MARK_ENTRY_W-1:0] entry_of;
    input [MARK_WORD_W-1:0] word;
    input [MARK_POSITION_W-1:0] position;
    begin
      entry_of = word[position*MARK_ENTRY_W+:MARK_ENTRY_W];
    end
  endfunction

  function [MARK_WORD_W-1:0] with_entry;
    input [MARK_WORD_W-1:0] word;
    input [MARK_POSITION_W-1:0] position;
    input [MARK_ENTRY_W-1:0] entry;
    begin
      with_entry = word;
      with_entry[position*MARK_ENTRY_W+:MARK_ENTRY_W] = entry;
    end
  endfunction

  function holds;
    input [MARK_ENTRY_W-1:0] entry;
    input which;
    input [SEQ_ID_W-1:0] seq_id;
    begin
      if (which) holds = entry[MARK_VALID1] && (entry[MARK_ID1_LO+:SEQ_ID_W] == seq_id);
      else holds = entry[MARK_VALID0] && (entry[MARK_ID0_LO+:SEQ_ID_W] == seq_id);
    end
  endfunction

  reg  [                1:0] state_reg;
  reg  [                1:0] state_next;
  reg  [     MARK_ROW_W-1:0] init_row_reg;

  wire [    MARK_WORD_W-1:0] mark_rdata;
  reg                        mark_enable;
  reg                        mark_write;
  reg  [     MARK_ROW_W-1:0] mark_row;
  reg  [    MARK_WORD_W-1:0] mark_wdata;

  wire [     MARK_ROW_W-1:0] apply_row;
  wire [     MARK_ROW_W-1:0] head_row;
  wire [MARK_POSITION_W-1:0] apply_position;
  wire [MARK_POSITION_W-1:0] head_position;

  assign apply_row      = apply_esb[EXCH_LOG2-1:MARK_POSITION_W];
  assign head_row       = head_esb[EXCH_LOG2-1:MARK_POSITION_W];
  assign apply_position = apply_esb[MARK_POSITION_W-1:0];
  assign head_position  = head_esb[MARK_POSITION_W-1:0];

  // entry with the failed burst's SEQ_ID added
  wire [MARK_ENTRY_W-1:0] apply_entry;
  wire                    apply_hit0;
  wire                    apply_hit1;
  wire                    apply_known;
  reg  [MARK_ENTRY_W-1:0] apply_added;

  assign apply_entry = entry_of(mark_rdata, apply_position);
  assign apply_hit0  = holds(apply_entry, 1'b0, apply_seq_id);
  assign apply_hit1  = holds(apply_entry, 1'b1, apply_seq_id);
  assign apply_known = apply_entry[MARK_OVERFLOW] || apply_hit0 || apply_hit1;

  always @(*) begin
    apply_added = apply_entry;
    if (!apply_known) begin
      if (!apply_entry[MARK_VALID0]) begin
        apply_added[MARK_VALID0] = 1'b1;
        apply_added[MARK_ID0_LO+:SEQ_ID_W] = apply_seq_id;
      end else if (!apply_entry[MARK_VALID1]) begin
        apply_added[MARK_VALID1] = 1'b1;
        apply_added[MARK_ID1_LO+:SEQ_ID_W] = apply_seq_id;
      end else begin
        apply_added[MARK_OVERFLOW] = 1'b1;
      end
    end
  end

  // head event's report and the entry it leaves
  wire [MARK_ENTRY_W-1:0] head_entry;
  wire                    head_hit0;
  wire                    head_hit1;
  wire                    head_any;
  reg                     report;
  reg                     head_change;
  reg  [MARK_ENTRY_W-1:0] head_left;

  assign head_entry = entry_of(mark_rdata, head_position);
  assign head_hit0 = holds(head_entry, 1'b0, head_seq_id);
  assign head_hit1 = holds(head_entry, 1'b1, head_seq_id);
  assign head_any = head_entry[MARK_OVERFLOW] || head_entry[MARK_VALID0] || head_entry[MARK_VALID1];

  always @(*) begin
    report      = 1'b0;
    head_change = 1'b0;
    head_left   = {MARK_ENTRY_W{1'b0}};
    case (head_mark)
      MARK_SEQUENCE: begin
        report                 = head_entry[MARK_OVERFLOW] || head_hit0 || head_hit1;
        head_change            = head_hit0 || head_hit1;
        head_left              = head_entry;
        head_left[MARK_VALID0] = head_entry[MARK_VALID0] && !head_hit0;
        head_left[MARK_VALID1] = head_entry[MARK_VALID1] && !head_hit1;
      end
      MARK_EXCHANGE: begin
        report      = head_any;
        head_change = head_any;
      end
      MARK_CLEAR: begin
        head_change = head_any;
      end
      default: begin
        head_left = head_entry;
      end
    endcase
  end

  cfx_ram_sp #(
      .DEPTH(MARK_ROWS),
      .WIDTH(MARK_WORD_W)
  ) marks (
      .clk  (clk),
      .en   (mark_enable),
      .we   (mark_write),
      .addr (mark_row),
      .wdata(mark_wdata),
      .rdata(mark_rdata)
  );

  // ---- Event RAM -------------------------------------------------------------
  // Arriving events take the port first, and the read ahead waits a cycle.
  wire event_read;
  wire event_write;

  assign s_event_ready = run && !events_full;
  assign event_write   = s_event_valid && s_event_ready;

  // Timer checks are offered to the context pipeline only while the queue
  // keeps CHECK_ROOM entries free. A check gives at most four entries, and
  // the rest of the room covers the entries of the operations already in the
  // pipeline, so the entries of checks never fill the queue and stall the
  // received frames behind it.
  localparam CHECK_ROOM = 32;
  localparam [EVENT_PTR_W-1:0] CHECK_LIMIT = EVENTS - CHECK_ROOM;

  reg                    check_room_reg;
  wire [EVENT_PTR_W-1:0] events_used;

  assign events_used = tail_ptr_reg - head_ptr_reg;
  assign check_room  = check_room_reg;

  always @(posedge clk) begin
    if (rst) begin
      check_room_reg <= 1'b0;
    end else begin
      check_room_reg <= run && (events_used < CHECK_LIMIT);
    end
  end
  assign event_read = head_valid && !head_loaded_reg && !event_write;

  cfx_ram_sp #(
      .DEPTH(EVENTS),
      .WIDTH(ENTRY_W)
  ) event_store (
      .clk  (clk),
      .en   (event_read || event_write),
      .we   (event_write),
      .addr (event_write ? tail_index : head_index),
      .wdata({s_event_tag, s_event_data}),
      .rdata(event_rdata)
  );

  // ---- Burst queue heads -----------------------------------------------------
  // Each slot applies its queue in order. When both heads are ready the held
  // slot goes first.
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_head
      assign lane_early[lane] = precedes(lane_frame[lane], head_tag);
      assign lane_ready[lane] = lane_responded[lane] && loaded_reg[lane] &&
                                (!head_valid || (head_loaded_reg && lane_early[lane]));
      assign lane_done[lane] = !lane_pending[lane] || (loaded_reg[lane] && !lane_early[lane]);
    end
  endgenerate

  assign apply_ready = lane_ready[0] || lane_ready[1];
  assign apply_pick  = !lane_ready[0];
  assign apply_lane  = (state_reg == ST_MARK) ? mark_lane_reg : apply_pick;
  assign apply_index = apply_ptr_reg[apply_lane][LANE_PTR_W-2:0];

  // ---- Release ---------------------------------------------------------------
  wire release_ready;
  wire out_accept;

  assign release_ready = head_loaded_reg && frames_done && bursts_done && slots_done;
  assign out_accept = (state_reg == ST_OUT) && m_event_ready;

  always @(*) begin
    state_next  = state_reg;
    mark_enable = 1'b0;
    mark_write  = 1'b0;
    mark_row    = apply_row;
    mark_wdata  = with_entry(mark_rdata, apply_position, apply_added);
    apply_step  = 1'b0;

    case (state_reg)
      ST_INIT: begin
        mark_enable = 1'b1;
        mark_write  = 1'b1;
        mark_row    = init_row_reg;
        mark_wdata  = {MARK_WORD_W{1'b0}};
        if (init_row_reg == {MARK_ROW_W{1'b1}}) begin
          state_next = ST_IDLE;
        end
      end
      ST_IDLE: begin
        if (apply_ready) begin
          if (owner_error_reg[{apply_lane, apply_index}]) begin
            mark_enable = 1'b1;
            state_next  = ST_MARK;
          end else begin
            apply_step = 1'b1;
          end
        end else if (release_ready) begin
          mark_enable = (head_mark != MARK_NONE);
          mark_row    = head_row;
          state_next  = ST_OUT;
        end
      end
      ST_MARK: begin
        mark_enable = !apply_known;
        mark_write  = !apply_known;
        apply_step  = 1'b1;
        state_next  = ST_IDLE;
      end
      default: begin
        if (out_accept) begin
          state_next = ST_IDLE;
          if (head_change) begin
            mark_enable = 1'b1;
            mark_write  = 1'b1;
            mark_row    = head_row;
            mark_wdata  = with_entry(mark_rdata, head_position, head_left);
          end
        end
      end
    endcase
  end

  assign m_event_valid = (state_reg == ST_OUT);
  assign m_event_data = {
    head_data[`CFX_CPL_W-1:`CFX_CPL_FLAG_WRITE_ERROR+1],
    head_data[`CFX_CPL_FLAG_WRITE_ERROR] | report,
    head_data[`CFX_CPL_FLAG_WRITE_ERROR-1:0]
  };

  assign busy = (state_reg != ST_IDLE) || (|lane_pending) || head_valid;

  // ---- Index span ------------------------------------------------------------
  // Verdicts are held while an index in use lies HOLD_SPAN or more behind the
  // next one, so every compared pair stays within half the index range. The
  // hold is registered and the span grows by at most one index per cycle, so
  // the span never passes HOLD_SPAN + 1. While a RAM head is being read, its
  // floor keeps the previous head, which is never newer. Each slot's burst
  // queue has its own floor.
  localparam [INDEX_W-1:0] HOLD_SPAN = (1 << (INDEX_W - 1)) - 4;

  function behind;
    input [INDEX_W-1:0] newest;
    input [INDEX_W-1:0] index;
    reg [INDEX_W-1:0] span;
    begin
      span   = newest - index;
      behind = (span >= HOLD_SPAN);
    end
  endfunction

  reg  [INDEX_W-1:0] burst_floor_reg [0:1];
  reg  [INDEX_W-1:0] event_floor_reg;
  reg                hold_reg;

  wire [INDEX_W-1:0] burst_floor     [0:1];
  wire [        1:0] lane_behind;
  wire [INDEX_W-1:0] event_floor;
  wire               frames_behind;
  wire               bursts_behind;
  wire               events_behind;
  wire               slots_behind;
  wire               hold_next;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_floor
      assign burst_floor[lane] = loaded_reg[lane] ? lane_frame[lane] : burst_floor_reg[lane];
      assign lane_behind[lane] = lane_pending[lane] && behind(next_index, burst_floor[lane]);

      always @(posedge clk) begin
        if (rst) begin
          burst_floor_reg[lane] <= {INDEX_W{1'b0}};
        end else if (loaded_reg[lane]) begin
          burst_floor_reg[lane] <= lane_frame[lane];
        end else if (!lane_pending[lane]) begin
          burst_floor_reg[lane] <= s_owner_frame;
        end
      end
    end
  endgenerate

  assign event_floor = head_loaded_reg ? head_tag : event_floor_reg;
  assign frames_behind = behind(next_index, frames_completed);
  assign bursts_behind = |lane_behind;
  assign events_behind = head_valid && behind(next_index, event_floor);
  assign slots_behind = slot_pending && behind(next_index, slot_frame);
  assign hold_next = frames_behind || bursts_behind || events_behind || slots_behind;
  assign verdict_hold = hold_reg;

  always @(posedge clk) begin
    if (rst) begin
      event_floor_reg <= {INDEX_W{1'b0}};
      hold_reg        <= 1'b0;
    end else begin
      if (head_loaded_reg) begin
        event_floor_reg <= head_tag;
      end else if (!head_valid) begin
        event_floor_reg <= next_index;
      end
      hold_reg <= hold_next;
    end
  end

  wire unused_rx_id;

  assign unused_rx_id = &{1'b0, head_rx_id_wide[16:EXCH_LOG2]};

  // ---- Registers -------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      tail_ptr_reg    <= {EVENT_PTR_W{1'b0}};
      head_ptr_reg    <= {EVENT_PTR_W{1'b0}};
      head_loaded_reg <= 1'b0;
      state_reg       <= ST_INIT;
      init_row_reg    <= {MARK_ROW_W{1'b0}};
    end else begin
      if (event_write) begin
        tail_ptr_reg <= tail_ptr_reg + 1'b1;
      end
      if (out_accept) begin
        head_ptr_reg    <= head_ptr_reg + 1'b1;
        head_loaded_reg <= 1'b0;
      end else if (event_read) begin
        head_loaded_reg <= 1'b1;
      end
      state_reg <= state_next;
      if (state_reg == ST_INIT) begin
        init_row_reg <= init_row_reg + 1'b1;
      end
    end
  end

  // ---- Strobed bursts --------------------------------------------------------
  // A discarded cut-through frame can send bursts with every byte strobe off.
  // Such a burst writes nothing, so an error response to it marks no
  // sequence. W bursts leave in issue order, ahead of their responses.
  always @(posedge clk) begin
    if (rst) begin
      burst_strobed_reg      <= 1'b0;
      issue_push_ptr_reg     <= {ISSUE_PTR_W{1'b0}};
      issue_beat_ptr_reg     <= {ISSUE_PTR_W{1'b0}};
      issue_response_ptr_reg <= {ISSUE_PTR_W{1'b0}};
      mark_lane_reg          <= 1'b0;
    end else begin
      if (state_reg == ST_IDLE) begin
        mark_lane_reg <= apply_pick;
      end
      if (data_beat) begin
        if (data_beat_last) begin
          burst_strobed_reg  <= 1'b0;
          issue_beat_ptr_reg <= issue_beat_ptr_reg + 1'b1;
        end else begin
          burst_strobed_reg <= burst_strobed_reg || data_beat_strobed;
        end
      end
      if (owner_push) begin
        issue_push_ptr_reg <= issue_push_ptr_reg + 1'b1;
      end
      if (data_response) begin
        issue_response_ptr_reg <= issue_response_ptr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (owner_push) begin
      issue_lane_reg[issue_push_index] <= s_owner_lane;
    end
    if (data_beat && data_beat_last) begin
      issue_strobed_reg[issue_beat_index] <= burst_strobed_reg || data_beat_strobed;
    end
    if (data_response) begin
      owner_error_reg[{
        response_lane, response_ptr_reg[response_lane][LANE_PTR_W-2:0]
      }] <= (data_response_code != `CFX_AXI_RESP_OKAY) && issue_strobed_reg[issue_response_index];
    end
  end

  // ---- Slot queues -----------------------------------------------------------
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_queue
      always @(posedge clk) begin
        if (rst) begin
          plan_ptr_reg[lane]     <= {LANE_PTR_W{1'b0}};
          response_ptr_reg[lane] <= {LANE_PTR_W{1'b0}};
          apply_ptr_reg[lane]    <= {LANE_PTR_W{1'b0}};
          loaded_reg[lane]       <= 1'b0;
          on_ram_reg[lane]       <= 1'b0;
        end else begin
          if (owner_push && (s_owner_lane == lane)) begin
            plan_ptr_reg[lane] <= plan_ptr_reg[lane] + 1'b1;
          end
          if (data_response && (response_lane == lane)) begin
            response_ptr_reg[lane] <= response_ptr_reg[lane] + 1'b1;
          end
          if (lane_step[lane]) begin
            apply_ptr_reg[lane] <= apply_after[lane];
          end
          if (owner_read && (read_lane == lane)) begin
            loaded_reg[lane] <= 1'b1;
          end else if (lane_step[lane]) begin
            loaded_reg[lane] <= 1'b0;
          end
          on_ram_reg[lane] <= owner_read && (read_lane == lane);
        end
      end

      always @(posedge clk) begin
        if (on_ram_reg[lane]) begin
          owner_head_reg[lane] <= owner_rdata;
        end
      end
    end
  endgenerate

endmodule
