// ============================================================================
// cfx_cmd_fetch.v : command ring reads and entry buffer
// ============================================================================
`include "cfx_defs.vh"

module cfx_cmd_fetch #(
    parameter INDEX_W = 12
) (
    input wire clk,
    input wire rst,

    input  wire                       init_done,
    input  wire                       cfg_cmd_enable,
    input  wire [`CFX_AXI_ADDR_W-1:0] cfg_cmd_base,
    input  wire [                3:0] cfg_cmd_size,
    input  wire [        INDEX_W-1:0] cfg_cmd_producer,
    output wire [        INDEX_W-1:0] cmd_consumer,
    input  wire [                6:0] tx_held_count,

    // ---- Command read requester --------------------------------------------
    output wire                       m_cr_ar_valid,
    input  wire                       m_cr_ar_ready,
    output wire [`CFX_AXI_ADDR_W-1:0] m_cr_ar_addr,
    output wire [                7:0] m_cr_ar_len,
    input  wire                       m_cr_r_valid,
    output wire                       m_cr_r_ready,
    input  wire [`CFX_AXI_DATA_W-1:0] m_cr_r_data,
    input  wire [                1:0] m_cr_r_resp,
    input  wire                       m_cr_r_last,

    // ---- Entries, read error in the top bit ----------------------------------
    output wire                m_entry_valid,
    input  wire                m_entry_ready,
    output wire [`CFX_CMD_W:0] m_entry_data,

    output wire read_error,
    output wire busy
);

  localparam ADDR_W = `CFX_AXI_ADDR_W;
  localparam ENTRY_W = `CFX_CMD_W;
  localparam BEAT_W = `CFX_AXI_DATA_W;
  localparam ENTRY_SHIFT = 6;
  localparam DEPTH = 64;
  localparam POINTER_W = $clog2(DEPTH);
  localparam CREDIT_W = POINTER_W + 1;
  localparam BURST_W = 4;
  localparam [BURST_W-1:0] BURST_MAX = 4'd8;
  localparam [CREDIT_W-1:0] CREDIT_LIMIT = DEPTH;
  localparam [CREDIT_W-1:0] CREDIT_FLOOR = 7'd16;

  // ---- Ring index mask -----------------------------------------------------------
  // Sizes outside 1 to INDEX_W act as the nearest limit.
  reg     [INDEX_W-1:0] index_mask;
  integer               i;

  always @(*) begin
    for (i = 0; i < INDEX_W; i = i + 1) begin
      index_mask[i] = (i == 0) || (i < cfg_cmd_size);
    end
  end

  // ---- Entries posted ahead of the fetch index -----------------------------------
  // The count is registered and saturates at one burst. It is used only when
  // it was taken from the current fetch index with fetching enabled, so a
  // burst never reads past the producer, which only moves forward.
  reg  [INDEX_W-1:0] fetch_index_reg;
  reg  [INDEX_W-1:0] fetch_index_next;
  reg  [BURST_W-1:0] posted_reg;
  reg                posted_fresh_reg;

  wire               fetch_enabled;
  wire [INDEX_W-1:0] producer_index;
  wire [INDEX_W-1:0] posted;
  wire [BURST_W-1:0] posted_capped;
  wire               work;

  assign fetch_enabled = init_done && cfg_cmd_enable;
  assign producer_index = cfg_cmd_producer & index_mask;
  assign posted = (producer_index - fetch_index_reg) & index_mask;
  assign posted_capped = (|posted[INDEX_W-1:3]) ? BURST_MAX : {1'b0, posted[2:0]};
  assign work = fetch_enabled && (producer_index != fetch_index_reg);

  // ---- Read-ahead limit ----------------------------------------------------------
  // Commands held by the transmit sequencer count against the 64 entries read
  // ahead, down to a floor of 16. All the entries read during a transmit
  // start-up would otherwise come back between the first payload beats, which
  // fill the read channel.
  reg  [CREDIT_W-1:0] limit_reg;
  wire [CREDIT_W-1:0] limit_next;

  assign limit_next = (tx_held_count >= CREDIT_LIMIT - CREDIT_FLOOR) ? CREDIT_FLOOR :
      CREDIT_LIMIT - tx_held_count;

  // ---- Burst size ----------------------------------------------------------------
  // A burst is the smallest of the posted entries, the free buffer entries, the
  // entries to the ring end and the entries to the next 512-byte boundary. The
  // last keeps it within 16 beats and one 4 KB page.
  reg  [CREDIT_W-1:0] credits_reg;
  reg  [CREDIT_W-1:0] credits_next;
  reg                 ar_valid_reg;
  reg                 ar_valid_next;

  wire [ INDEX_W-1:0] to_end;
  wire [ BURST_W-1:0] end_capped;
  wire [         2:0] group_offset;
  wire [ BURST_W-1:0] group_room;
  wire [CREDIT_W-1:0] free_credits;
  wire [ BURST_W-1:0] room_capped;
  wire [ BURST_W-1:0] first_min;
  wire [ BURST_W-1:0] second_min;
  wire [ BURST_W-1:0] burst;
  wire                plan;

  assign to_end = ~fetch_index_reg & index_mask;
  assign end_capped = ((|to_end[INDEX_W-1:3]) || (&to_end[2:0])) ? BURST_MAX :
      {1'b0, to_end[2:0] + 3'd1};
  assign group_offset = cfg_cmd_base[ENTRY_SHIFT+2:ENTRY_SHIFT] + fetch_index_reg[2:0];
  assign group_room = BURST_MAX - {1'b0, group_offset};
  assign free_credits = (credits_reg < limit_reg) ? limit_reg - credits_reg : {CREDIT_W{1'b0}};
  assign room_capped = (free_credits >= {{(CREDIT_W - BURST_W) {1'b0}}, BURST_MAX}) ? BURST_MAX :
      free_credits[BURST_W-1:0];
  assign first_min = (posted_reg < room_capped) ? posted_reg : room_capped;
  assign second_min = (end_capped < group_room) ? end_capped : group_room;
  assign burst = (first_min < second_min) ? first_min : second_min;

  assign plan = posted_fresh_reg && fetch_enabled && !ar_valid_reg &&
      (posted_reg != {BURST_W{1'b0}}) && (room_capped != {BURST_W{1'b0}});

  // ---- Read requests -------------------------------------------------------------
  // Buffer entries are reserved when a burst is planned, so read data is never
  // refused, and several bursts can be in flight.
  reg [ADDR_W-1:0] ar_addr_reg;
  reg [ADDR_W-1:0] ar_addr_next;
  reg [       7:0] ar_len_reg;
  reg [       7:0] ar_len_next;

  always @(*) begin
    ar_valid_next    = ar_valid_reg;
    ar_addr_next     = ar_addr_reg;
    ar_len_next      = ar_len_reg;
    fetch_index_next = fetch_index_reg;

    if (ar_valid_reg && m_cr_ar_ready) begin
      ar_valid_next = 1'b0;
    end

    if (plan) begin
      ar_valid_next = 1'b1;
      ar_addr_next = cfg_cmd_base + {{(ADDR_W - INDEX_W - ENTRY_SHIFT) {1'b0}}, fetch_index_reg,
                                     {ENTRY_SHIFT{1'b0}}};
      ar_len_next = {3'd0, burst - 4'd1, 1'b1};
      fetch_index_next = (fetch_index_reg + {{(INDEX_W - BURST_W) {1'b0}}, burst}) & index_mask;
    end
  end

  // ---- Read data -----------------------------------------------------------------
  // Every entry is two beats, and a burst holds whole entries.
  reg  [INDEX_W-1:0] consumer_reg;
  reg  [INDEX_W-1:0] consumer_next;
  reg                beat_reg;
  reg                error_reg;
  reg  [ BEAT_W-1:0] first_beat_reg;
  reg                read_error_reg;

  wire               beat_error;
  wire               entry_done;
  wire [  ENTRY_W:0] entry_word;

  assign beat_error = m_cr_r_resp != `CFX_AXI_RESP_OKAY;
  assign entry_done = m_cr_r_valid && beat_reg;
  assign entry_word = {error_reg || beat_error, m_cr_r_data, first_beat_reg};

  always @(*) begin
    consumer_next = consumer_reg;
    if (entry_done) begin
      consumer_next = (consumer_reg + 1'b1) & index_mask;
    end
  end

  // ---- Entry buffer --------------------------------------------------------------
  // The buffer RAM has one port. A completed entry is written at once, and
  // the next entry is read in a cycle without a write, which leaves at least
  // every other cycle for reads. The RAM output holds the entry offered.
  reg  [POINTER_W-1:0] write_pointer_reg;
  reg  [POINTER_W-1:0] read_pointer_reg;
  reg  [ CREDIT_W-1:0] stored_reg;
  reg  [ CREDIT_W-1:0] stored_next;
  reg                  out_valid_reg;

  wire                 read_entry;

  assign read_entry = (stored_reg != {CREDIT_W{1'b0}}) && !entry_done &&
      (!out_valid_reg || m_entry_ready);

  always @(*) begin
    stored_next  = stored_reg;
    credits_next = credits_reg;

    if (entry_done && !read_entry) begin
      stored_next = stored_reg + 1'b1;
    end else if (read_entry && !entry_done) begin
      stored_next = stored_reg - 1'b1;
    end

    if (plan) begin
      credits_next = credits_reg + {{(CREDIT_W - BURST_W) {1'b0}}, burst} -
          {{(CREDIT_W - 1) {1'b0}}, read_entry};
    end else if (read_entry) begin
      credits_next = credits_reg - 1'b1;
    end
  end

  cfx_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W + 1)
  ) entries (
      .clk  (clk),
      .en   (entry_done || read_entry),
      .we   (entry_done),
      .addr (entry_done ? write_pointer_reg : read_pointer_reg),
      .wdata(entry_word),
      .rdata(m_entry_data)
  );

  // ---- Registers -----------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      ar_valid_reg      <= 1'b0;
      fetch_index_reg   <= {INDEX_W{1'b0}};
      posted_reg        <= {BURST_W{1'b0}};
      posted_fresh_reg  <= 1'b0;
      credits_reg       <= {CREDIT_W{1'b0}};
      limit_reg         <= CREDIT_LIMIT;
      consumer_reg      <= {INDEX_W{1'b0}};
      beat_reg          <= 1'b0;
      error_reg         <= 1'b0;
      read_error_reg    <= 1'b0;
      write_pointer_reg <= {POINTER_W{1'b0}};
      read_pointer_reg  <= {POINTER_W{1'b0}};
      stored_reg        <= {CREDIT_W{1'b0}};
      out_valid_reg     <= 1'b0;
    end else begin
      ar_valid_reg      <= ar_valid_next;
      fetch_index_reg   <= fetch_index_next;
      posted_reg        <= posted_capped;
      posted_fresh_reg  <= fetch_enabled && !plan;
      credits_reg       <= credits_next;
      limit_reg         <= limit_next;
      consumer_reg      <= consumer_next;
      beat_reg          <= beat_reg ^ m_cr_r_valid;
      error_reg         <= m_cr_r_valid ? (!beat_reg && beat_error) : error_reg;
      read_error_reg    <= m_cr_r_valid && beat_error;
      write_pointer_reg <= write_pointer_reg + {{(POINTER_W - 1) {1'b0}}, entry_done};
      read_pointer_reg  <= read_pointer_reg + {{(POINTER_W - 1) {1'b0}}, read_entry};
      stored_reg        <= stored_next;
      out_valid_reg     <= read_entry || (out_valid_reg && !m_entry_ready);
    end
  end

  always @(posedge clk) begin
    ar_addr_reg <= ar_addr_next;
    ar_len_reg  <= ar_len_next;
    if (m_cr_r_valid && !beat_reg) begin
      first_beat_reg <= m_cr_r_data;
    end
  end

  // ---- Outputs -------------------------------------------------------------------
  assign m_cr_ar_valid = ar_valid_reg;
  assign m_cr_ar_addr  = ar_addr_reg;
  assign m_cr_ar_len   = ar_len_reg;
  assign m_cr_r_ready  = 1'b1;
  assign m_entry_valid = out_valid_reg;
  assign cmd_consumer  = consumer_reg;
  assign read_error    = read_error_reg;

  // Bursts hold whole entries, so the beat count alone marks each entry end.
  wire unused_fetch = &{1'b0, m_cr_r_last};

  assign busy = ar_valid_reg || (credits_reg != {CREDIT_W{1'b0}}) || out_valid_reg ||
      read_error_reg || work;

endmodule
