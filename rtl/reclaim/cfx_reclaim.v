// ============================================================================
// cfx_reclaim.v : login reclaim pass over the login map
// ============================================================================
`include "cfx_defs.vh"

module cfx_reclaim #(
    parameter EXCH_LOG2  = 12,
    parameter LOGIN_LOG2 = 9
) (
    input wire clk,
    input wire rst,

    // ---- Stale slots from the login table -----------------------------------
    input  wire                   s_stale_valid,
    input  wire [`CFX_SLOT_W-1:0] s_stale_slot,
    output wire                   m_pass_done,

    // ---- Map updates from the sequence tracker ------------------------------
    input  wire                   s_map_valid,
    output wire                   s_map_ready,
    input  wire [ `CFX_ESB_W-1:0] s_map_esb,
    input  wire [`CFX_SLOT_W-1:0] s_map_slot,
    input  wire                   s_map_set,

    // ---- Terminate requests to the sequence tracker -------------------------
    output wire                  m_term_valid,
    input  wire                  m_term_ready,
    output wire [`CFX_ESB_W-1:0] m_term_esb,

    output wire busy
);

  // ---- Sizes ----------------------------------------------------------------
  localparam ENTRIES = `CFX_MAP_ENTRIES;
  localparam ENTRY_LOG2 = `CFX_MAP_ENTRY_LOG2;
  localparam ROW_LOG2 = EXCH_LOG2 - ENTRY_LOG2;
  localparam ROWS = 1 << ROW_LOG2;
  localparam ENTRY_W = LOGIN_LOG2 + 1;
  localparam ENTRY_VALID = ENTRY_W - 1;
  localparam ROW_W = ENTRIES * ENTRY_W;
  localparam EVENT_DEPTH = 2;
  localparam MATCH_DEPTH = 4;
  localparam MATCH_W = ROW_LOG2 + ENTRIES;
  localparam MATCH_COUNT_W = $clog2(MATCH_DEPTH) + 1;
  localparam HOLD_W = $clog2(`CFX_RECLAIM_HOLDOFF + 1);

  localparam [31:0] LAST_ROW_INDEX = ROWS - 1;
  localparam [31:0] HOLD_LAST_INDEX = `CFX_RECLAIM_HOLDOFF - 1;
  localparam [31:0] MATCH_DEPTH_INDEX = MATCH_DEPTH;
  localparam [ROW_LOG2-1:0] LAST_ROW = LAST_ROW_INDEX[ROW_LOG2-1:0];
  localparam [HOLD_W-1:0] HOLD_LAST = HOLD_LAST_INDEX[HOLD_W-1:0];
  localparam [MATCH_COUNT_W-1:0] MATCH_FULL = MATCH_DEPTH_INDEX[MATCH_COUNT_W-1:0];

  // ---- States ---------------------------------------------------------------
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_HOLD = 2'd1;
  localparam [STATE_W-1:0] ST_WALK = 2'd2;
  localparam [STATE_W-1:0] ST_FLUSH = 2'd3;

  // ---- Stale event queue ----------------------------------------------------
  // The login table starts one pass at a time, so the queue never fills; the
  // bound checker asserts it on the ready.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      `CFX_SLOT_W-1:0] stale_slot;
  wire                         event_ready;
  wire [$clog2(EVENT_DEPTH):0] event_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                         event_valid;
  wire                         event_pop;
  wire [       LOGIN_LOG2-1:0] event_slot;

  assign stale_slot = s_stale_slot;

  cfx_fifo #(
      .DEPTH(EVENT_DEPTH),
      .WIDTH(LOGIN_LOG2)
  ) event_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_stale_valid && !rst),
      .s_ready(event_ready),
      .s_data (stale_slot[LOGIN_LOG2-1:0]),
      .m_valid(event_valid),
      .m_ready(event_pop),
      .m_data (event_slot),
      .count  (event_count)
  );

  // ---- Pass sequencer -------------------------------------------------------
  reg  [      STATE_W-1:0] state_reg;
  reg  [      STATE_W-1:0] state_next;
  reg  [   LOGIN_LOG2-1:0] pass_slot_reg;
  reg  [       HOLD_W-1:0] hold_count_reg;
  reg  [       HOLD_W-1:0] hold_count_next;
  reg  [     ROW_LOG2-1:0] walk_row_reg;
  reg  [     ROW_LOG2-1:0] walk_row_next;
  reg                      done_next;
  reg                      done_reg;

  reg                      read_valid_reg;
  reg  [     ROW_LOG2-1:0] read_row_reg;
  reg                      found_valid_reg;
  reg  [     ROW_LOG2-1:0] found_row_reg;
  reg  [      ENTRIES-1:0] found_mask_reg;
  reg                      term_valid_reg;

  wire                     walk_request;
  wire                     walk_grant;
  wire [        ROW_W-1:0] walk_data;
  wire                     match_valid;
  wire [MATCH_COUNT_W-1:0] match_count;
  wire [MATCH_COUNT_W-1:0] match_in_flight;
  wire                     pipe_empty;

  // A row is read only when the match queue has room for it and for every
  // row still being compared, so the compare stages never stall.
  assign match_in_flight = match_count + {{(MATCH_COUNT_W - 1) {1'b0}}, read_valid_reg} +
      {{(MATCH_COUNT_W - 1) {1'b0}}, found_valid_reg};

  assign walk_request = (state_reg == ST_WALK) && (match_in_flight < MATCH_FULL);
  assign event_pop = (state_reg == ST_IDLE) && event_valid;
  assign pipe_empty = !read_valid_reg && !found_valid_reg && !match_valid && !term_valid_reg;

  always @(*) begin
    state_next      = state_reg;
    hold_count_next = hold_count_reg;
    walk_row_next   = walk_row_reg;
    done_next       = 1'b0;

    case (state_reg)
      ST_IDLE: begin
        hold_count_next = {HOLD_W{1'b0}};
        if (event_valid) begin
          state_next = ST_HOLD;
        end
      end

      ST_HOLD: begin
        hold_count_next = hold_count_reg + 1'b1;
        walk_row_next   = {ROW_LOG2{1'b0}};
        if (hold_count_reg == HOLD_LAST) begin
          state_next = ST_WALK;
        end
      end

      ST_WALK: begin
        if (walk_grant) begin
          walk_row_next = walk_row_reg + 1'b1;
          if (walk_row_reg == LAST_ROW) begin
            state_next = ST_FLUSH;
          end
        end
      end

      default: begin
        if (pipe_empty) begin
          done_next  = 1'b1;
          state_next = ST_IDLE;
        end
      end
    endcase
  end

  // ---- Login map ------------------------------------------------------------
  wire map_busy;
  // Initialisation ends long before the tracker sends its first update; the
  // bound checker reads the flag.
  /* verilator lint_off UNUSEDSIGNAL */
  wire map_init_done;
  /* verilator lint_on UNUSEDSIGNAL */

  cfx_reclaim_map #(
      .EXCH_LOG2 (EXCH_LOG2),
      .LOGIN_LOG2(LOGIN_LOG2)
  ) map (
      .clk         (clk),
      .rst         (rst),
      .s_map_valid (s_map_valid),
      .s_map_ready (s_map_ready),
      .s_map_esb   (s_map_esb),
      .s_map_slot  (s_map_slot),
      .s_map_set   (s_map_set),
      .walk_request(walk_request),
      .walk_row    (walk_row_reg),
      .walk_grant  (walk_grant),
      .walk_data   (walk_data),
      .init_done   (map_init_done),
      .busy        (map_busy)
  );

  // ---- Row compare ----------------------------------------------------------
  reg     [ENTRIES-1:0] row_match;

  integer               entry;

  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      row_match[entry] = walk_data[entry*ENTRY_W+ENTRY_VALID] &&
          (walk_data[entry*ENTRY_W+:LOGIN_LOG2] == pass_slot_reg);
    end
  end

  // ---- Match queue ----------------------------------------------------------
  // Rows without a match are not queued. Room is reserved at the read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire               match_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               match_pop;
  wire [MATCH_W-1:0] match_data;

  cfx_fifo #(
      .DEPTH(MATCH_DEPTH),
      .WIDTH(MATCH_W)
  ) match_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(found_valid_reg),
      .s_ready(match_ready),
      .s_data ({found_row_reg, found_mask_reg}),
      .m_valid(match_valid),
      .m_ready(match_pop),
      .m_data (match_data),
      .count  (match_count)
  );

  // ---- Terminate requests ---------------------------------------------------
  // The head row sends its matches lowest entry first; sent_reg marks those
  // already sent.
  reg     [   ENTRIES-1:0] sent_reg;
  reg     [   ENTRIES-1:0] sent_next;
  reg     [ENTRY_LOG2-1:0] pick_entry;
  reg     [`CFX_ESB_W-1:0] term_esb_reg;
  reg     [`CFX_ESB_W-1:0] term_esb_next;

  wire    [   ENTRIES-1:0] remaining;
  wire    [   ENTRIES-1:0] pick;
  wire                     pick_last;
  wire                     term_load;

  integer                  bit_index;

  assign remaining = match_data[ENTRIES-1:0] & ~sent_reg;
  assign pick      = remaining & (~remaining + 1'b1);
  assign pick_last = (remaining & ~pick) == {ENTRIES{1'b0}};
  assign term_load = match_valid && (!term_valid_reg || m_term_ready);
  assign match_pop = term_load && pick_last;

  always @(*) begin
    pick_entry = {ENTRY_LOG2{1'b0}};
    for (bit_index = 0; bit_index < ENTRIES; bit_index = bit_index + 1) begin
      if (pick[bit_index]) begin
        pick_entry = pick_entry | bit_index[ENTRY_LOG2-1:0];
      end
    end
  end

  always @(*) begin
    sent_next     = sent_reg;
    term_esb_next = term_esb_reg;
    if (term_load) begin
      sent_next                    = pick_last ? {ENTRIES{1'b0}} : (sent_reg | pick);
      term_esb_next                = {`CFX_ESB_W{1'b0}};
      term_esb_next[EXCH_LOG2-1:0] = {match_data[MATCH_W-1:ENTRIES], pick_entry};
    end
  end

  // ---- Registers ------------------------------------------------------------
  always @(posedge clk) begin
    if (event_pop) begin
      pass_slot_reg <= event_slot;
    end
    read_row_reg   <= walk_row_reg;
    found_row_reg  <= read_row_reg;
    found_mask_reg <= row_match;
    term_esb_reg   <= term_esb_next;
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg       <= ST_IDLE;
      hold_count_reg  <= {HOLD_W{1'b0}};
      walk_row_reg    <= {ROW_LOG2{1'b0}};
      done_reg        <= 1'b0;
      read_valid_reg  <= 1'b0;
      found_valid_reg <= 1'b0;
      sent_reg        <= {ENTRIES{1'b0}};
      term_valid_reg  <= 1'b0;
    end else begin
      state_reg       <= state_next;
      hold_count_reg  <= hold_count_next;
      walk_row_reg    <= walk_row_next;
      done_reg        <= done_next;
      read_valid_reg  <= walk_grant;
      found_valid_reg <= read_valid_reg && (|row_match);
      sent_reg        <= sent_next;
      term_valid_reg  <= term_load || (term_valid_reg && !m_term_ready);
    end
  end

  assign m_pass_done = done_reg;
  assign m_term_valid = term_valid_reg;
  assign m_term_esb = term_esb_reg;

  assign busy = event_valid || (state_reg != ST_IDLE) || done_reg || map_busy;

endmodule
