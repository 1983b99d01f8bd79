// ============================================================================
// cfx_rx_pbuf.v : receive payload buffer and its shared port
// ============================================================================
`include "cfx_defs.vh"

module cfx_rx_pbuf (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       s_beat_valid,
    input  wire                       s_beat_odd,
    input  wire                       s_beat_row_end,
    input  wire [`CFX_PBUF_ROW_W-1:0] s_beat_row,
    input  wire [    `CFX_BEAT_W-1:0] s_beat_data,
    input  wire                       s_pbuf_rd_valid,
    output wire                       s_pbuf_rd_ready,
    input  wire [`CFX_PBUF_ROW_W-1:0] s_pbuf_rd_row,
    output wire                       m_pbuf_rd_valid,
    output wire [  2*`CFX_BEAT_W-1:0] m_pbuf_rd_data,
    output wire [  `CFX_HANDLE_W-1:0] pbuf_write_row,
    output wire                       busy
);

  localparam ROW_W = 2 * `CFX_BEAT_W;

  reg  [  `CFX_BEAT_W-1:0] low_half_reg;
  reg  [`CFX_HANDLE_W-1:0] written_row_reg;
  reg  [`CFX_HANDLE_W-1:0] written_row_next;
  reg                      read_valid_reg;

  wire                     row_write;
  wire                     row_read;
  wire [        ROW_W-1:0] row_data;

  // ---- Row assembly ---------------------------------------------------------
  // Each row is written at the row taken from the free list for its slot, and
  // the written count moves in slot order. A row that ends on an even beat is
  // written with a zero upper half.
  assign row_write = s_beat_valid && s_beat_row_end;
  assign row_data  = s_beat_odd ? {s_beat_data, low_half_reg} : {{`CFX_BEAT_W{1'b0}}, s_beat_data};

  always @(posedge clk) begin
    if (s_beat_valid && !s_beat_row_end) begin
      low_half_reg <= s_beat_data;
    end
  end

  always @(*) begin
    written_row_next = written_row_reg;
    if (row_write) begin
      written_row_next = written_row_reg + 1'b1;
    end
  end

  // ---- Shared port ----------------------------------------------------------
  // Writes win. A row write follows at most one other row write, so a read
  // waits at most two cycles.
  assign s_pbuf_rd_ready = !rst && !row_write;
  assign row_read        = s_pbuf_rd_valid && s_pbuf_rd_ready;

  cfx_ram_sp #(
      .DEPTH(`CFX_PBUF_ROWS),
      .WIDTH(ROW_W)
  ) ram (
      .clk  (clk),
      .en   (row_write || row_read),
      .we   (row_write),
      .addr (row_write ? s_beat_row : s_pbuf_rd_row),
      .wdata(row_data),
      .rdata(m_pbuf_rd_data)
  );

  // ---- Registers ------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      written_row_reg <= {`CFX_HANDLE_W{1'b0}};
      read_valid_reg  <= 1'b0;
    end else begin
      written_row_reg <= written_row_next;
      read_valid_reg  <= row_read;
    end
  end

  assign m_pbuf_rd_valid = read_valid_reg;
  assign pbuf_write_row  = written_row_reg;
  assign busy            = read_valid_reg;

endmodule
