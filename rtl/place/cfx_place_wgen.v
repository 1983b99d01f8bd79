// ============================================================================
// cfx_place_wgen.v : payload row fetch, realignment and write beats
// ============================================================================
`include "cfx_defs.vh"

module cfx_place_wgen (
    input wire clk,
    input wire rst,

    // ---- Row fetch commands ------------------------------------------------
    input  wire                       s_fetch_valid,
    output wire                       s_fetch_ready,
    input  wire [  `CFX_HANDLE_W-1:0] s_fetch_row,
    input  wire [`CFX_PBUF_ROW_W-1:0] s_fetch_count,
    input  wire                       s_fetch_release,
    input  wire [  `CFX_HANDLE_W-1:0] s_fetch_release_row,

    // ---- Beat commands -----------------------------------------------------
    input  wire                           s_beat_valid,
    output wire                           s_beat_ready,
    input  wire                           s_beat_ring,
    input  wire [                    3:0] s_beat_last,
    input  wire [    `CFX_PBUF_ROW_W-1:0] s_beat_first_beat,
    input  wire [  `CFX_BEAT_BYTES_W-2:0] s_beat_rotate,
    input  wire [  `CFX_BEAT_BYTES_W-2:0] s_beat_first_lane,
    input  wire [  `CFX_BEAT_BYTES_W-2:0] s_beat_last_lane,
    input  wire [    `CFX_PBUF_ROW_W-1:0] s_beat_need_low,
    input  wire [    `CFX_PBUF_ROW_W-1:0] s_beat_need_high,
    input  wire [`CFX_FRAME_NUMBER_W-1:0] s_beat_frame,
    input  wire                           s_beat_restart,
    input  wire [    `CFX_PBUF_ROW_W-1:0] s_beat_restart_row,
    input  wire                           s_beat_switch,

    // ---- Write addresses accepted by the manager ---------------------------
    input wire aw_accepted,

    // ---- Discarded cut-through frames --------------------------------------
    input wire                           kill_valid,
    input wire [`CFX_FRAME_NUMBER_W-1:0] kill_frame,

    // ---- Payload buffer ----------------------------------------------------
    output wire                        m_pbuf_rd_valid,
    input  wire                        m_pbuf_rd_ready,
    output wire [`CFX_PBUF_SLOT_W-1:0] m_pbuf_rd_row,
    input  wire                        s_pbuf_rd_valid,
    input  wire [   2*`CFX_BEAT_W-1:0] s_pbuf_rd_data,
    input  wire [   `CFX_HANDLE_W-1:0] write_row,
    output wire [   `CFX_HANDLE_W-1:0] release_row,

    // ---- Data write beats --------------------------------------------------
    output wire                       m_dw_w_valid,
    input  wire                       m_dw_w_ready,
    output wire [    `CFX_BEAT_W-1:0] m_dw_w_data,
    output wire [`CFX_AXI_STRB_W-1:0] m_dw_w_strb,
    output wire                       m_dw_w_last,

    // ---- Ring payload write beats ------------------------------------------
    output wire                       m_ring_w_valid,
    input  wire                       m_ring_w_ready,
    output wire [    `CFX_BEAT_W-1:0] m_ring_w_data,
    output wire [`CFX_AXI_STRB_W-1:0] m_ring_w_strb,
    output wire                       m_ring_w_last,

    // ---- Completed bursts --------------------------------------------------
    output wire data_w_done,
    output wire ring_w_done,

    output wire switch_wait,

    output wire busy
);

  // ---- Sizes -----------------------------------------------------------------
  localparam ROW_W = 2 * `CFX_BEAT_W;
  localparam COUNT_W = `CFX_PBUF_ROW_W;
  localparam LANE_W = `CFX_BEAT_BYTES_W - 1;
  localparam LANES = `CFX_BEAT_BYTES;
  localparam ROW_QUEUE_DEPTH = 4;
  localparam CREDIT_W = 4;
  localparam KILL_ENTRIES = 12;
  localparam OUT_W = 1 + `CFX_BEAT_W + `CFX_AXI_STRB_W + 1 + `CFX_FRAME_NUMBER_W;
  localparam [`CFX_HANDLE_W-1:0] BUFFER_ROWS = `CFX_PBUF_SLOTS;

  // ---- Row fetch -------------------------------------------------------------
  // Rows are read in frame order. A release point moves only after every row
  // before it has been read, so ingress never overwrites a row still needed.
  reg  [              COUNT_W-1:0] issued_reg;
  reg  [              COUNT_W-1:0] issued_next;
  reg                              inflight_reg;
  reg  [        `CFX_HANDLE_W-1:0] release_row_reg;
  reg  [        `CFX_HANDLE_W-1:0] release_row_next;

  wire [        `CFX_HANDLE_W-1:0] issued_wide;
  wire [        `CFX_HANDLE_W-1:0] fetch_row;
  wire [        `CFX_HANDLE_W-1:0] written_distance;
  wire                             row_written;
  wire [$clog2(ROW_QUEUE_DEPTH):0] row_queue_count;
  wire [$clog2(ROW_QUEUE_DEPTH):0] rows_held;
  wire                             row_space;
  wire                             rows_left;
  wire                             read_request;
  wire                             read_accept;
  wire [              COUNT_W-1:0] issued_after;
  wire                             fetch_done;

  assign issued_wide = {{(`CFX_HANDLE_W - COUNT_W) {1'b0}}, issued_reg};
  assign fetch_row = s_fetch_row + issued_wide;
  assign written_distance = write_row - fetch_row;
  assign row_written      = (written_distance != {`CFX_HANDLE_W{1'b0}}) &&
                            (written_distance <= BUFFER_ROWS);
  assign rows_held = row_queue_count + {{$clog2(ROW_QUEUE_DEPTH) {1'b0}}, inflight_reg};
  assign row_space = (rows_held < ROW_QUEUE_DEPTH);
  assign rows_left = (issued_reg != s_fetch_count);
  assign read_request = s_fetch_valid && rows_left && row_written && row_space;
  assign read_accept = read_request && m_pbuf_rd_ready;
  assign issued_after = issued_reg + {{(COUNT_W - 1) {1'b0}}, read_accept};
  assign fetch_done = s_fetch_valid && (issued_after == s_fetch_count);

  assign m_pbuf_rd_valid = read_request;
  assign m_pbuf_rd_row = fetch_row[`CFX_PBUF_SLOT_W-1:0];
  assign s_fetch_ready = fetch_done;
  assign release_row = release_row_reg;

  always @(*) begin
    issued_next      = issued_after;
    release_row_next = release_row_reg;
    if (fetch_done) begin
      issued_next = {COUNT_W{1'b0}};
      if (s_fetch_release) begin
        release_row_next = s_fetch_release_row;
      end
    end
  end

  // ---- Row queue -------------------------------------------------------------
  wire             row_valid;
  wire             row_pop;
  wire [ROW_W-1:0] row_data;
  wire             row_in_ready;

  cfx_fifo #(
      .DEPTH(ROW_QUEUE_DEPTH),
      .WIDTH(ROW_W)
  ) row_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_pbuf_rd_valid),
      .s_ready(row_in_ready),
      .s_data (s_pbuf_rd_data),
      .m_valid(row_valid),
      .m_ready(row_pop),
      .m_data (row_data),
      .count  (row_queue_count)
  );

  // ---- Burst in progress -----------------------------------------------------
  // A burst starts only after its address was accepted, so W never leads AW.
  reg                            active_reg;
  reg                            ring_reg;
  reg  [                    3:0] beat_reg;
  reg  [                    3:0] last_reg;
  reg  [            COUNT_W-1:0] source_beat_reg;
  reg  [             LANE_W-1:0] rotate_reg;
  reg  [             LANE_W-1:0] first_lane_reg;
  reg  [             LANE_W-1:0] last_lane_reg;
  reg  [            COUNT_W-1:0] need_low_reg;
  reg  [            COUNT_W-1:0] need_high_reg;
  reg  [`CFX_FRAME_NUMBER_W-1:0] frame_reg;
  reg  [           CREDIT_W-1:0] credit_reg;

  reg                            active_next;
  reg                            ring_next;
  reg  [                    3:0] beat_next;
  reg  [                    3:0] last_next;
  reg  [            COUNT_W-1:0] source_beat_next;
  reg  [             LANE_W-1:0] rotate_next;
  reg  [             LANE_W-1:0] first_lane_next;
  reg  [             LANE_W-1:0] last_lane_next;
  reg  [            COUNT_W-1:0] need_low_next;
  reg  [            COUNT_W-1:0] need_high_next;
  reg  [`CFX_FRAME_NUMBER_W-1:0] frame_next;
  reg  [           CREDIT_W-1:0] credit_next;

  // ---- Window of two rows ----------------------------------------------------
  // The window holds the last two rows taken from the queue. The second row
  // is row popped-1 of the frame and the first is row popped-2. A burst that
  // fetched again from its own first row restarts the count there.
  reg  [              ROW_W-1:0] window_low_reg;
  reg  [              ROW_W-1:0] window_high_reg;
  reg  [            COUNT_W-1:0] popped_reg;
  reg  [            COUNT_W-1:0] popped_next;

  // source beats of the output beat, limited to those that carry data
  wire [            COUNT_W-1:0] beat_low;
  wire [            COUNT_W-1:0] beat_high;
  wire                           beat_low_negative;
  wire [            COUNT_W-1:0] needed_high;
  wire [            COUNT_W-1:0] needed_row;
  wire                           unused_needed;
  wire                           need_pop;
  wire [            COUNT_W-1:0] popped_after;
  wire                           have_rows;
  wire                           select_free;

  assign beat_low = source_beat_reg;
  assign beat_high = source_beat_reg + 1'b1;
  assign beat_low_negative = beat_low[COUNT_W-1];
  assign needed_high = ($signed(beat_high) < $signed(need_high_reg)) ? beat_high : need_high_reg;
  assign needed_row = {1'b0, needed_high[COUNT_W-1:1]};
  assign unused_needed = needed_high[0];
  assign need_pop = active_reg && (popped_reg <= needed_row);

  // A row is taken only when the select stage can move, so the window it
  // reads next cycle is exactly the window this cycle decided on.
  assign row_pop = need_pop && row_valid && select_free;
  assign popped_after = popped_reg + {{(COUNT_W - 1) {1'b0}}, row_pop};
  assign have_rows = (popped_after > needed_row);

  // the window starts at beat 2*(popped-2), which is even, so the index of a
  // beat in it is its low two bits less an even number
  wire [1:0] low_index;

  assign low_index = beat_low[1:0] - {popped_after[0], 1'b0};

  // byte strobes of the beat
  wire [LANES-1:0] lanes_all;
  wire [LANES-1:0] first_mask;
  wire [LANES-1:0] last_mask;
  wire [LANES-1:0] strobe;

  assign lanes_all  = {LANES{1'b1}};
  assign first_mask = (beat_reg == 4'd0) ? (lanes_all << first_lane_reg) : lanes_all;
  assign last_mask  = (beat_reg == last_reg) ? (lanes_all >> (~last_lane_reg)) : lanes_all;
  assign strobe     = first_mask & last_mask;

  // ---- Select stage ----------------------------------------------------------
  // The beat pair is picked from the window registers one cycle after the
  // decision, which keeps the row pop off the wide select path.
  reg                            select_valid_reg;
  reg                            select_ring_reg;
  reg  [                    1:0] select_index_reg;
  reg  [             LANE_W-1:0] select_rotate_reg;
  reg  [              LANES-1:0] select_strobe_reg;
  reg                            select_last_reg;
  reg  [`CFX_FRAME_NUMBER_W-1:0] select_frame_reg;

  wire [            2*ROW_W-1:0] window;
  wire [                    1:0] high_index;
  wire [        `CFX_BEAT_W-1:0] low_data;
  wire [        `CFX_BEAT_W-1:0] high_data;
  wire                           select_push;

  assign window     = {window_high_reg, window_low_reg};
  assign high_index = select_index_reg + 1'b1;
  assign low_data   = window[select_index_reg*`CFX_BEAT_W+:`CFX_BEAT_W];
  assign high_data  = window[high_index*`CFX_BEAT_W+:`CFX_BEAT_W];

  // ---- Beat issue ------------------------------------------------------------
  wire out_in_ready;
  wire produce;
  wire burst_end;
  wire credit_ok;
  wire start;

  assign select_push  = select_valid_reg && out_in_ready;
  assign select_free  = !select_valid_reg || select_push;
  assign produce      = active_reg && have_rows && select_free;
  assign burst_end    = produce && (beat_reg == last_reg);
  assign credit_ok    = (credit_reg != {CREDIT_W{1'b0}}) || aw_accepted;
  assign start        = s_beat_valid && credit_ok && (!active_reg || burst_end);

  assign s_beat_ready = start;

  wire [CREDIT_W-1:0] credit_after;

  assign credit_after = credit_reg + {{(CREDIT_W - 1) {1'b0}}, aw_accepted} -
                        {{(CREDIT_W - 1) {1'b0}}, start};

  always @(*) begin
    active_next      = active_reg;
    ring_next        = ring_reg;
    beat_next        = beat_reg;
    last_next        = last_reg;
    source_beat_next = source_beat_reg;
    rotate_next      = rotate_reg;
    first_lane_next  = first_lane_reg;
    last_lane_next   = last_lane_reg;
    need_low_next    = need_low_reg;
    need_high_next   = need_high_reg;
    frame_next       = frame_reg;
    credit_next      = credit_after;
    popped_next      = popped_after;

    if (produce) begin
      beat_next        = beat_reg + 1'b1;
      source_beat_next = source_beat_reg + 1'b1;
      if (burst_end) begin
        active_next = 1'b0;
      end
    end

    if (start) begin
      active_next      = 1'b1;
      ring_next        = s_beat_ring;
      beat_next        = 4'd0;
      last_next        = s_beat_last;
      source_beat_next = s_beat_first_beat;
      rotate_next      = s_beat_rotate;
      first_lane_next  = s_beat_first_lane;
      last_lane_next   = s_beat_last_lane;
      need_low_next    = s_beat_need_low;
      need_high_next   = s_beat_need_high;
      frame_next       = s_beat_frame;
      if (s_beat_restart) begin
        popped_next = s_beat_restart_row;
      end
    end
  end

  // ---- Output queue ----------------------------------------------------------
  // The selected beat pair is shifted into place on its way into the queue.
  wire [2*`CFX_BEAT_W-1:0] select_pair;
  wire [2*`CFX_BEAT_W-1:0] shifted;
  wire [        OUT_W-1:0] out_in;
  wire                     unused_shifted;
  wire [        OUT_W-1:0] out_data;
  wire                     out_valid;
  wire                     out_pop;
  wire [              1:0] out_count;

  assign select_pair = {high_data, low_data};
  assign shifted = select_pair >> {select_rotate_reg, 3'b000};
  assign out_in = {
    select_ring_reg, shifted[`CFX_BEAT_W-1:0], select_strobe_reg, select_last_reg, select_frame_reg
  };
  assign unused_shifted = &{1'b0, shifted[2*`CFX_BEAT_W-1:`CFX_BEAT_W]};

  cfx_fifo #(
      .DEPTH(2),
      .WIDTH(OUT_W)
  ) out_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(select_push),
      .s_ready(out_in_ready),
      .s_data (out_in),
      .m_valid(out_valid),
      .m_ready(out_pop),
      .m_data (out_data),
      .count  (out_count)
  );

  wire                           out_ring;
  wire [        `CFX_BEAT_W-1:0] out_beat;
  wire [              LANES-1:0] out_strobe;
  wire                           out_last;
  wire [`CFX_FRAME_NUMBER_W-1:0] out_frame;

  assign {out_ring, out_beat, out_strobe, out_last, out_frame} = out_data;

  // ---- Killed frames ---------------------------------------------------------
  // A discarded cut-through frame keeps its bursts, with every byte strobe
  // off. At most ten bursts sit between the burst stage of the planner and
  // this point, so the last twelve such frames cover every one still here.
  reg     [       KILL_ENTRIES-1:0] kill_used_reg;
  reg     [`CFX_FRAME_NUMBER_W-1:0] kill_list_reg [0:KILL_ENTRIES-1];
  reg                               killed;
  integer                           kill_index;

  always @(*) begin
    killed = 1'b0;
    for (kill_index = 0; kill_index < KILL_ENTRIES; kill_index = kill_index + 1) begin
      if (kill_used_reg[kill_index] && (kill_list_reg[kill_index] == out_frame)) begin
        killed = 1'b1;
      end
    end
  end

  // A beat already offered keeps its strobes until it is taken.
  reg              out_held_reg;
  reg              out_held_killed_reg;

  wire             out_killed;
  wire [LANES-1:0] out_strobe_final;

  assign out_killed = out_held_reg ? out_held_killed_reg : killed;
  assign out_strobe_final = out_killed ? {LANES{1'b0}} : out_strobe;

  assign m_dw_w_valid = out_valid && !out_ring;
  assign m_dw_w_data = out_beat;
  assign m_dw_w_strb = out_strobe_final;
  assign m_dw_w_last = out_last;
  assign m_ring_w_valid = out_valid && out_ring;
  assign m_ring_w_data = out_beat;
  assign m_ring_w_strb = out_strobe_final;
  assign m_ring_w_last = out_last;

  assign out_pop = out_valid && (out_ring ? m_ring_w_ready : m_dw_w_ready);
  assign data_w_done = out_pop && !out_ring && out_last;
  assign ring_w_done = out_pop && out_ring && out_last;

  // ---- Change of planning slot -----------------------------------------------
  // W is idle while a burst that follows one of the other slot waits for its
  // address and fetches its rows again, until its first beat is in the output
  // queue.
  reg switch_wait_reg;
  reg switch_select_reg;

  assign switch_wait = (s_beat_valid && s_beat_switch) || switch_wait_reg || switch_select_reg;

  assign busy = s_fetch_valid || row_valid || inflight_reg || active_reg || select_valid_reg ||
                out_valid || (credit_reg != {CREDIT_W{1'b0}});

  wire unused_queue;

  assign unused_queue = &{1'b0, row_in_ready, out_count, beat_low_negative, need_low_reg};

  // ---- Registers -------------------------------------------------------------
  integer shift_index;

  always @(posedge clk) begin
    if (rst) begin
      issued_reg        <= {COUNT_W{1'b0}};
      inflight_reg      <= 1'b0;
      release_row_reg   <= {`CFX_HANDLE_W{1'b0}};
      active_reg        <= 1'b0;
      credit_reg        <= {CREDIT_W{1'b0}};
      popped_reg        <= {COUNT_W{1'b0}};
      select_valid_reg  <= 1'b0;
      kill_used_reg     <= {KILL_ENTRIES{1'b0}};
      out_held_reg      <= 1'b0;
      switch_wait_reg   <= 1'b0;
      switch_select_reg <= 1'b0;
    end else begin
      if (start) begin
        switch_wait_reg <= s_beat_switch;
      end else if (produce) begin
        switch_wait_reg <= 1'b0;
      end
      switch_select_reg <= switch_wait_reg && produce && !start;
      issued_reg        <= issued_next;
      inflight_reg      <= read_accept;
      release_row_reg   <= release_row_next;
      active_reg        <= active_next;
      credit_reg        <= credit_next;
      popped_reg        <= popped_next;
      if (produce) begin
        select_valid_reg <= 1'b1;
      end else if (select_push) begin
        select_valid_reg <= 1'b0;
      end
      if (kill_valid) begin
        kill_used_reg <= {kill_used_reg[KILL_ENTRIES-2:0], 1'b1};
      end
      out_held_reg <= out_valid && !out_pop;
    end
  end

  always @(posedge clk) begin
    ring_reg        <= ring_next;
    beat_reg        <= beat_next;
    last_reg        <= last_next;
    source_beat_reg <= source_beat_next;
    rotate_reg      <= rotate_next;
    first_lane_reg  <= first_lane_next;
    last_lane_reg   <= last_lane_next;
    need_low_reg    <= need_low_next;
    need_high_reg   <= need_high_next;
    frame_reg       <= frame_next;

    if (row_pop) begin
      window_low_reg  <= window_high_reg;
      window_high_reg <= row_data;
    end

    if (produce) begin
      select_ring_reg   <= ring_reg;
      select_index_reg  <= low_index;
      select_rotate_reg <= rotate_reg;
      select_strobe_reg <= strobe;
      select_last_reg   <= (beat_reg == last_reg);
      select_frame_reg  <= frame_reg;
    end

    out_held_killed_reg <= out_killed;

    if (kill_valid) begin
      kill_list_reg[0] <= kill_frame;
      for (shift_index = 1; shift_index < KILL_ENTRIES; shift_index = shift_index + 1) begin
        kill_list_reg[shift_index] <= kill_list_reg[shift_index-1];
      end
    end
  end

endmodule
