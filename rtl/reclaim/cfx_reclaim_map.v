// ============================================================================
// cfx_reclaim_map.v : login map RAM with its update queue
// ============================================================================
`include "cfx_defs.vh"

module cfx_reclaim_map #(
    parameter EXCH_LOG2  = 12,
    parameter LOGIN_LOG2 = 9
) (
    input wire clk,
    input wire rst,

    // ---- Map updates from the sequence tracker ------------------------------
    input  wire                   s_map_valid,
    output wire                   s_map_ready,
    input  wire [ `CFX_ESB_W-1:0] s_map_esb,
    input  wire [`CFX_SLOT_W-1:0] s_map_slot,
    input  wire                   s_map_set,

    // ---- Walk reads ---------------------------------------------------------
    input  wire                                       walk_request,
    input  wire [  EXCH_LOG2-`CFX_MAP_ENTRY_LOG2-1:0] walk_row,
    output wire                                       walk_grant,
    output wire [`CFX_MAP_ENTRIES*(LOGIN_LOG2+1)-1:0] walk_data,

    output wire init_done,
    output wire busy
);

  // ---- Sizes ----------------------------------------------------------------
  localparam ENTRIES = `CFX_MAP_ENTRIES;
  localparam ENTRY_LOG2 = `CFX_MAP_ENTRY_LOG2;
  localparam ROW_LOG2 = EXCH_LOG2 - ENTRY_LOG2;
  localparam ROWS = 1 << ROW_LOG2;
  localparam ENTRY_W = LOGIN_LOG2 + 1;
  localparam ROW_W = ENTRIES * ENTRY_W;
  localparam UPDATE_W = EXCH_LOG2 + LOGIN_LOG2 + 1;
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_LOG2 = 3;

  localparam [31:0] LAST_ROW_INDEX = ROWS - 1;
  localparam [ROW_LOG2-1:0] LAST_ROW = LAST_ROW_INDEX[ROW_LOG2-1:0];

  // ---- Initialisation -------------------------------------------------------
  reg                init_active_reg;
  reg                init_active_next;
  reg [ROW_LOG2-1:0] init_row_reg;
  reg [ROW_LOG2-1:0] init_row_next;

  always @(*) begin
    init_active_next = init_active_reg;
    init_row_next    = init_row_reg;
    if (init_active_reg) begin
      init_row_next = init_row_reg + 1'b1;
      if (init_row_reg == LAST_ROW) begin
        init_active_next = 1'b0;
      end
    end
  end

  // ---- Update queue ---------------------------------------------------------
  // A flop queue whose rows are all visible to the walk. Index and slot bits
  // above the build's counts are always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ `CFX_ESB_W-1:0] map_esb;
  wire [`CFX_SLOT_W-1:0] map_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [   UPDATE_W-1:0] queue_data_reg  [0:QUEUE_DEPTH-1];
  reg  [QUEUE_DEPTH-1:0] queue_used_reg;
  reg  [QUEUE_DEPTH-1:0] queue_used_next;
  reg  [ QUEUE_LOG2-1:0] queue_head_reg;
  reg  [ QUEUE_LOG2-1:0] queue_tail_reg;

  wire                   queue_push;
  wire                   queue_valid;
  wire                   queue_pop;
  wire [   UPDATE_W-1:0] queue_data;

  assign map_esb     = s_map_esb;
  assign map_slot    = s_map_slot;
  assign s_map_ready = !rst && !queue_used_reg[queue_tail_reg];
  assign queue_push  = s_map_valid && s_map_ready;
  assign queue_valid = queue_used_reg[queue_head_reg];
  assign queue_data  = queue_data_reg[queue_head_reg];

  always @(*) begin
    queue_used_next = queue_used_reg;
    if (queue_pop) begin
      queue_used_next[queue_head_reg] = 1'b0;
    end
    if (queue_push) begin
      queue_used_next[queue_tail_reg] = 1'b1;
    end
  end

  // ---- Read-modify-write ----------------------------------------------------
  // The row is read in one cycle and written in the next, with nothing between,
  // so back-to-back updates of one row need no forwarding.
  reg                      write_pending_reg;
  reg     [  ROW_LOG2-1:0] write_row_reg;
  reg     [ENTRY_LOG2-1:0] write_entry_reg;
  reg     [   ENTRY_W-1:0] write_value_reg;
  reg     [     ROW_W-1:0] write_data;

  wire    [     ROW_W-1:0] ram_rdata;

  integer                  entry;

  always @(*) begin
    write_data = ram_rdata;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (write_entry_reg == entry[ENTRY_LOG2-1:0]) begin
        write_data[entry*ENTRY_W+:ENTRY_W] = write_value_reg;
      end
    end
  end

  // ---- Port arbitration -----------------------------------------------------
  // Updates and walk reads take turns when both wait.
  reg walk_turn_reg;

  assign walk_grant = walk_request && !init_active_reg && !write_pending_reg &&
      (!queue_valid || walk_turn_reg);
  assign queue_pop = queue_valid && !init_active_reg && !write_pending_reg && !walk_grant;

  // ---- Updates merged into a walk read --------------------------------------
  // A walk read does not wait for the updates of its row. The newest queued or
  // offered update of each entry is captured with the read and replaces the
  // RAM entry in the walk data. No read is granted while an update is written,
  // so the RAM already holds every update popped before the read.
  reg     [   ENTRIES-1:0] merge_mask;
  reg     [     ROW_W-1:0] merge_data;
  reg     [   ENTRIES-1:0] merge_mask_reg;
  reg     [     ROW_W-1:0] merge_data_reg;
  reg     [QUEUE_LOG2-1:0] age_place;
  reg     [  UPDATE_W-1:0] age_update;
  reg     [     ROW_W-1:0] merged_row;

  integer                  age;
  integer                  column;

  always @(*) begin
    merge_mask = {ENTRIES{1'b0}};
    merge_data = {ROW_W{1'b0}};
    for (age = 0; age < QUEUE_DEPTH; age = age + 1) begin
      age_place  = queue_head_reg + age[QUEUE_LOG2-1:0];
      age_update = queue_data_reg[age_place];
      if (queue_used_reg[age_place] && age_update[EXCH_LOG2-1:ENTRY_LOG2] == walk_row) begin
        merge_mask[age_update[ENTRY_LOG2-1:0]] = 1'b1;
        merge_data[age_update[ENTRY_LOG2-1:0]*ENTRY_W+:ENTRY_W] =
            age_update[UPDATE_W-1] ? {1'b1, age_update[EXCH_LOG2+:LOGIN_LOG2]} : {ENTRY_W{1'b0}};
      end
    end

    if (s_map_valid && map_esb[EXCH_LOG2-1:ENTRY_LOG2] == walk_row) begin
      merge_mask[map_esb[ENTRY_LOG2-1:0]] = 1'b1;
      merge_data[map_esb[ENTRY_LOG2-1:0]*ENTRY_W+:ENTRY_W] =
          s_map_set ? {1'b1, map_slot[LOGIN_LOG2-1:0]} : {ENTRY_W{1'b0}};
    end
  end

  always @(*) begin
    for (column = 0; column < ENTRIES; column = column + 1) begin
      merged_row[column*ENTRY_W+:ENTRY_W] = merge_mask_reg[column] ?
          merge_data_reg[column*ENTRY_W+:ENTRY_W] : ram_rdata[column*ENTRY_W+:ENTRY_W];
    end
  end

  assign walk_data = merged_row;

  // ---- Map RAM --------------------------------------------------------------
  reg [ROW_LOG2-1:0] ram_addr;
  reg [   ROW_W-1:0] ram_wdata;

  always @(*) begin
    ram_wdata = write_data;
    if (init_active_reg) begin
      ram_addr  = init_row_reg;
      ram_wdata = {ROW_W{1'b0}};
    end else if (write_pending_reg) begin
      ram_addr = write_row_reg;
    end else if (queue_pop) begin
      ram_addr = queue_data[EXCH_LOG2-1:ENTRY_LOG2];
    end else begin
      ram_addr = walk_row;
    end
  end

  cfx_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(ROW_W)
  ) map_ram (
      .clk  (clk),
      .en   (init_active_reg || write_pending_reg || queue_pop || walk_grant),
      .we   (init_active_reg || write_pending_reg),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // ---- Registers ------------------------------------------------------------
  always @(posedge clk) begin
    if (queue_push) begin
      queue_data_reg[queue_tail_reg] <= {
        s_map_set, map_slot[LOGIN_LOG2-1:0], map_esb[EXCH_LOG2-1:0]
      };
    end
    if (walk_grant) begin
      merge_mask_reg <= merge_mask;
      merge_data_reg <= merge_data;
    end
    if (queue_pop) begin
      write_row_reg <= queue_data[EXCH_LOG2-1:ENTRY_LOG2];
      write_entry_reg <= queue_data[ENTRY_LOG2-1:0];
      write_value_reg <= queue_data[UPDATE_W-1] ? {1'b1, queue_data[EXCH_LOG2+:LOGIN_LOG2]} :
          {ENTRY_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      init_active_reg   <= 1'b1;
      init_row_reg      <= {ROW_LOG2{1'b0}};
      write_pending_reg <= 1'b0;
      walk_turn_reg     <= 1'b0;
      queue_used_reg    <= {QUEUE_DEPTH{1'b0}};
      queue_head_reg    <= {QUEUE_LOG2{1'b0}};
      queue_tail_reg    <= {QUEUE_LOG2{1'b0}};
    end else begin
      init_active_reg   <= init_active_next;
      init_row_reg      <= init_row_next;
      write_pending_reg <= queue_pop;
      queue_used_reg    <= queue_used_next;
      if (queue_pop) begin
        walk_turn_reg  <= 1'b1;
        queue_head_reg <= queue_head_reg + 1'b1;
      end else if (walk_grant) begin
        walk_turn_reg <= 1'b0;
      end
      if (queue_push) begin
        queue_tail_reg <= queue_tail_reg + 1'b1;
      end
    end
  end

  assign init_done = !init_active_reg;
  assign busy      = init_active_reg || queue_valid || write_pending_reg;

endmodule
