// ============================================================================
// cfx_rx_ingress_checker.sv : RX ingress handshake and buffer assertions
// ============================================================================
`include "cfx_defs.vh"

module cfx_rx_ingress_checker #(
    parameter int RX_BUNDLE_W = 1
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       s_rx_valid,
    input logic                       s_rx_ready,
    input logic [    RX_BUNDLE_W-1:0] s_rx_bundle,
    input logic                       s_rx_last,
    input logic                       s_rx_crc_good,
    input logic                       cfg_rx_enable,
    input logic                       init_done,
    input logic                       m_op_valid,
    input logic                       m_op_ready,
    input logic [    `CFX_RXOP_W-1:0] m_op_data,
    input logic                       s_pbuf_rd_valid,
    input logic                       s_pbuf_rd_ready,
    input logic [`CFX_PBUF_SLOT_W-1:0] s_pbuf_rd_row,
    input logic                       m_pbuf_rd_valid,
    input logic [  `CFX_HANDLE_W-1:0] pbuf_write_row,
    input logic [  `CFX_HANDLE_W-1:0] s_pbuf_release_row,
    input logic                       m_drop_valid,
    input logic [    `CFX_DROP_W-1:0] m_drop_reason,
    input logic                       header_push,
    input logic                       end_push,
    input logic                       end_pending,
    input logic                       record_push,
    input logic                       fifo_ready,
    input logic                       bubble,
    input logic [  `CFX_HANDLE_W-1:0] alloc_row
);

  localparam int ROWS = `CFX_PBUF_SLOTS;
  localparam int READ_WAIT_LIMIT = 2;

  logic [`CFX_HANDLE_W-1:0] rows_allocated;
  logic [`CFX_HANDLE_W-1:0] rows_unwritten;
  logic [`CFX_HANDLE_W-1:0] rows_written;
  logic [`CFX_HANDLE_W-1:0] read_distance;

  assign rows_allocated = alloc_row - s_pbuf_release_row;
  assign rows_unwritten = alloc_row - pbuf_write_row;
  assign rows_written   = pbuf_write_row - s_pbuf_release_row;
  assign read_distance  = {1'b0, s_pbuf_rd_row - s_pbuf_release_row[`CFX_PBUF_SLOT_W-1:0]};

  // ---- Reset and enables ----------------------------------------------------
  a_rx_ready_idle :
  assert property (@(posedge clk) (rst || !init_done || !cfg_rx_enable) |-> !s_rx_ready);

  a_pbuf_ready_reset :
  assert property (@(posedge clk) rst |-> !s_pbuf_rd_ready);

  a_empty_after_reset :
  assert property (@(posedge clk) rst |=> !m_op_valid && !m_drop_valid && !m_pbuf_rd_valid);

  // ---- MAC stream, as the MAC must drive it ---------------------------------
  a_rx_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_rx_valid && !s_rx_ready |=> s_rx_valid && $stable(
      s_rx_bundle
  ));

  // ---- Record stream --------------------------------------------------------
  a_op_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_op_valid && !m_op_ready |=> m_op_valid && $stable(
      m_op_data
  ));

  a_push_single :
  assert property (@(posedge clk) disable iff (rst) $onehot0({header_push, end_push, end_pending}));

  a_push_room :
  assert property (@(posedge clk) disable iff (rst) record_push |-> fifo_ready);

  a_bubble :
  assert property (@(posedge clk) disable iff (rst) bubble |-> !s_rx_ready);

  // Header and end pass alternate, and frame numbers count up from zero.
  logic                           expect_end_reg;
  logic [`CFX_FRAME_NUMBER_W-1:0] expect_frame_reg;

  always @(posedge clk) begin
    if (rst) begin
      expect_end_reg   <= 1'b0;
      expect_frame_reg <= '0;
    end else if (m_op_valid && m_op_ready) begin
      a_record_order :
      assert (m_op_data[`CFX_RXOP_KIND] == expect_end_reg &&
              m_op_data[`CFX_RXOP_FRAME] == expect_frame_reg)
      else
        $error(
            "cfx_rx_ingress record kind %0d frame %0d, expected kind %0d frame %0d",
            m_op_data[`CFX_RXOP_KIND],
            m_op_data[`CFX_RXOP_FRAME],
            expect_end_reg,
            expect_frame_reg
        );
      expect_end_reg <= !m_op_data[`CFX_RXOP_KIND];
      if (m_op_data[`CFX_RXOP_KIND] == `CFX_OP_END) begin
        expect_frame_reg <= m_op_data[`CFX_RXOP_FRAME] + 1'b1;
      end else begin
        expect_frame_reg <= m_op_data[`CFX_RXOP_FRAME];
      end
    end
  end

  // ---- Drops ----------------------------------------------------------------
  a_drop_reason :
  assert property (@(posedge clk) disable iff (rst)
      m_drop_valid |-> (m_drop_reason == `CFX_DROP_D_ID || m_drop_reason == `CFX_DROP_OX_ID ||
                        m_drop_reason == `CFX_DROP_CRC));

  // A drop follows the frame's last transfer, and its CRC flag decides
  // whether the reason is CRC.
  a_drop_at_last :
  assert property (@(posedge clk) disable iff (rst) m_drop_valid |-> $past(
      s_rx_valid && s_rx_ready && s_rx_last, 2
  ));

  a_drop_crc_bad :
  assert property (@(posedge clk) disable iff (rst) m_drop_valid && !$past(
      s_rx_crc_good, 2
  ) |-> m_drop_reason == `CFX_DROP_CRC);

  a_drop_crc_good :
  assert property (@(posedge clk) disable iff (rst) m_drop_valid && $past(
      s_rx_crc_good, 2
  ) |-> m_drop_reason != `CFX_DROP_CRC);

  // ---- Payload buffer -------------------------------------------------------
  a_rows_bound :
  assert property (@(posedge clk) disable iff (rst) int'(rows_allocated) <= ROWS);

  a_rows_written :
  assert property (@(posedge clk) disable iff (rst) int'(rows_unwritten) <= 1);

  // The placement engine releases only written rows and reads only rows it
  // holds.
  a_release_bound :
  assert property (@(posedge clk) disable iff (rst) int'(rows_written) <= ROWS);

  a_read_held_row :
  assert property (@(posedge clk) disable iff (rst)
      s_pbuf_rd_valid |-> read_distance < rows_written);

  a_read_data :
  assert property (@(posedge clk) disable iff (rst) m_pbuf_rd_valid == $past(
      s_pbuf_rd_valid && s_pbuf_rd_ready
  ));

  a_read_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_pbuf_rd_valid && !s_pbuf_rd_ready |=> s_pbuf_rd_valid && $stable(
      s_pbuf_rd_row
  ));

  int read_wait;

  always @(posedge clk) begin
    if (rst || !s_pbuf_rd_valid || s_pbuf_rd_ready) begin
      read_wait <= 0;
    end else begin
      read_wait <= read_wait + 1;
    end
  end

  a_read_wait :
  assert property (@(posedge clk) disable iff (rst) read_wait <= READ_WAIT_LIMIT);

endmodule
