// ============================================================================
// cfx_tx_fetch.v : payload row reservation and AXI read bursts
// ============================================================================
`include "cfx_defs.vh"
`include "cfx_tx.vh"

module cfx_tx_fetch #(
    parameter FRAME_DEPTH = 32
) (
    input wire clk,
    input wire rst,

    // ---- Frames from the scheduler ------------------------------------------------
    input  wire                  s_frame_valid,
    output wire                  s_frame_ready,
    input  wire [`CFX_TXD_W-1:0] s_frame_data,

    // ---- Transmit read requester ----------------------------------------------------
    output wire                       m_tr_ar_valid,
    input  wire                       m_tr_ar_ready,
    output wire [`CFX_AXI_ADDR_W-1:0] m_tr_ar_addr,
    output wire [                7:0] m_tr_ar_len,

    // ---- Realignment jobs and frame records -------------------------------------------
    output wire                  m_job_valid,
    input  wire                  m_job_ready,
    output wire [`CFX_TXJ_W-1:0] m_job_data,
    output wire                  m_record_valid,
    input  wire                  m_record_ready,
    output wire [`CFX_TXF_W-1:0] m_record_data,

    // ---- Buffer rows ------------------------------------------------------------------
    input wire [`CFX_TX_FRAME_ROWS_W-1:0] rows_released,

    output wire busy
);

  localparam ADDR_W = `CFX_AXI_ADDR_W;
  localparam BEAT_ADDR_W = ADDR_W - 5;
  localparam LEN_W = `CFX_LEN_W;
  localparam RAW_W = `CFX_TX_RAW_BEATS_W;
  localparam ROWS_W = `CFX_TX_FRAME_ROWS_W;
  localparam ROW_COUNT_W = `CFX_TX_ROW_COUNT_W;
  localparam [ROW_COUNT_W-1:0] ROWS = `CFX_TX_ROWS;
  localparam COUNT_W = $clog2(FRAME_DEPTH) + 1;
  localparam [7:0] BURST_MAX = `CFX_AXI_MAX_BEATS;
  localparam [7:0] PAGE_BEATS = 8'd128;

  reg  [BEAT_ADDR_W-1:0] burst_addr_reg;
  reg  [BEAT_ADDR_W-1:0] burst_addr_next;
  reg  [      RAW_W-1:0] burst_left_reg;
  reg  [      RAW_W-1:0] burst_left_next;
  reg                    ar_valid_reg;
  reg                    ar_valid_next;
  reg  [BEAT_ADDR_W-1:0] ar_addr_reg;
  reg  [BEAT_ADDR_W-1:0] ar_addr_next;
  reg  [            7:0] ar_len_reg;
  reg  [            7:0] ar_len_next;
  reg  [ROW_COUNT_W-1:0] free_rows_reg;
  reg  [ROW_COUNT_W-1:0] free_rows_next;
  reg                    flush_last_reg;
  reg  [            7:0] burst_count;
  reg  [            7:0] page_left;

  wire [      LEN_W-1:0] length;
  wire [     ADDR_W-1:0] addr;
  wire [      LEN_W-1:0] last_byte;
  wire [      RAW_W-1:0] raw_beats;
  wire [      RAW_W-1:0] beats;
  wire [     ROWS_W-1:0] rows_needed;
  wire                   empty;
  wire                   shared;
  wire [      RAW_W-1:0] read_beats;
  wire                   record_ready;
  wire                   job_ready;
  wire                   accept;
  wire                   issue;
  wire [ `CFX_TXJ_W-1:0] job;
  wire [    COUNT_W-1:0] record_count;
  wire [    COUNT_W-1:0] job_count;

  // ---- Frame sizes ---------------------------------------------------------------
  // Reads cover the 32-byte beats from the first payload byte to the last.
  assign length = s_frame_data[`CFX_TXD_LENGTH];
  assign addr = s_frame_data[`CFX_TXD_ADDR];
  assign empty = (length == {LEN_W{1'b0}});
  assign last_byte = {{(LEN_W - 5) {1'b0}}, addr[4:0]} + length - 1'b1;
  assign raw_beats = empty ? {RAW_W{1'b0}} : last_byte[LEN_W-1:5] + 1'b1;
  assign beats = length[LEN_W-1:5] + {{(RAW_W - 1) {1'b0}}, (length[4:0] != 5'd0)};
  assign rows_needed = length[LEN_W-1:6] + {{(ROWS_W - 1) {1'b0}}, (length[5:0] != 6'd0)};

  // ---- Shared first beat ---------------------------------------------------------
  // A later frame of a sequence that starts within a beat begins in the last
  // beat read for the frame before it, which the realigner keeps per slot, so
  // that beat is not read again. The realigner takes its first beat from the
  // slot's copy as the first read beat arrives, so the frame must not follow
  // a job whose last aligned beat is written in the cycle after its last read
  // beat.
  assign shared = !s_frame_data[`CFX_TXD_FIRST] && (addr[4:0] != 5'd0) &&
      (raw_beats > {{(RAW_W - 1) {1'b0}}, 1'b1}) && !flush_last_reg;
  assign read_beats = raw_beats - {{(RAW_W - 1) {1'b0}}, shared};

  assign job[`CFX_TXJ_SLOT] = s_frame_data[`CFX_TXD_SLOT];
  assign job[`CFX_TXJ_SHARED] = shared;
  assign job[`CFX_TXJ_TAIL] = length[4:0];
  assign job[`CFX_TXJ_SHIFT] = addr[4:0];
  assign job[`CFX_TXJ_RAW_BEATS] = raw_beats;
  assign job[`CFX_TXJ_BEATS] = beats;

  // ---- Accept --------------------------------------------------------------------
  // A frame is taken only with its rows free, so read data is never refused.
  assign s_frame_ready = !rst && (burst_left_reg == {RAW_W{1'b0}}) && record_ready && job_ready &&
      ({{(ROW_COUNT_W - ROWS_W) {1'b0}}, rows_needed} <= free_rows_reg);
  assign accept = s_frame_valid && s_frame_ready;

  cfx_fifo #(
      .DEPTH(FRAME_DEPTH),
      .WIDTH(`CFX_TXF_W)
  ) record_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(accept),
      .s_ready(record_ready),
      .s_data (s_frame_data[`CFX_TXD_FRAME]),
      .m_valid(m_record_valid),
      .m_ready(m_record_ready),
      .m_data (m_record_data),
      .count  (record_count)
  );

  cfx_fifo #(
      .DEPTH(FRAME_DEPTH),
      .WIDTH(`CFX_TXJ_W)
  ) job_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(accept && !empty),
      .s_ready(job_ready),
      .s_data (job),
      .m_valid(m_job_valid),
      .m_ready(m_job_ready),
      .m_data (m_job_data),
      .count  (job_count)
  );

  // ---- Bursts ------------------------------------------------------------------------
  // At most 16 beats, and never across a 4 KB page.
  always @(*) begin
    page_left   = PAGE_BEATS - {1'b0, burst_addr_reg[6:0]};
    burst_count = {1'b0, burst_left_reg};
    if (burst_count > BURST_MAX) begin
      burst_count = BURST_MAX;
    end
    if (page_left < burst_count) begin
      burst_count = page_left;
    end
  end

  assign issue = (burst_left_reg != {RAW_W{1'b0}}) && (!ar_valid_reg || m_tr_ar_ready);

  always @(*) begin
    burst_addr_next = burst_addr_reg;
    burst_left_next = burst_left_reg;
    ar_valid_next   = ar_valid_reg && !m_tr_ar_ready;
    ar_addr_next    = ar_addr_reg;
    ar_len_next     = ar_len_reg;
    free_rows_next  = free_rows_reg + {{(ROW_COUNT_W - ROWS_W) {1'b0}}, rows_released};

    if (accept) begin
      burst_addr_next = addr[ADDR_W-1:5] + {{(BEAT_ADDR_W - 1) {1'b0}}, shared};
      burst_left_next = read_beats;
      free_rows_next  = free_rows_next - {{(ROW_COUNT_W - ROWS_W) {1'b0}}, rows_needed};
    end

    if (issue) begin
      ar_valid_next   = 1'b1;
      ar_addr_next    = burst_addr_reg;
      ar_len_next     = burst_count - 1'b1;
      burst_addr_next = burst_addr_reg + {{(BEAT_ADDR_W - 8) {1'b0}}, burst_count};
      burst_left_next = burst_left_reg - burst_count[RAW_W-1:0];
    end
  end

  // ---- Registers ---------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      burst_left_reg <= {RAW_W{1'b0}};
      ar_valid_reg   <= 1'b0;
      free_rows_reg  <= ROWS;
      flush_last_reg <= 1'b0;
    end else begin
      burst_left_reg <= burst_left_next;
      ar_valid_reg   <= ar_valid_next;
      free_rows_reg  <= free_rows_next;
      if (accept && !empty) begin
        flush_last_reg <= (beats == raw_beats);
      end
    end
  end

  always @(posedge clk) begin
    burst_addr_reg <= burst_addr_next;
    ar_addr_reg    <= ar_addr_next;
    ar_len_reg     <= ar_len_next;
  end

  assign m_tr_ar_valid = ar_valid_reg;
  assign m_tr_ar_addr = {ar_addr_reg, 5'd0};
  assign m_tr_ar_len = ar_len_reg;
  assign busy = ar_valid_reg || (burst_left_reg != {RAW_W{1'b0}}) ||
      (record_count != {COUNT_W{1'b0}}) || (job_count != {COUNT_W{1'b0}});

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = &{1'b0, last_byte[4:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
