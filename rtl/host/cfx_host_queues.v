// ============================================================================
// cfx_host_queues.v : command, completion and unsolicited rings
// ============================================================================
`include "cfx_defs.vh"

module cfx_host_queues #(
    parameter EXCH_LOG2   = 12,
    parameter MAX_PAYLOAD = 2112
) (
    input wire clk,
    input wire rst,
    input wire init_done,

    // ---- Configuration and ring indices ------------------------------------
    input  wire                       cfg_cmd_enable,
    input  wire [`CFX_AXI_ADDR_W-1:0] cfg_cmd_base,
    input  wire [                3:0] cfg_cmd_size,
    input  wire [               11:0] cfg_cmd_producer,
    input  wire [`CFX_AXI_ADDR_W-1:0] cfg_cpl_base,
    input  wire [                3:0] cfg_cpl_size,
    input  wire [               14:0] cfg_cpl_consumer,
    input  wire [                3:0] cfg_uns_size,
    input  wire [               11:0] cfg_uns_consumer,
    output wire [               11:0] cmd_consumer,
    output wire [               14:0] cpl_producer,
    output wire [               11:0] uns_producer,
    input  wire [                6:0] tx_held_count,

    // ---- Interrupt events ----------------------------------------------------
    output wire event_completion,
    output wire event_unsolicited,
    output wire event_axi_error,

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

    // ---- Completion write requester ----------------------------------------
    output wire                       m_cw_aw_valid,
    input  wire                       m_cw_aw_ready,
    output wire [`CFX_AXI_ADDR_W-1:0] m_cw_aw_addr,
    output wire [                7:0] m_cw_aw_len,
    output wire                       m_cw_w_valid,
    input  wire                       m_cw_w_ready,
    output wire [`CFX_AXI_DATA_W-1:0] m_cw_w_data,
    output wire [`CFX_AXI_STRB_W-1:0] m_cw_w_strb,
    output wire                       m_cw_w_last,
    input  wire                       m_cw_b_valid,
    output wire                       m_cw_b_ready,
    input  wire [                1:0] m_cw_b_resp,

    // ---- Scatter load to the placement engine ------------------------------
    output wire                       m_load_valid,
    input  wire                       m_load_ready,
    output wire [`CFX_AXI_ADDR_W-1:0] m_load_list_addr,
    output wire [               15:0] m_load_count,
    output wire [ `CFX_SCATTER_W-1:0] m_load_base,
    input  wire                       s_load_done,
    input  wire                       s_load_error,

    // ---- Host commands to the sequence tracker -----------------------------
    output wire                         m_host_valid,
    input  wire                         m_host_ready,
    output wire [`CFX_CMD_OPCODE_W-1:0] m_host_opcode,
    output wire [       `CFX_ESB_W-1:0] m_host_rx_id,
    output wire [                 31:0] m_host_tag,
    output wire [      `CFX_BUFD_W-1:0] m_host_bufd,

    // ---- Transmit commands to the transmit sequencer -----------------------
    output wire                  m_send_valid,
    input  wire                  m_send_ready,
    output wire [`CFX_CMD_W-1:0] m_send_data,

    // ---- Completion entries from the placement engine ----------------------
    input  wire                  s_event_valid,
    output wire                  s_event_ready,
    input  wire [`CFX_CPL_W-1:0] s_event_data,

    // ---- Unsolicited ring ----------------------------------------------------
    input  wire                       s_uns_reserve_valid,
    output wire                       s_uns_reserve_ready,
    output wire [`CFX_UNS_SLOT_W-1:0] s_uns_reserve_slot,
    input  wire                       s_uns_filled_valid,
    input  wire                       s_uns_filled_error,

    output wire busy
);

  localparam CMD_INDEX_W = 12;
  localparam CPL_INDEX_W = 15;
  localparam UNS_INDEX_W = 12;
  localparam ENTRY_W = `CFX_CMD_W;

  wire                  entry_valid;
  wire                  entry_ready;
  wire [     ENTRY_W:0] entry_data;
  wire                  error_valid;
  wire                  error_ready;
  wire [`CFX_CPL_W-1:0] error_data;
  wire                  command_done;
  wire                  read_error;
  wire                  load_error;
  wire                  write_error;
  wire                  fill_error;
  wire                  fetch_busy;
  wire                  exec_busy;
  wire                  writer_busy;
  wire                  alloc_busy;
  reg                   axi_error_reg;

  // ---- Command fetch -------------------------------------------------------------
  cfx_cmd_fetch #(
      .INDEX_W(CMD_INDEX_W)
  ) fetch (
      .clk             (clk),
      .rst             (rst),
      .init_done       (init_done),
      .cfg_cmd_enable  (cfg_cmd_enable),
      .cfg_cmd_base    (cfg_cmd_base),
      .cfg_cmd_size    (cfg_cmd_size),
      .cfg_cmd_producer(cfg_cmd_producer),
      .cmd_consumer    (cmd_consumer),
      .tx_held_count   (tx_held_count),
      .m_cr_ar_valid   (m_cr_ar_valid),
      .m_cr_ar_ready   (m_cr_ar_ready),
      .m_cr_ar_addr    (m_cr_ar_addr),
      .m_cr_ar_len     (m_cr_ar_len),
      .m_cr_r_valid    (m_cr_r_valid),
      .m_cr_r_ready    (m_cr_r_ready),
      .m_cr_r_data     (m_cr_r_data),
      .m_cr_r_resp     (m_cr_r_resp),
      .m_cr_r_last     (m_cr_r_last),
      .m_entry_valid   (entry_valid),
      .m_entry_ready   (entry_ready),
      .m_entry_data    (entry_data),
      .read_error      (read_error),
      .busy            (fetch_busy)
  );

  // ---- Command execution ---------------------------------------------------------
  cfx_cmd_exec #(
      .EXCH_LOG2  (EXCH_LOG2),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) exec (
      .clk             (clk),
      .rst             (rst),
      .s_entry_valid   (entry_valid),
      .s_entry_ready   (entry_ready),
      .s_entry_data    (entry_data),
      .m_load_valid    (m_load_valid),
      .m_load_ready    (m_load_ready),
      .m_load_list_addr(m_load_list_addr),
      .m_load_count    (m_load_count),
      .m_load_base     (m_load_base),
      .s_load_done     (s_load_done),
      .s_load_error    (s_load_error),
      .m_host_valid    (m_host_valid),
      .m_host_ready    (m_host_ready),
      .m_host_opcode   (m_host_opcode),
      .m_host_rx_id    (m_host_rx_id),
      .m_host_tag      (m_host_tag),
      .m_host_bufd     (m_host_bufd),
      .m_send_valid    (m_send_valid),
      .m_send_ready    (m_send_ready),
      .m_send_data     (m_send_data),
      .m_error_valid   (error_valid),
      .m_error_ready   (error_ready),
      .m_error_data    (error_data),
      .command_done    (command_done),
      .load_error      (load_error),
      .busy            (exec_busy)
  );

  // ---- Completion writer ---------------------------------------------------------
  cfx_cpl_writer #(
      .INDEX_W(CPL_INDEX_W)
  ) writer (
      .clk             (clk),
      .rst             (rst),
      .cfg_cpl_base    (cfg_cpl_base),
      .cfg_cpl_size    (cfg_cpl_size),
      .cfg_cpl_consumer(cfg_cpl_consumer),
      .cpl_producer    (cpl_producer),
      .s_event_valid   (s_event_valid),
      .s_event_ready   (s_event_ready),
      .s_event_data    (s_event_data),
      .s_error_valid   (error_valid),
      .s_error_ready   (error_ready),
      .s_error_data    (error_data),
      .m_cw_aw_valid   (m_cw_aw_valid),
      .m_cw_aw_ready   (m_cw_aw_ready),
      .m_cw_aw_addr    (m_cw_aw_addr),
      .m_cw_aw_len     (m_cw_aw_len),
      .m_cw_w_valid    (m_cw_w_valid),
      .m_cw_w_ready    (m_cw_w_ready),
      .m_cw_w_data     (m_cw_w_data),
      .m_cw_w_strb     (m_cw_w_strb),
      .m_cw_w_last     (m_cw_w_last),
      .m_cw_b_valid    (m_cw_b_valid),
      .m_cw_b_ready    (m_cw_b_ready),
      .m_cw_b_resp     (m_cw_b_resp),
      .command_done    (command_done),
      .written         (event_completion),
      .write_error     (write_error),
      .busy            (writer_busy)
  );

  // ---- Unsolicited slots ---------------------------------------------------------
  cfx_uns_alloc #(
      .INDEX_W(UNS_INDEX_W)
  ) alloc (
      .clk                (clk),
      .rst                (rst),
      .cfg_uns_size       (cfg_uns_size),
      .cfg_uns_consumer   (cfg_uns_consumer),
      .uns_producer       (uns_producer),
      .s_uns_reserve_valid(s_uns_reserve_valid),
      .s_uns_reserve_ready(s_uns_reserve_ready),
      .s_uns_reserve_slot (s_uns_reserve_slot),
      .s_uns_filled_valid (s_uns_filled_valid),
      .s_uns_filled_error (s_uns_filled_error),
      .filled             (event_unsolicited),
      .fill_error         (fill_error),
      .busy               (alloc_busy)
  );

  // ---- AXI error event -----------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      axi_error_reg <= 1'b0;
    end else begin
      axi_error_reg <= read_error || load_error || write_error || fill_error;
    end
  end

  assign event_axi_error = axi_error_reg;
  assign busy = fetch_busy || exec_busy || writer_busy || alloc_busy || axi_error_reg;

endmodule
