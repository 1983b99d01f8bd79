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
  localparam ENTRY_BEATS_LEN = 8'd1;
  localparam DEPTH = 4;
  localparam COUNT_W = $clog2(DEPTH) + 1;

  // ---- Ring index mask -----------------------------------------------------------
  // Sizes outside 1 to INDEX_W act as the nearest limit.
  reg     [INDEX_W-1:0] index_mask;
  integer               i;

  always @(*) begin
    for (i = 0; i < INDEX_W; i = i + 1) begin
      index_mask[i] = (i == 0) || (i < cfg_cmd_size);
    end
  end

  // ---- Read requests -------------------------------------------------------------
  // A request is made only when the entry buffer has room for every entry in
  // flight, so read data is never refused.
  reg                ar_valid_reg;
  reg                ar_valid_next;
  reg  [ ADDR_W-1:0] ar_addr_reg;
  reg  [ ADDR_W-1:0] ar_addr_next;
  reg  [INDEX_W-1:0] fetch_index_reg;
  reg  [INDEX_W-1:0] fetch_index_next;
  reg  [COUNT_W-1:0] in_flight_reg;
  reg  [COUNT_W-1:0] in_flight_next;
  reg  [INDEX_W-1:0] consumer_reg;
  reg  [INDEX_W-1:0] consumer_next;
  reg                beat_reg;
  reg                beat_next;
  reg                error_reg;
  reg                error_next;
  reg  [ BEAT_W-1:0] first_beat_reg;
  reg  [ BEAT_W-1:0] first_beat_next;
  reg                read_error_reg;

  wire [COUNT_W-1:0] buffered;
  wire               buffer_ready;
  wire               issue;
  wire               beat_taken;
  wire               beat_error;
  wire               entry_done;
  wire [ENTRY_W-1:0] entry;

  assign issue = !ar_valid_reg && init_done && cfg_cmd_enable &&
      (fetch_index_reg != (cfg_cmd_producer & index_mask)) &&
      ((in_flight_reg + buffered) < DEPTH);

  assign beat_taken = m_cr_r_valid;
  assign beat_error = m_cr_r_resp != `CFX_AXI_RESP_OKAY;
  assign entry_done = beat_taken && m_cr_r_last;
  assign entry = beat_reg ? {m_cr_r_data, first_beat_reg} : {{BEAT_W{1'b0}}, m_cr_r_data};

  always @(*) begin
    ar_valid_next    = ar_valid_reg;
    ar_addr_next     = ar_addr_reg;
    fetch_index_next = fetch_index_reg;
    in_flight_next   = in_flight_reg;
    consumer_next    = consumer_reg;
    beat_next        = beat_reg;
    error_next       = error_reg;
    first_beat_next  = first_beat_reg;

    if (ar_valid_reg && m_cr_ar_ready) begin
      ar_valid_next = 1'b0;
    end

    if (issue) begin
      ar_valid_next = 1'b1;
      ar_addr_next     = cfg_cmd_base + {{(ADDR_W - INDEX_W - ENTRY_SHIFT) {1'b0}}, fetch_index_reg,
                                         {ENTRY_SHIFT{1'b0}}};
      fetch_index_next = (fetch_index_reg + 1'b1) & index_mask;
    end

    if (beat_taken) begin
      if (!beat_reg) begin
        first_beat_next = m_cr_r_data;
      end
      beat_next  = !m_cr_r_last;
      error_next = entry_done ? 1'b0 : (error_reg || beat_error);
    end

    if (entry_done) begin
      consumer_next = (consumer_reg + 1'b1) & index_mask;
    end

    if (issue && !entry_done) begin
      in_flight_next = in_flight_reg + 1'b1;
    end else if (entry_done && !issue) begin
      in_flight_next = in_flight_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ar_valid_reg    <= 1'b0;
      fetch_index_reg <= {INDEX_W{1'b0}};
      in_flight_reg   <= {COUNT_W{1'b0}};
      consumer_reg    <= {INDEX_W{1'b0}};
      beat_reg        <= 1'b0;
      error_reg       <= 1'b0;
      read_error_reg  <= 1'b0;
    end else begin
      ar_valid_reg    <= ar_valid_next;
      fetch_index_reg <= fetch_index_next;
      in_flight_reg   <= in_flight_next;
      consumer_reg    <= consumer_next;
      beat_reg        <= beat_next;
      error_reg       <= error_next;
      read_error_reg  <= beat_taken && beat_error;
    end
  end

  always @(posedge clk) begin
    ar_addr_reg    <= ar_addr_next;
    first_beat_reg <= first_beat_next;
  end

  assign m_cr_ar_valid = ar_valid_reg;
  assign m_cr_ar_addr  = ar_addr_reg;
  assign m_cr_ar_len   = ENTRY_BEATS_LEN;
  assign m_cr_r_ready  = 1'b1;
  assign cmd_consumer  = consumer_reg;
  assign read_error    = read_error_reg;

  // ---- Entry buffer --------------------------------------------------------------
  cfx_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W + 1)
  ) entries (
      .clk    (clk),
      .rst    (rst),
      .s_valid(entry_done),
      .s_ready(buffer_ready),
      .s_data ({error_reg || beat_error, entry}),
      .m_valid(m_entry_valid),
      .m_ready(m_entry_ready),
      .m_data (m_entry_data),
      .count  (buffered)
  );

  // The buffer always has room for a completed entry, so its ready is only
  // checked by the checker.
  wire unused_fetch = &{1'b0, buffer_ready};

  assign busy = ar_valid_reg || (in_flight_reg != {COUNT_W{1'b0}}) ||
      (buffered != {COUNT_W{1'b0}}) || read_error_reg || issue;

endmodule
