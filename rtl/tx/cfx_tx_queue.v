// ============================================================================
// cfx_tx_queue.v : held send commands in exchange order
// ============================================================================
`include "cfx_defs.vh"
`include "cfx_tx.vh"

module cfx_tx_queue (
    input wire clk,
    input wire rst,

    // ---- Commands ----------------------------------------------------------
    input  wire                  s_cmd_valid,
    output wire                  s_cmd_ready,
    input  wire [`CFX_CMD_W-1:0] s_cmd_data,

    // ---- Dispatch to a slot --------------------------------------------------
    input  wire                       slot_available,
    output wire                       m_dispatch_valid,
    input  wire                       m_dispatch_ready,
    output wire [`CFX_TX_ENTRY_W-1:0] m_dispatch_entry,
    output wire [     `CFX_CMD_W-1:0] m_dispatch_data,

    // ---- Retire ----------------------------------------------------------------
    input wire                       s_retire_valid,
    input wire [`CFX_TX_ENTRY_W-1:0] s_retire_entry,
    input wire                       s_refuse_valid,
    input wire [`CFX_TX_ENTRY_W-1:0] s_refuse_entry,

    output wire [`CFX_TX_ENTRY_W:0] held_count,
    output wire [`CFX_TX_ENTRY_W:0] waiting_count,
    output wire                     busy
);

  localparam ENTRIES = `CFX_TX_QUEUE;
  localparam ENTRY_W = `CFX_TX_ENTRY_W;
  localparam COUNT_W = `CFX_TX_ENTRY_W + 1;
  localparam RX_ID_W = `CFX_ESB_W;

  reg     [ENTRIES-1:0] valid_reg;
  reg     [ENTRIES-1:0] valid_next;
  reg     [ENTRIES-1:0] dispatched_reg;
  reg     [ENTRIES-1:0] dispatched_next;
  reg     [ENTRIES-1:0] tail_reg;
  reg     [ENTRIES-1:0] tail_next;
  reg     [ENTRIES-1:0] behind_reg;
  reg     [ENTRIES-1:0] behind_next;
  reg     [RX_ID_W-1:0] rx_id_reg          [0:ENTRIES-1];
  reg     [ENTRY_W-1:0] ahead_reg          [0:ENTRIES-1];
  reg     [ENTRY_W-1:0] free_index_reg;
  reg     [ENTRY_W-1:0] free_index_next;
  reg                   free_any_reg;
  reg                   free_any_next;
  reg     [ENTRY_W-1:0] pointer_reg;
  reg     [ENTRY_W-1:0] pointer_next;
  reg                   pick_valid_reg;
  reg                   pick_valid_next;
  reg     [ENTRY_W-1:0] pick_index_reg;
  reg     [ENTRY_W-1:0] pick_index_next;
  reg                   out_valid_reg;
  reg                   out_valid_next;
  reg     [ENTRY_W-1:0] out_index_reg;
  reg     [COUNT_W-1:0] held_count_reg;
  reg     [COUNT_W-1:0] held_count_next;
  reg     [COUNT_W-1:0] waiting_count_reg;
  reg     [COUNT_W-1:0] waiting_count_next;

  reg     [ENTRIES-1:0] match;
  reg                   match_any;
  reg     [ENTRY_W-1:0] match_index;
  reg     [ENTRIES-1:0] eligible;
  reg     [ENTRIES-1:0] eligible_high;
  reg                   pick_found;
  reg     [ENTRY_W-1:0] pick_found_index;
  reg     [ENTRIES-1:0] retire_onehot;
  integer               i;

  wire                  accept;
  wire                  new_frame_only;
  wire    [RX_ID_W-1:0] new_rx_id;
  wire                  pick;
  wire                  dispatch;

  // ---- Accept ----------------------------------------------------------------
  // The RAM port is shared, so commands wait while an entry is read or its data
  // is presented.
  assign s_cmd_ready = !rst && free_any_reg && !pick_valid_reg && !out_valid_reg;
  assign accept = s_cmd_valid && s_cmd_ready;
  assign new_frame_only = (s_cmd_data[`CFX_CMD_OPCODE] == `CFX_CMD_SEND_FRAME);
  assign new_rx_id = s_cmd_data[RX_ID_W+15:16];

  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      retire_onehot[i] = (s_retire_valid && (s_retire_entry == i[ENTRY_W-1:0])) ||
          (s_refuse_valid && (s_refuse_entry == i[ENTRY_W-1:0]));
    end
  end

  // ---- Exchange order ----------------------------------------------------------
  // Each exchange has at most one tail entry, so at most one entry matches. A
  // tail that retires in this cycle is not waited on. An end and a refused
  // start can retire two entries in one cycle.
  always @(*) begin
    match_any   = 1'b0;
    match_index = {ENTRY_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      match[i] = valid_reg[i] && tail_reg[i] && !retire_onehot[i] && (rx_id_reg[i] == new_rx_id) &&
          !new_frame_only;
      if (match[i]) begin
        match_any   = 1'b1;
        match_index = i[ENTRY_W-1:0];
      end
    end
  end

  // ---- Round-robin pick ------------------------------------------------------------
  always @(*) begin
    pick_found       = 1'b0;
    pick_found_index = {ENTRY_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      eligible[i]      = valid_reg[i] && !dispatched_reg[i] && !behind_reg[i];
      eligible_high[i] = eligible[i] && (i[ENTRY_W-1:0] >= pointer_reg);
    end
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (eligible[i]) begin
        pick_found       = 1'b1;
        pick_found_index = i[ENTRY_W-1:0];
      end
    end
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (eligible_high[i]) begin
        pick_found_index = i[ENTRY_W-1:0];
      end
    end
  end

  assign pick = pick_found && slot_available && !pick_valid_reg && !out_valid_reg;
  assign dispatch = m_dispatch_valid && m_dispatch_ready;

  // ---- Entry state -------------------------------------------------------------------
  always @(*) begin
    valid_next         = valid_reg;
    dispatched_next    = dispatched_reg;
    tail_next          = tail_reg;
    behind_next        = behind_reg;
    pointer_next       = pointer_reg;
    pick_valid_next    = pick;
    pick_index_next    = pick_index_reg;
    out_valid_next     = out_valid_reg;
    held_count_next    = held_count_reg;
    waiting_count_next = waiting_count_reg;

    // retire
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (retire_onehot[i]) begin
        valid_next[i]      = 1'b0;
        dispatched_next[i] = 1'b0;
        tail_next[i]       = 1'b0;
      end
      if (behind_reg[i] && ((s_retire_valid && (ahead_reg[i] == s_retire_entry)) ||
                            (s_refuse_valid && (ahead_reg[i] == s_refuse_entry)))) begin
        behind_next[i] = 1'b0;
      end
    end

    // accept
    if (accept) begin
      valid_next[free_index_reg]      = 1'b1;
      dispatched_next[free_index_reg] = 1'b0;
      tail_next[free_index_reg]       = !new_frame_only;
      behind_next[free_index_reg]     = match_any;
      if (match_any) begin
        tail_next[match_index] = 1'b0;
      end
    end

    // pick, read, present
    if (pick) begin
      dispatched_next[pick_found_index] = 1'b1;
      pick_index_next                   = pick_found_index;
      pointer_next                      = pick_found_index + 1'b1;
    end
    if (pick_valid_reg) begin
      out_valid_next = 1'b1;
    end else if (dispatch) begin
      out_valid_next = 1'b0;
    end

    // counts
    held_count_next = held_count_reg + {{(COUNT_W - 1) {1'b0}}, accept} -
        {{(COUNT_W - 1) {1'b0}}, s_retire_valid} - {{(COUNT_W - 1) {1'b0}}, s_refuse_valid};
    if (accept && !pick) begin
      waiting_count_next = waiting_count_reg + 1'b1;
    end else if (!accept && pick) begin
      waiting_count_next = waiting_count_reg - 1'b1;
    end
  end

  // ---- Free entry ------------------------------------------------------------------------
  always @(*) begin
    free_any_next   = 1'b0;
    free_index_next = {ENTRY_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!valid_next[i]) begin
        free_any_next   = 1'b1;
        free_index_next = i[ENTRY_W-1:0];
      end
    end
  end

  // ---- Entry RAM ---------------------------------------------------------------------------
  cfx_ram_sp #(
      .DEPTH(ENTRIES),
      .WIDTH(`CFX_CMD_W)
  ) ram (
      .clk  (clk),
      .en   (accept || pick_valid_reg),
      .we   (accept),
      .addr (accept ? free_index_reg : pick_index_reg),
      .wdata(s_cmd_data),
      .rdata(m_dispatch_data)
  );

  // ---- Registers -----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      valid_reg         <= {ENTRIES{1'b0}};
      dispatched_reg    <= {ENTRIES{1'b0}};
      tail_reg          <= {ENTRIES{1'b0}};
      behind_reg        <= {ENTRIES{1'b0}};
      free_index_reg    <= {ENTRY_W{1'b0}};
      free_any_reg      <= 1'b1;
      pointer_reg       <= {ENTRY_W{1'b0}};
      pick_valid_reg    <= 1'b0;
      out_valid_reg     <= 1'b0;
      held_count_reg    <= {COUNT_W{1'b0}};
      waiting_count_reg <= {COUNT_W{1'b0}};
    end else begin
      valid_reg         <= valid_next;
      dispatched_reg    <= dispatched_next;
      tail_reg          <= tail_next;
      behind_reg        <= behind_next;
      free_index_reg    <= free_index_next;
      free_any_reg      <= free_any_next;
      pointer_reg       <= pointer_next;
      pick_valid_reg    <= pick_valid_next;
      out_valid_reg     <= out_valid_next;
      held_count_reg    <= held_count_next;
      waiting_count_reg <= waiting_count_next;
    end
  end

  always @(posedge clk) begin
    pick_index_reg <= pick_index_next;
    if (pick_valid_reg) begin
      out_index_reg <= pick_index_reg;
    end
    if (accept) begin
      rx_id_reg[free_index_reg] <= new_rx_id;
      ahead_reg[free_index_reg] <= match_index;
    end
  end

  assign m_dispatch_valid = out_valid_reg;
  assign m_dispatch_entry = out_index_reg;
  assign held_count       = held_count_reg;
  assign waiting_count    = waiting_count_reg;
  assign busy             = (held_count_reg != {COUNT_W{1'b0}}) || out_valid_reg;

endmodule
