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
    input  wire                                          slot_one,
    input  wire                                          slot_two,
    input  wire                                          start_free,
    input  wire                                          context_free,
    input  wire                                          hold_any,
    output wire                                          m_dispatch_valid,
    input  wire                                          m_dispatch_ready,
    output wire [                        `CFX_CMD_W-1:0] m_dispatch_data,
    output wire                                          m_dispatch_early,
    output wire [                 `CFX_TX_CONTEXT_W-1:0] m_dispatch_pred,
    output wire                                          m_final_valid,
    input  wire                                          m_final_ready,
    output wire [                 `CFX_TX_CONTEXT_W-1:0] m_final_context,
    output wire [                        `CFX_ESB_W-1:0] m_final_rx_id,
    input  wire [                 `CFX_TX_CONTEXT_W-1:0] dispatch_context,
    input  wire [       `CFX_TX_CONTEXTS*`CFX_ESB_W-1:0] context_rx_id,
    input  wire [                  `CFX_TX_CONTEXTS-1:0] context_early,
    input  wire [`CFX_TX_CONTEXTS*`CFX_TX_SEGMENT_W-1:0] context_segment,
    input  wire                                          s_park_valid,
    input  wire [                 `CFX_TX_CONTEXT_W-1:0] s_park_context,

    // ---- Sequences that end ------------------------------------------------------
    input wire                         s_retire_valid,
    input wire [`CFX_TX_CONTEXT_W-1:0] s_retire_context,
    input wire                         s_refuse_valid,
    input wire [`CFX_TX_CONTEXT_W-1:0] s_refuse_context,

    output wire [`CFX_TX_ENTRY_W:0] waiting_count,
    output wire                     busy
);

  localparam ENTRIES = `CFX_TX_QUEUE;
  localparam ENTRY_W = `CFX_TX_ENTRY_W;
  localparam COUNT_W = `CFX_TX_ENTRY_W + 1;
  localparam RX_ID_W = `CFX_ESB_W;
  localparam CONTEXTS = `CFX_TX_CONTEXTS;
  localparam CONTEXT_W = `CFX_TX_CONTEXT_W;
  localparam SEGMENT_W = `CFX_TX_SEGMENT_W;
  localparam LEN_W = `CFX_LEN_W;

  reg     [        ENTRIES-1:0] valid_reg;
  reg     [        ENTRIES-1:0] valid_next;
  reg     [        ENTRIES-1:0] dispatched_reg;
  reg     [        ENTRIES-1:0] dispatched_next;
  reg     [        ENTRIES-1:0] tail_reg;
  reg     [        ENTRIES-1:0] tail_next;
  reg     [        ENTRIES-1:0] behind_reg;
  reg     [        ENTRIES-1:0] behind_next;
  reg     [        ENTRIES-1:0] on_context_reg;
  reg     [        ENTRIES-1:0] on_context_next;
  reg     [        ENTRIES-1:0] early_reg;
  reg     [        ENTRIES-1:0] early_next;
  reg     [        ENTRIES-1:0] parked_reg;
  reg     [        ENTRIES-1:0] parked_next;
  reg     [        ENTRIES-1:0] no_early_reg;
  reg     [        ENTRIES-1:0] no_early_next;
  reg     [      CONTEXT_W-1:0] own_reg           [0:ENTRIES-1];
  reg                           out_early_reg;
  reg                           final_valid_reg;
  reg                           final_valid_next;
  reg     [        ENTRY_W-1:0] final_index_reg;
  reg     [        ENTRY_W-1:0] final_index_next;
  reg                           final_found;
  reg     [        ENTRY_W-1:0] final_found_index;
  reg     [      CONTEXT_W-1:0] out_pred_reg;
  reg     [      SEGMENT_W-1:0] out_segment_reg;
  reg                           pick_early_reg;
  reg     [       CONTEXTS-1:0] context_tail_reg;
  reg     [       CONTEXTS-1:0] context_tail_next;
  reg     [        RX_ID_W-1:0] rx_id_reg         [0:ENTRIES-1];
  reg     [      CONTEXT_W-1:0] ahead_reg         [0:ENTRIES-1];
  reg     [        ENTRY_W-1:0] free_index_reg;
  reg     [        ENTRY_W-1:0] free_index_next;
  reg                           free_any_reg;
  reg                           free_any_next;
  reg     [ENTRIES*ENTRIES-1:0] older_reg;
  reg     [ENTRIES*ENTRIES-1:0] older_next;
  reg                           pick_valid_reg;
  reg                           pick_valid_next;
  reg     [        ENTRY_W-1:0] pick_index_reg;
  reg     [        ENTRY_W-1:0] pick_index_next;
  reg                           out_valid_reg;
  reg                           out_valid_next;
  reg     [        ENTRY_W-1:0] out_index_reg;
  reg     [        COUNT_W-1:0] held_count_reg;
  reg     [        COUNT_W-1:0] held_count_next;

  reg     [        ENTRIES-1:0] match;
  reg     [       CONTEXTS-1:0] context_match;
  reg     [       CONTEXTS-1:0] context_end;
  reg                           match_any;
  reg                           match_context;
  reg     [      CONTEXT_W-1:0] match_index;
  reg     [        ENTRIES-1:0] repoint;
  reg     [        ENTRIES-1:0] eligible;
  reg     [        ENTRIES-1:0] start_ok;
  reg     [        ENTRIES-1:0] early_ok;
  reg     [        ENTRIES-1:0] final_ok;
  reg                           pick_found_early;
  reg     [        ENTRIES-1:0] candidate;
  reg     [        ENTRIES-1:0] start_wait;
  reg     [        ENTRIES-1:0] oldest;
  reg                           pick_found;
  reg     [        ENTRY_W-1:0] pick_found_index;
  integer                       i;
  integer                       j;

  wire                          accept;
  wire                          new_frame_only;
  wire    [        RX_ID_W-1:0] new_rx_id;
  wire                          pick;
  wire                          dispatch;
  wire                          dispatch_normal;
  wire                          dispatch_early;
  wire                          final_pick;
  wire                          ram_free;
  wire                          final_free;
  wire                          final_take;
  wire                          cancel;
  wire                          out_early;
  wire                          fits;
  wire    [               31:0] length;
  wire                          slot_start;
  wire                          slot_early;

  // ---- Accept ----------------------------------------------------------------
  // The RAM port is shared, so commands wait while an entry is read or its data
  // is presented.
  assign s_cmd_ready = !rst && free_any_reg && !pick_valid_reg && !out_valid_reg;
  assign accept = s_cmd_valid && s_cmd_ready;
  assign new_frame_only = (s_cmd_data[`CFX_CMD_OPCODE] == `CFX_CMD_SEND_FRAME);
  assign new_rx_id = s_cmd_data[RX_ID_W+15:16];

  // ---- Exchange order ----------------------------------------------------------
  // The last command of an exchange is the tail, either a held entry or the
  // sequence context it was dispatched to, so at most one tail matches. A new
  // command waits behind it. A context that ends in this cycle is not waited
  // on. An end and a refused start can end two contexts in one cycle.
  always @(*) begin
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      context_end[i] = (s_retire_valid && (s_retire_context == i[CONTEXT_W-1:0])) ||
          (s_refuse_valid && (s_refuse_context == i[CONTEXT_W-1:0]));
      context_match[i] = context_tail_reg[i] && !context_end[i] &&
          (context_rx_id[i*RX_ID_W+:RX_ID_W] == new_rx_id) && !new_frame_only;
    end
  end

  always @(*) begin
    match_any     = 1'b0;
    match_context = 1'b0;
    match_index   = {CONTEXT_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      match[i] = valid_reg[i] && tail_reg[i] && (rx_id_reg[i] == new_rx_id) && !new_frame_only;
      if (match[i]) begin
        match_any   = 1'b1;
        match_index = i[CONTEXT_W-1:0];
      end
    end
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      if (context_match[i]) begin
        match_any     = 1'b1;
        match_context = 1'b1;
        match_index   = i[CONTEXT_W-1:0];
      end
    end
  end

  // The kind of a hand-over is settled when the entry is read. An entry
  // handed over early whose single frame would not fit the segment of its
  // exchange goes back and waits for its start.
  assign length = m_dispatch_data[`CFX_CMD_LENGTH];
  assign fits = (length[31:LEN_W] == {(32 - LEN_W) {1'b0}}) &&
      (length[LEN_W-1:0] <= {out_segment_reg, {(LEN_W - SEGMENT_W) {1'b0}}});
  // An entry whose context ahead ended after it was chosen is handed over for
  // its start instead.
  assign out_early = out_early_reg && behind_reg[out_index_reg];
  assign cancel = out_valid_reg && out_early && !fits;
  assign dispatch = m_dispatch_valid && m_dispatch_ready;
  assign dispatch_early = dispatch && out_early;
  assign dispatch_normal = dispatch && !out_early;

  // An entry that waits behind the one being dispatched now waits for its
  // context.
  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      repoint[i] = behind_reg[i] && !on_context_reg[i] &&
          (ahead_reg[i] == {{(CONTEXT_W - ENTRY_W) {1'b0}}, out_index_reg});
    end
  end

  // ---- Pick in ring order -----------------------------------------------------------
  // Row i of the age matrix holds the entries that arrived before entry i, so
  // the oldest entry that can start is the one with no such entry eligible.
  // A command behind a context of its exchange that has chosen every frame
  // and is sending can take a slot early and read its single frame ahead.
  // It keeps its entry and waits there for that context to end, so its start
  // still follows the end before it. That start needs no RAM read and has a
  // path of its own. Of the entries that either path can take now, the
  // oldest is taken, so slots still go out in ring order. The last free slot is
  // kept for such a start while a frame read ahead waits in the frame
  // builder, because the builder cannot pass that frame and every other slot
  // may be waiting on it.
  //
  // The RAM path takes one entry in three cycles and waits for the start
  // register, so an older entry that has its slot and context can be passed
  // over for a cycle or two. A parked start therefore also waits for every
  // older entry that could start now, chosen or not, to avoid starting ahead
  // of it.
  assign slot_start = hold_any ? slot_two : slot_one;
  assign slot_early = slot_two;

  always @(*) begin
    pick_found        = 1'b0;
    pick_found_index  = {ENTRY_W{1'b0}};
    pick_found_early  = 1'b0;
    final_found       = 1'b0;
    final_found_index = {ENTRY_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      start_ok[i] = !early_reg[i] && !behind_reg[i];
      early_ok[i] = !early_reg[i] && behind_reg[i] && on_context_reg[i] && !no_early_reg[i] &&
          context_early[ahead_reg[i]];
      final_ok[i] = valid_reg[i] && !dispatched_reg[i] && early_reg[i] && parked_reg[i] &&
          !behind_reg[i];
      eligible[i] = valid_reg[i] && !dispatched_reg[i] &&
          ((start_ok[i] && slot_start && context_free && start_free) ||
           (early_ok[i] && slot_early && context_free));
    end
    candidate = (ram_free ? eligible : {ENTRIES{1'b0}}) | (final_free ? final_ok : {ENTRIES{1'b0}});
    for (i = 0; i < ENTRIES; i = i + 1) begin
      start_wait[i] = valid_reg[i] && start_ok[i] && slot_start && context_free &&
          (!dispatched_reg[i] || (pick_valid_reg && (pick_index_reg == i[ENTRY_W-1:0]) &&
           !pick_early_reg) || (out_valid_reg && (out_index_reg == i[ENTRY_W-1:0]) && !out_early));
    end
    for (i = 0; i < ENTRIES; i = i + 1) begin
      oldest[i] = candidate[i] && !(|(older_reg[i*ENTRIES+:ENTRIES] & candidate));
      if (oldest[i] && eligible[i] && ram_free) begin
        pick_found       = 1'b1;
        pick_found_index = i[ENTRY_W-1:0];
        pick_found_early = early_ok[i];
      end
      if (oldest[i] && final_ok[i] && final_free &&
          !(|(older_reg[i*ENTRIES+:ENTRIES] & start_wait))) begin
        final_found       = 1'b1;
        final_found_index = i[ENTRY_W-1:0];
      end
    end
  end

  assign ram_free = !pick_valid_reg && !out_valid_reg;
  assign final_take = final_valid_reg && m_final_ready;
  assign final_free = !final_valid_reg || final_take;
  assign pick = pick_found;
  assign final_pick = final_found;

  // ---- Entry state -------------------------------------------------------------------
  always @(*) begin
    valid_next        = valid_reg;
    dispatched_next   = dispatched_reg;
    tail_next         = tail_reg;
    behind_next       = behind_reg;
    on_context_next   = on_context_reg;
    context_tail_next = context_tail_reg;
    older_next        = older_reg;
    early_next        = early_reg;
    final_valid_next  = final_pick || (final_valid_reg && !final_take);
    final_index_next  = final_pick ? final_found_index : final_index_reg;
    parked_next       = parked_reg;
    no_early_next     = no_early_reg;
    pick_valid_next   = pick;
    pick_index_next   = pick_index_reg;
    out_valid_next    = out_valid_reg;
    held_count_next   = held_count_reg;

    // contexts that end release the entries behind them
    for (i = 0; i < CONTEXTS; i = i + 1) begin
      if (context_end[i]) begin
        context_tail_next[i] = 1'b0;
      end
    end
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (behind_reg[i] && on_context_reg[i] && context_end[ahead_reg[i]]) begin
        behind_next[i] = 1'b0;
      end
    end

    // dispatch frees the entry, and its tail passes to its context
    if (dispatch_normal || dispatch_early) begin
      tail_next[out_index_reg]            = 1'b0;
      context_tail_next[dispatch_context] = tail_reg[out_index_reg];
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (repoint[i]) begin
          on_context_next[i] = 1'b1;
        end
      end
    end
    if (dispatch_normal) begin
      valid_next[out_index_reg] = 1'b0;
    end
    if (final_take) begin
      valid_next[final_index_reg]      = 1'b0;
      dispatched_next[final_index_reg] = 1'b0;
      early_next[final_index_reg]      = 1'b0;
      parked_next[final_index_reg]     = 1'b0;
    end
    if (final_pick) begin
      dispatched_next[final_found_index] = 1'b1;
    end
    if (dispatch || cancel) begin
      dispatched_next[out_index_reg] = 1'b0;
    end
    if (dispatch_early) begin
      early_next[out_index_reg] = 1'b1;
    end
    if (cancel) begin
      no_early_next[out_index_reg] = 1'b1;
    end
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (s_park_valid && early_reg[i] && (own_reg[i] == s_park_context)) begin
        parked_next[i] = 1'b1;
      end
    end

    // accept; the new entry is younger than every entry held
    if (accept) begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        for (j = 0; j < ENTRIES; j = j + 1) begin
          if (free_index_reg == j[ENTRY_W-1:0]) older_next[i*ENTRIES+j] = 1'b0;
        end
        if (free_index_reg == i[ENTRY_W-1:0]) older_next[i*ENTRIES+:ENTRIES] = valid_reg;
      end
      valid_next[free_index_reg]      = 1'b1;
      dispatched_next[free_index_reg] = 1'b0;
      early_next[free_index_reg]      = 1'b0;
      parked_next[free_index_reg]     = 1'b0;
      no_early_next[free_index_reg]   = 1'b0;
      tail_next[free_index_reg]       = !new_frame_only;
      behind_next[free_index_reg]     = match_any;
      on_context_next[free_index_reg] = match_context;
      if (match_any && !match_context) begin
        tail_next[match_index[ENTRY_W-1:0]] = 1'b0;
      end
      if (match_context) begin
        context_tail_next[match_index] = 1'b0;
      end
    end

    // pick, read, present
    if (pick) begin
      dispatched_next[pick_found_index] = 1'b1;
      pick_index_next                   = pick_found_index;
    end
    if (pick_valid_reg) begin
      out_valid_next = 1'b1;
    end else if (dispatch || cancel) begin
      out_valid_next = 1'b0;
    end

    // an entry handed over early still waits for its start
    held_count_next = held_count_reg + {{(COUNT_W - 1) {1'b0}}, accept} -
        {{(COUNT_W - 1) {1'b0}}, dispatch_normal} - {{(COUNT_W - 1) {1'b0}}, final_take};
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
      valid_reg        <= {ENTRIES{1'b0}};
      dispatched_reg   <= {ENTRIES{1'b0}};
      tail_reg         <= {ENTRIES{1'b0}};
      behind_reg       <= {ENTRIES{1'b0}};
      on_context_reg   <= {ENTRIES{1'b0}};
      context_tail_reg <= {CONTEXTS{1'b0}};
      free_index_reg   <= {ENTRY_W{1'b0}};
      free_any_reg     <= 1'b1;
      older_reg        <= {(ENTRIES * ENTRIES) {1'b0}};
      early_reg        <= {ENTRIES{1'b0}};
      parked_reg       <= {ENTRIES{1'b0}};
      no_early_reg     <= {ENTRIES{1'b0}};
      pick_valid_reg   <= 1'b0;
      out_valid_reg    <= 1'b0;
      held_count_reg   <= {COUNT_W{1'b0}};
      final_valid_reg  <= 1'b0;
    end else begin
      valid_reg        <= valid_next;
      dispatched_reg   <= dispatched_next;
      tail_reg         <= tail_next;
      behind_reg       <= behind_next;
      on_context_reg   <= on_context_next;
      context_tail_reg <= context_tail_next;
      free_index_reg   <= free_index_next;
      free_any_reg     <= free_any_next;
      older_reg        <= older_next;
      early_reg        <= early_next;
      parked_reg       <= parked_next;
      no_early_reg     <= no_early_next;
      pick_valid_reg   <= pick_valid_next;
      out_valid_reg    <= out_valid_next;
      held_count_reg   <= held_count_next;
      final_valid_reg  <= final_valid_next;
    end
  end

  always @(posedge clk) begin
    pick_index_reg  <= pick_index_next;
    final_index_reg <= final_index_next;
    if (pick) begin
      pick_early_reg <= pick_found_early;
    end
    if (pick_valid_reg) begin
      out_index_reg   <= pick_index_reg;
      out_early_reg   <= pick_early_reg;
      out_pred_reg    <= ahead_reg[pick_index_reg];
      out_segment_reg <= context_segment[ahead_reg[pick_index_reg]*SEGMENT_W+:SEGMENT_W];
    end
    if (dispatch_early) begin
      own_reg[out_index_reg] <= dispatch_context;
    end
    if (accept) begin
      rx_id_reg[free_index_reg] <= new_rx_id;
      ahead_reg[free_index_reg] <= match_index;
    end
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (dispatch && repoint[i]) begin
        ahead_reg[i] <= dispatch_context;
      end
    end
  end

  assign m_dispatch_valid = out_valid_reg && !cancel;
  assign m_dispatch_early = out_early;
  assign m_dispatch_pred  = out_pred_reg;
  assign m_final_valid    = final_valid_reg;
  assign m_final_context  = own_reg[final_index_reg];
  assign m_final_rx_id    = rx_id_reg[final_index_reg];
  assign waiting_count    = held_count_reg;
  assign busy             = (held_count_reg != {COUNT_W{1'b0}}) || out_valid_reg;

endmodule
