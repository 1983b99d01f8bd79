// ============================================================================
// cfx_tx_buffer.v : transmit payload buffer and its shared port
// ============================================================================
`include "cfx_defs.vh"
`include "cfx_tx.vh"

module cfx_tx_buffer (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     row_write,
    input  wire [2*`CFX_BEAT_W-1:0] row_data,
    input  wire                     s_read_valid,
    output wire                     s_read_ready,
    input  wire [`CFX_TX_ROW_W-1:0] s_read_row,
    output wire                     m_read_valid,
    output wire [2*`CFX_BEAT_W-1:0] m_read_data
);

  localparam ROW_W = `CFX_TX_ROW_W;

  reg  [ROW_W-1:0] write_row_reg;
  reg              read_valid_reg;

  wire             row_read;

  // ---- Shared port ----------------------------------------------------------
  // Writes win, because read data is never refused. Rows are written in
  // allocation order, so the write pointer is the address.
  assign s_read_ready = !rst && !row_write;
  assign row_read     = s_read_valid && s_read_ready;

  cfx_ram_sp #(
      .DEPTH(`CFX_TX_ROWS),
      .WIDTH(2 * `CFX_BEAT_W)
  ) ram (
      .clk  (clk),
      .en   (row_write || row_read),
      .we   (row_write),
      .addr (row_write ? write_row_reg : s_read_row),
      .wdata(row_data),
      .rdata(m_read_data)
  );

  // ---- Registers ------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      write_row_reg  <= {ROW_W{1'b0}};
      read_valid_reg <= 1'b0;
    end else begin
      if (row_write) begin
        write_row_reg <= write_row_reg + 1'b1;
      end
      read_valid_reg <= row_read;
    end
  end

  assign m_read_valid = read_valid_reg;

endmodule
