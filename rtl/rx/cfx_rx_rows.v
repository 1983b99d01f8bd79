// ============================================================================
// cfx_rx_rows.v : payload row map, free list and row release
// ============================================================================
`include "cfx_defs.vh"

module cfx_rx_rows (
    input wire clk,
    input wire rst,

    // ---- Row allocation -----------------------------------------------------
    input  wire                        alloc_take,
    input  wire [`CFX_PBUF_SLOT_W-1:0] alloc_slot,
    output wire [ `CFX_PBUF_ROW_W-1:0] alloc_row,
    output wire                        row_available,

    // ---- Reads through the map ----------------------------------------------
    input  wire                        s_read_valid,
    output wire                        s_read_ready,
    input  wire [`CFX_PBUF_SLOT_W-1:0] s_read_slot,
    output wire                        m_read_valid,
    input  wire                        m_read_ready,
    output wire [ `CFX_PBUF_ROW_W-1:0] m_read_row,

    // ---- Release ------------------------------------------------------------
    input  wire [`CFX_HANDLE_W-1:0] release_row,
    input  wire                     s_free_valid,
    output wire                     free_room,
    input  wire [`CFX_HANDLE_W-1:0] s_free_start,
    input  wire [`CFX_HANDLE_W-1:0] s_free_end,
    input  wire                     free_go,

    output wire [`CFX_PBUF_ROW_W:0] rows_in_use,
    output wire                     busy
);

  // ---- Sizes ----------------------------------------------------------------
  localparam ROW_W = `CFX_PBUF_ROW_W;
  localparam SLOT_W = `CFX_PBUF_SLOT_W;
  localparam PTR_W = `CFX_HANDLE_W;
  localparam RANGE_W = 2 * PTR_W;
  localparam RANGE_DEPTH = 32;
  localparam RANGE_COUNT_W = $clog2(RANGE_DEPTH) + 1;
  localparam GO_W = RANGE_COUNT_W;

  localparam [31:0] RANGE_ROOM_COUNT = RANGE_DEPTH - 2;
  localparam [RANGE_COUNT_W-1:0] RANGE_ROOM = RANGE_ROOM_COUNT[RANGE_COUNT_W-1:0];

  // ---- Free list ------------------------------------------------------------
  // Rows below the fresh count have been handed out at least once since
  // reset, and every other row is free without an entry in the list, so the
  // list needs no filling after reset.
  reg  [  ROW_W:0] fresh_reg;
  reg              return_valid_reg;

  wire             fresh_left;
  wire             list_valid;
  wire             list_pop;
  wire [ROW_W-1:0] list_row;
  wire [  ROW_W:0] list_count;
  wire             list_ready;
  wire [ROW_W-1:0] return_row;

  assign fresh_left    = !fresh_reg[ROW_W];
  assign row_available = fresh_left || list_valid;
  assign alloc_row     = fresh_left ? fresh_reg[ROW_W-1:0] : list_row;
  assign list_pop      = alloc_take && !fresh_left;
  assign rows_in_use   = fresh_reg - list_count;

  cfx_fifo #(
      .DEPTH(`CFX_PBUF_ROWS),
      .WIDTH(ROW_W)
  ) free_list (
      .clk    (clk),
      .rst    (rst),
      .s_valid(return_valid_reg),
      .s_ready(list_ready),
      .s_data (return_row),
      .m_valid(list_valid),
      .m_ready(list_pop),
      .m_data (list_row),
      .count  (list_count)
  );

  // ---- Released ranges ------------------------------------------------------
  // Every range enters two queues in slot order. The execute queue returns
  // its rows once the placement engine has read them, and the walk queue
  // lets the release walk step over them, so that each row returns once.
  wire                     exec_valid;
  wire                     exec_pop;
  wire [      RANGE_W-1:0] exec_range;
  wire                     walk_valid;
  wire                     walk_pop;
  wire [      RANGE_W-1:0] walk_range;
  wire [RANGE_COUNT_W-1:0] walk_count;
  wire                     range_push;
  wire                     exec_in_ready;
  wire                     walk_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RANGE_COUNT_W-1:0] exec_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // The placement engine takes no burst without room, and can push two more
  // ranges after the room it saw.
  assign free_room  = !rst && (walk_count < RANGE_ROOM);
  assign range_push = s_free_valid;

  cfx_fifo #(
      .DEPTH(RANGE_DEPTH),
      .WIDTH(RANGE_W)
  ) exec_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(range_push),
      .s_ready(exec_in_ready),
      .s_data ({s_free_start, s_free_end}),
      .m_valid(exec_valid),
      .m_ready(exec_pop),
      .m_data (exec_range),
      .count  (exec_count)
  );

  cfx_fifo #(
      .DEPTH(RANGE_DEPTH),
      .WIDTH(RANGE_W)
  ) walk_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(range_push),
      .s_ready(walk_in_ready),
      .s_data ({s_free_start, s_free_end}),
      .m_valid(walk_valid),
      .m_ready(walk_pop),
      .m_data (walk_range),
      .count  (walk_count)
  );

  // ---- Range return ---------------------------------------------------------
  reg  [ GO_W-1:0] go_count_reg;
  reg  [ GO_W-1:0] go_count_next;
  reg  [PTR_W-1:0] exec_cursor_reg;
  reg              exec_started_reg;

  wire [PTR_W-1:0] exec_start;
  wire [PTR_W-1:0] exec_end;
  wire [PTR_W-1:0] exec_slot;
  wire [PTR_W-1:0] exec_after;
  wire             exec_step;

  assign {exec_start, exec_end} = exec_range;
  assign exec_slot = exec_started_reg ? exec_cursor_reg : exec_start;
  assign exec_after = exec_slot + 1'b1;
  assign exec_step = exec_valid && (go_count_reg != {GO_W{1'b0}});
  assign exec_pop = exec_step && (exec_after == exec_end);

  always @(*) begin
    go_count_next = go_count_reg;
    if (free_go && !exec_pop) begin
      go_count_next = go_count_reg + 1'b1;
    end else if (!free_go && exec_pop) begin
      go_count_next = go_count_reg - 1'b1;
    end
  end

  // ---- Release walk ---------------------------------------------------------
  // The walk follows the in-order release row. A range at the walk is
  // stepped over once it has been returned.
  reg  [PTR_W-1:0] walk_reg;
  reg  [PTR_W-1:0] walk_next;
  reg  [ GO_W-1:0] returned_ahead_reg;

  wire [PTR_W-1:0] walk_start;
  wire [PTR_W-1:0] walk_end;
  wire             walk_left;
  wire             walk_at_range;
  wire             walk_step;

  assign {walk_start, walk_end} = walk_range;
  assign walk_left = (walk_reg != release_row);
  assign walk_at_range = walk_valid && (walk_start == walk_reg);
  assign walk_pop = walk_left && walk_at_range && (returned_ahead_reg != {GO_W{1'b0}});
  assign walk_step = walk_left && !walk_at_range && !exec_step;

  always @(*) begin
    walk_next = walk_reg;
    if (walk_pop) begin
      walk_next = walk_end;
    end else if (walk_step) begin
      walk_next = walk_reg + 1'b1;
    end
  end

  // ---- Row map --------------------------------------------------------------
  // A read looks up its row in the cycle of the request, so the map adds no
  // cycle to the latency of cut-through frames.
  wire [SLOT_W-1:0] return_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ PTR_W-1:0] return_slot_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s_read_ready     = !rst && m_read_ready;
  assign m_read_valid     = s_read_valid;
  assign return_slot_wide = exec_step ? exec_slot : walk_reg;
  assign return_slot      = return_slot_wide[SLOT_W-1:0];

  cfx_regfile #(
      .DEPTH(`CFX_PBUF_SLOTS),
      .WIDTH(ROW_W)
  ) map (
      .clk          (clk),
      .write_enable (alloc_take),
      .write_addr   (alloc_slot),
      .write_data   (alloc_row),
      .read_a_addr  (s_read_slot),
      .read_a_data  (m_read_row),
      .read_b_enable(exec_step || walk_step),
      .read_b_addr  (return_slot),
      .read_b_data  (return_row)
  );

  // ---- Registers ------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      fresh_reg          <= {(ROW_W + 1) {1'b0}};
      return_valid_reg   <= 1'b0;
      go_count_reg       <= {GO_W{1'b0}};
      exec_cursor_reg    <= {PTR_W{1'b0}};
      exec_started_reg   <= 1'b0;
      walk_reg           <= {PTR_W{1'b0}};
      returned_ahead_reg <= {GO_W{1'b0}};
    end else begin
      if (alloc_take && fresh_left) begin
        fresh_reg <= fresh_reg + 1'b1;
      end
      return_valid_reg <= exec_step || walk_step;
      go_count_reg     <= go_count_next;
      if (exec_step) begin
        exec_cursor_reg  <= exec_after;
        exec_started_reg <= !exec_pop;
      end
      walk_reg <= walk_next;
      if (exec_pop && !walk_pop) begin
        returned_ahead_reg <= returned_ahead_reg + 1'b1;
      end else if (walk_pop && !exec_pop) begin
        returned_ahead_reg <= returned_ahead_reg - 1'b1;
      end
    end
  end

  assign busy = walk_left || exec_valid || return_valid_reg;

  wire unused_ready;

  assign unused_ready = &{1'b0, list_ready, exec_in_ready, walk_in_ready};

endmodule
