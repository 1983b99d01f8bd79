// ============================================================================
// cfx_top.v : Coalinga-FC2 exchange and sequence engine
// ============================================================================
`include "cfx_defs.vh"

module cfx_top #(
    parameter EXCH_LOG2   = 12,
    parameter LOGIN_LOG2  = 9,
    parameter MAX_PAYLOAD = 2112
) (
    input wire clk,
    input wire rst,

    // ---- MAC receive -------------------------------------------------------
    input  wire         s_rx_valid,
    output wire         s_rx_ready,
    input  wire         s_rx_header,
    input  wire [  7:0] s_rx_r_ctl,
    input  wire [ 23:0] s_rx_d_id,
    input  wire [  7:0] s_rx_cs_ctl,
    input  wire [ 23:0] s_rx_s_id,
    input  wire [  7:0] s_rx_type,
    input  wire [ 23:0] s_rx_f_ctl,
    input  wire [  7:0] s_rx_seq_id,
    input  wire [  7:0] s_rx_df_ctl,
    input  wire [ 15:0] s_rx_seq_cnt,
    input  wire [ 15:0] s_rx_ox_id,
    input  wire [ 15:0] s_rx_rx_id,
    input  wire [ 31:0] s_rx_parameter,
    input  wire [ 10:0] s_rx_flags,
    input  wire         s_rx_sof_initiate,
    input  wire [255:0] s_rx_data,
    input  wire [  5:0] s_rx_bytes,
    input  wire         s_rx_last,
    input  wire         s_rx_crc_good,

    // ---- MAC transmit ------------------------------------------------------
    output wire         m_tx_valid,
    input  wire         m_tx_ready,
    output wire         m_tx_header,
    output wire [  7:0] m_tx_r_ctl,
    output wire [ 23:0] m_tx_d_id,
    output wire [  7:0] m_tx_cs_ctl,
    output wire [ 23:0] m_tx_s_id,
    output wire [  7:0] m_tx_type,
    output wire [ 23:0] m_tx_f_ctl,
    output wire [  7:0] m_tx_seq_id,
    output wire [  7:0] m_tx_df_ctl,
    output wire [ 15:0] m_tx_seq_cnt,
    output wire [ 15:0] m_tx_ox_id,
    output wire [ 15:0] m_tx_rx_id,
    output wire [ 31:0] m_tx_parameter,
    output wire [ 10:0] m_tx_flags,
    output wire         m_tx_sof_initiate,
    output wire [255:0] m_tx_data,
    output wire [  5:0] m_tx_bytes,
    output wire         m_tx_last,

    // ---- AXI manager -------------------------------------------------------
    output wire [  3:0] m_axi_awid,
    output wire [ 63:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [255:0] m_axi_wdata,
    output wire [ 31:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    output wire [  3:0] m_axi_arid,
    output wire [ 63:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire [  3:0] m_axi_arcache,
    output wire [  2:0] m_axi_arprot,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    input  wire [  3:0] m_axi_rid,
    input  wire [255:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,

    // ---- APB ---------------------------------------------------------------
    input  wire [11:0] s_apb_paddr,
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [31:0] s_apb_pwdata,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    output wire irq
);

  localparam LOGINS = 1 << LOGIN_LOG2;

  // ---- Unit clocks ------------------------------------------------------------
  localparam UNIT_RX = 0;
  localparam UNIT_LOGIN = 1;
  localparam UNIT_LOOKUP = 2;
  localparam UNIT_TRACKER = 3;
  localparam UNIT_PLACE = 4;
  localparam UNIT_AXI = 5;
  localparam UNIT_HOST = 6;
  localparam UNIT_REGS = 7;
  localparam UNIT_TIMER = 8;
  localparam UNIT_TX = 9;
  localparam UNIT_RECLAIM = 10;
  localparam UNIT_COUNT = 11;

  wire [         UNIT_COUNT-1:0] unit_clock_enable;
  wire [         UNIT_COUNT-1:0] unit_clock;
  wire [         UNIT_COUNT-1:0] unit_busy;

  // ---- Configuration and status ---------------------------------------------
  wire                           cfg_rx_enable;
  wire                           cfg_cmd_enable;
  wire [                   23:0] cfg_port_id;
  wire [                    7:0] cfg_fcp_type;
  wire [                   23:0] cfg_tick_period;
  wire                           timer_tick;
  wire [   `CFX_TIMER_NOW_W-1:0] timer_now;
  wire                           timer_arm_valid;
  wire                           timer_arm_ready;
  wire                           timer_arm_set;
  wire [         `CFX_SSB_W-1:0] timer_arm_ssb;
  wire [  `CFX_WHEEL_SLOT_W-1:0] timer_arm_slot;
  wire [   `CFX_TIMER_NOW_W-1:0] timer_arm_now;
  wire                           timer_check_valid;
  wire                           timer_check_ready;
  wire [         `CFX_SSB_W-1:0] timer_check_ssb;
  wire [  `CFX_WHEEL_SLOT_W-1:0] timer_check_slot;
  wire                           timer_check_offered;
  wire                           place_check_room;
  wire [    `CFX_AXI_ADDR_W-1:0] cfg_cmd_base;
  wire [                    3:0] cfg_cmd_size;
  wire [                   11:0] cfg_cmd_producer;
  wire [    `CFX_AXI_ADDR_W-1:0] cfg_cpl_base;
  wire [                    3:0] cfg_cpl_size;
  wire [                   14:0] cfg_cpl_consumer;
  wire [    `CFX_AXI_ADDR_W-1:0] cfg_uns_base;
  wire [                    3:0] cfg_uns_size;
  wire [                   11:0] cfg_uns_consumer;
  wire [                   11:0] cmd_consumer;
  wire [                   14:0] cpl_producer;
  wire [                   11:0] uns_producer;
  wire                           event_completion;
  wire                           event_unsolicited;
  wire                           event_axi_error;
  wire                           init_done;
  wire                           login_init_done;
  wire                           lookup_init_done;
  wire                           tracker_init_done;

  // ---- RX ingress to login table ----------------------------------------------
  wire                           rx_op_valid;
  wire                           rx_op_ready;
  wire [        `CFX_RXOP_W-1:0] rx_op_data;
  wire                           rx_drop_valid;
  wire [        `CFX_DROP_W-1:0] rx_drop_reason;

  // ---- Payload buffer -----------------------------------------------------------
  wire                           pbuf_rd_valid;
  wire                           pbuf_rd_ready;
  wire [   `CFX_PBUF_SLOT_W-1:0] pbuf_rd_row;
  wire                           pbuf_rd_data_valid;
  wire [      2*`CFX_BEAT_W-1:0] pbuf_rd_data;
  wire [      `CFX_HANDLE_W-1:0] pbuf_write_row;
  wire [`CFX_FRAME_NUMBER_W-1:0] pbuf_write_frame;
  wire [      `CFX_HANDLE_W-1:0] pbuf_release_row;
  wire                           row_free_valid;
  wire                           row_free_room;
  wire [      `CFX_HANDLE_W-1:0] row_free_start;
  wire [      `CFX_HANDLE_W-1:0] row_free_end;
  wire                           row_free_go;
  wire [      `CFX_PBUF_ROW_W:0] rows_in_use;

  // ---- Login table --------------------------------------------------------------
  wire                           login_op_valid;
  wire                           login_op_ready;
  wire [        `CFX_RXOP_W-1:0] login_op_data;
  wire [         `CFX_LKL_W-1:0] login_op_login;
  wire                           login_cmd_valid;
  wire                           login_cmd_ready;
  wire [    `CFX_LOGIN_OP_W-1:0] login_cmd_op;
  wire [        `CFX_SLOT_W-1:0] login_cmd_slot;
  wire [                   23:0] login_cmd_s_id;
  wire [ `CFX_LOGIN_PARAM_W-1:0] login_cmd_param;
  wire                           login_cmd_done;
  wire [   `CFX_LOGIN_ERR_W-1:0] login_cmd_error;
  wire [             LOGINS-1:0] live_valid;
  wire [  `CFX_GEN_W*LOGINS-1:0] live_gen;
  wire                           param_rd_valid;
  wire [        `CFX_SLOT_W-1:0] param_rd_slot;
  wire [ `CFX_LOGIN_PARAM_W-1:0] param_rd_data;
  wire                           seq_inc_valid;
  wire [        `CFX_SLOT_W-1:0] seq_inc_slot;
  wire [         `CFX_GEN_W-1:0] seq_inc_gen;
  wire                           seq_dec_valid;
  wire [        `CFX_SLOT_W-1:0] seq_dec_slot;
  wire [         `CFX_GEN_W-1:0] seq_dec_gen;
  wire                           seq_query_valid;
  wire [        `CFX_SLOT_W-1:0] seq_query_slot;
  wire [                    7:0] seq_query_count;
  wire                           stale_valid;
  wire [        `CFX_SLOT_W-1:0] stale_slot;
  wire                           pass_done;
  wire                           map_valid;
  wire                           map_ready;
  wire [         `CFX_ESB_W-1:0] map_esb;
  wire [        `CFX_SLOT_W-1:0] map_slot;
  wire                           map_set;
  wire                           term_valid;
  wire                           term_ready;
  wire [         `CFX_ESB_W-1:0] term_esb;

  // ---- Exchange lookup ----------------------------------------------------------
  wire                           lookup_op_valid;
  wire                           lookup_op_ready;
  wire [        `CFX_RXOP_W-1:0] lookup_op_data;
  wire [         `CFX_LKL_W-1:0] lookup_op_login;
  wire [         `CFX_XLU_W-1:0] lookup_op_lookup;
  wire                           commit_valid;
  wire                           commit_keep;
  wire                           delete_valid;
  wire [         `CFX_ESB_W-1:0] delete_esb;
  wire [     `CFX_TAG_SET_W-1:0] delete_set;
  wire [                    3:0] delete_way;
  wire                           delete_in_cam;
  wire                           free_valid;
  wire [         `CFX_ESB_W-1:0] free_esb;
  wire                           update_end_valid;
  wire [                   15:0] update_end_frame;
  wire                           update_ready;
  wire                           close_ahead;
  wire [  `CFX_TX_END_SLOTS-1:0] tx_end_valid;
  wire [  `CFX_TX_END_ESB_W-1:0] tx_end_esb;
  wire [  `CFX_TX_END_SET_W-1:0] tx_end_set;
  wire                           meet_ahead;

  // ---- Sequence tracker -----------------------------------------------------------
  wire                           host_valid;
  wire                           host_ready;
  wire [  `CFX_CMD_OPCODE_W-1:0] host_opcode;
  wire [         `CFX_ESB_W-1:0] host_rx_id;
  wire [                   31:0] host_tag;
  wire [        `CFX_BUFD_W-1:0] host_bufd;
  wire                           uns_reserve_valid;
  wire                           uns_reserve_ready;
  wire [    `CFX_UNS_SLOT_W-1:0] uns_reserve_slot;
  wire                           plop_valid;
  wire                           plop_ready;
  wire [        `CFX_PLOP_W-1:0] plop_data;
  wire                           tracker_drop_valid;
  wire [        `CFX_DROP_W-1:0] tracker_drop_reason;
  wire                           tracker_accept_valid;

  // ---- Placement engine -----------------------------------------------------------
  wire                           load_valid;
  wire                           load_ready;
  wire [    `CFX_AXI_ADDR_W-1:0] load_list_addr;
  wire [                   15:0] load_count;
  wire [     `CFX_SCATTER_W-1:0] load_base;
  wire                           load_done;
  wire                           load_error;
  wire                           event_valid;
  wire                           event_ready;
  wire [         `CFX_CPL_W-1:0] event_data;
  wire                           uns_filled_valid;
  wire                           uns_filled_error;

  // ---- AXI requesters -------------------------------------------------------------
  wire                           dw_aw_valid;
  wire                           dw_aw_ready;
  wire [    `CFX_AXI_ADDR_W-1:0] dw_aw_addr;
  wire [                    7:0] dw_aw_len;
  wire                           dw_w_valid;
  wire                           dw_w_ready;
  wire [    `CFX_AXI_DATA_W-1:0] dw_w_data;
  wire [    `CFX_AXI_STRB_W-1:0] dw_w_strb;
  wire                           dw_w_last;
  wire                           dw_b_valid;
  wire                           dw_b_ready;
  wire [                    1:0] dw_b_resp;
  wire                           rw_aw_valid;
  wire                           rw_aw_ready;
  wire [    `CFX_AXI_ADDR_W-1:0] rw_aw_addr;
  wire [                    7:0] rw_aw_len;
  wire                           rw_w_valid;
  wire                           rw_w_ready;
  wire [    `CFX_AXI_DATA_W-1:0] rw_w_data;
  wire [    `CFX_AXI_STRB_W-1:0] rw_w_strb;
  wire                           rw_w_last;
  wire                           rw_b_valid;
  wire                           rw_b_ready;
  wire [                    1:0] rw_b_resp;
  wire                           cw_aw_valid;
  wire                           cw_aw_ready;
  wire [    `CFX_AXI_ADDR_W-1:0] cw_aw_addr;
  wire [                    7:0] cw_aw_len;
  wire                           cw_w_valid;
  wire                           cw_w_ready;
  wire [    `CFX_AXI_DATA_W-1:0] cw_w_data;
  wire [    `CFX_AXI_STRB_W-1:0] cw_w_strb;
  wire                           cw_w_last;
  wire                           cw_b_valid;
  wire                           cw_b_ready;
  wire [                    1:0] cw_b_resp;
  wire                           cr_ar_valid;
  wire                           cr_ar_ready;
  wire [    `CFX_AXI_ADDR_W-1:0] cr_ar_addr;
  wire [                    7:0] cr_ar_len;
  wire                           cr_r_valid;
  wire                           cr_r_ready;
  wire [    `CFX_AXI_DATA_W-1:0] cr_r_data;
  wire [                    1:0] cr_r_resp;
  wire                           cr_r_last;
  wire                           sr_ar_valid;
  wire                           sr_ar_ready;
  wire [    `CFX_AXI_ADDR_W-1:0] sr_ar_addr;
  wire [                    7:0] sr_ar_len;
  wire                           sr_r_valid;
  wire                           sr_r_ready;
  wire [    `CFX_AXI_DATA_W-1:0] sr_r_data;
  wire [                    1:0] sr_r_resp;
  wire                           sr_r_last;
  wire                           tr_ar_valid;
  wire                           tr_ar_ready;
  wire [    `CFX_AXI_ADDR_W-1:0] tr_ar_addr;
  wire [                    7:0] tr_ar_len;
  wire                           tr_r_valid;
  wire                           tr_r_ready;
  wire [    `CFX_AXI_DATA_W-1:0] tr_r_data;
  wire [                    1:0] tr_r_resp;
  wire                           tr_r_last;

  // ---- Transmit sequencer ---------------------------------------------------------
  wire                           send_valid;
  wire                           send_ready;
  wire [         `CFX_CMD_W-1:0] send_data;
  wire                           start_valid;
  wire                           start_ready;
  wire [                    3:0] start_slot;
  wire [         `CFX_ESB_W-1:0] start_rx_id;
  wire [                   31:0] start_tag;
  wire                           started_valid;
  wire [                    3:0] started_slot;
  wire                           started_ok;
  wire [                    7:0] started_seq_id;
  wire [                   15:0] started_seq_cnt;
  wire [                   15:0] started_ox_id;
  wire [                   23:0] started_d_id;
  wire [                   11:0] started_frame_size;
  wire [        `CFX_SLOT_W-1:0] started_login_slot;
  wire [                    7:0] started_concurrent;
  wire                           stop_valid;
  wire [         `CFX_ESB_W-1:0] stop_rx_id;
  wire [                    7:0] stop_seq_id;
  wire                           end_valid;
  wire                           end_ready;
  wire                           end_frame_only;
  wire [                   15:0] end_rx_id;
  wire [                   31:0] end_tag;
  wire [                    7:0] end_opcode;
  wire [                    7:0] end_status;
  wire [                    3:0] end_flags;
  wire [                    7:0] end_seq_id;
  wire [                   15:0] end_first_seq_cnt;
  wire [                   15:0] end_last_seq_cnt;
  wire [                   31:0] end_bytes;
  wire [                   15:0] end_ox_id;
  wire [                   23:0] end_d_id;
  wire [        `CFX_SLOT_W-1:0] end_login_slot;
  wire                           tx_frame;
  wire [                    4:0] tx_active_count;
  wire [                    5:0] tx_waiting_count;
  wire [                    5:0] tx_started_count;
  wire [                    6:0] tx_held_count;

  assign init_done = login_init_done & lookup_init_done & tracker_init_done;

  // ---- Clock enables ----------------------------------------------------------------
  // Every enable also holds during reset, because the unit registers reset
  // synchronously on their own gated clock.
  assign unit_clock_enable[UNIT_RX] = rst | unit_busy[UNIT_RX] | s_rx_valid | pbuf_rd_valid |
      row_free_valid | row_free_go;
  assign unit_clock_enable[UNIT_LOGIN] = rst | unit_busy[UNIT_LOGIN] | rx_op_valid |
      login_cmd_valid | param_rd_valid | seq_inc_valid | seq_dec_valid | seq_query_valid;
  assign unit_clock_enable[UNIT_LOOKUP] = rst | unit_busy[UNIT_LOOKUP] | login_op_valid |
      commit_valid | delete_valid | free_valid | update_end_valid;
  assign unit_clock_enable[UNIT_TRACKER] = rst | unit_busy[UNIT_TRACKER] | lookup_op_valid |
      host_valid | timer_check_valid | term_valid | start_valid | end_valid;
  assign unit_clock_enable[UNIT_PLACE] = rst | unit_busy[UNIT_PLACE] | plop_valid | load_valid |
      pbuf_rd_data_valid | dw_b_valid | rw_b_valid | sr_r_valid;
  assign unit_clock_enable[UNIT_AXI] = rst | unit_busy[UNIT_AXI] | dw_aw_valid | dw_w_valid |
      rw_aw_valid | rw_w_valid | cw_aw_valid | cw_w_valid | cr_ar_valid | sr_ar_valid |
      tr_ar_valid | m_axi_bvalid | m_axi_rvalid;
  assign unit_clock_enable[UNIT_HOST] = rst | unit_busy[UNIT_HOST] | event_valid |
      uns_reserve_valid | uns_filled_valid | load_done | cr_r_valid | cw_b_valid;
  assign unit_clock_enable[UNIT_REGS] = rst | unit_busy[UNIT_REGS] | s_apb_psel | rx_drop_valid |
      tracker_drop_valid | tracker_accept_valid | login_cmd_done | event_completion |
      event_unsolicited | event_axi_error | timer_check_valid | tx_frame;

  assign unit_clock_enable[UNIT_RECLAIM] = rst | unit_busy[UNIT_RECLAIM] | stale_valid | map_valid;

  assign unit_clock_enable[UNIT_TIMER] = rst | unit_busy[UNIT_TIMER] | timer_tick | timer_arm_valid;

  assign unit_clock_enable[UNIT_TX] = rst | unit_busy[UNIT_TX] | send_valid | started_valid |
      stop_valid | tr_r_valid;

  // ---- Timer wheel ------------------------------------------------------------------
  // The prescaler is the only logic on the ungated clock.
  cfx_timer_tick u_timer_tick (
      .clk            (clk),
      .rst            (rst),
      .cfg_tick_period(cfg_tick_period),
      .tick           (timer_tick)
  );

  cfx_timer_wheel #(
      .SSB_LOG2((EXCH_LOG2 - 2 < 6) ? 6 : EXCH_LOG2 - 2)
  ) u_timer (
      .clk          (unit_clock[UNIT_TIMER]),
      .rst          (rst),
      .tick         (timer_tick),
      .timer_now    (timer_now),
      .s_arm_valid  (timer_arm_valid),
      .s_arm_ready  (timer_arm_ready),
      .s_arm_set    (timer_arm_set),
      .s_arm_ssb    (timer_arm_ssb),
      .s_arm_slot   (timer_arm_slot),
      .s_arm_now    (timer_arm_now),
      .m_check_valid(timer_check_valid),
      .m_check_ready(timer_check_ready),
      .m_check_ssb  (timer_check_ssb),
      .m_check_slot (timer_check_slot),
      .busy         (unit_busy[UNIT_TIMER])
  );


  genvar unit;
  generate
    for (unit = 0; unit < UNIT_COUNT; unit = unit + 1) begin : g_clock
      cfx_clock_gate u_clock_gate (
          .clk        (clk),
          .enable     (unit_clock_enable[unit]),
          .test_enable(1'b0),
          .gated_clk  (unit_clock[unit])
      );
    end
  endgenerate

  // ---- RX ingress ---------------------------------------------------------------------
  cfx_rx_ingress #(
      .EXCH_LOG2  (EXCH_LOG2),
      .LOGIN_LOG2 (LOGIN_LOG2),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_rx (
      .clk               (unit_clock[UNIT_RX]),
      .rst               (rst),
      .s_rx_valid        (s_rx_valid),
      .s_rx_ready        (s_rx_ready),
      .s_rx_header       (s_rx_header),
      .s_rx_r_ctl        (s_rx_r_ctl),
      .s_rx_d_id         (s_rx_d_id),
      .s_rx_cs_ctl       (s_rx_cs_ctl),
      .s_rx_s_id         (s_rx_s_id),
      .s_rx_type         (s_rx_type),
      .s_rx_f_ctl        (s_rx_f_ctl),
      .s_rx_seq_id       (s_rx_seq_id),
      .s_rx_df_ctl       (s_rx_df_ctl),
      .s_rx_seq_cnt      (s_rx_seq_cnt),
      .s_rx_ox_id        (s_rx_ox_id),
      .s_rx_rx_id        (s_rx_rx_id),
      .s_rx_parameter    (s_rx_parameter),
      .s_rx_flags        (s_rx_flags),
      .s_rx_sof_initiate (s_rx_sof_initiate),
      .s_rx_data         (s_rx_data),
      .s_rx_bytes        (s_rx_bytes),
      .s_rx_last         (s_rx_last),
      .s_rx_crc_good     (s_rx_crc_good),
      .cfg_rx_enable     (cfg_rx_enable),
      .cfg_port_id       (cfg_port_id),
      .cfg_fcp_type      (cfg_fcp_type),
      .init_done         (init_done),
      .m_op_valid        (rx_op_valid),
      .m_op_ready        (rx_op_ready),
      .m_op_data         (rx_op_data),
      .s_pbuf_rd_valid   (pbuf_rd_valid),
      .s_pbuf_rd_ready   (pbuf_rd_ready),
      .s_pbuf_rd_row     (pbuf_rd_row),
      .m_pbuf_rd_valid   (pbuf_rd_data_valid),
      .m_pbuf_rd_data    (pbuf_rd_data),
      .pbuf_write_row    (pbuf_write_row),
      .pbuf_write_frame  (pbuf_write_frame),
      .s_pbuf_release_row(pbuf_release_row),
      .s_free_valid      (row_free_valid),
      .free_room         (row_free_room),
      .s_free_start      (row_free_start),
      .s_free_end        (row_free_end),
      .free_go           (row_free_go),
      .rows_in_use       (rows_in_use),
      .m_drop_valid      (rx_drop_valid),
      .m_drop_reason     (rx_drop_reason),
      .busy              (unit_busy[UNIT_RX])
  );

  // ---- Login table ------------------------------------------------------------------------
  cfx_login_table #(
      .LOGIN_LOG2(LOGIN_LOG2)
  ) u_login (
      .clk              (unit_clock[UNIT_LOGIN]),
      .rst              (rst),
      .s_op_valid       (rx_op_valid),
      .s_op_ready       (rx_op_ready),
      .s_op_data        (rx_op_data),
      .m_op_valid       (login_op_valid),
      .m_op_ready       (login_op_ready),
      .m_op_data        (login_op_data),
      .m_op_login       (login_op_login),
      .s_cmd_valid      (login_cmd_valid),
      .s_cmd_ready      (login_cmd_ready),
      .s_cmd_op         (login_cmd_op),
      .s_cmd_slot       (login_cmd_slot),
      .s_cmd_s_id       (login_cmd_s_id),
      .s_cmd_param      (login_cmd_param),
      .m_cmd_done       (login_cmd_done),
      .m_cmd_error      (login_cmd_error),
      .live_valid       (live_valid),
      .live_gen         (live_gen),
      .s_param_rd_valid (param_rd_valid),
      .s_param_rd_slot  (param_rd_slot),
      .m_param_rd_data  (param_rd_data),
      .s_seq_inc_valid  (seq_inc_valid),
      .s_seq_inc_slot   (seq_inc_slot),
      .s_seq_inc_gen    (seq_inc_gen),
      .s_seq_dec_valid  (seq_dec_valid),
      .s_seq_dec_slot   (seq_dec_slot),
      .s_seq_dec_gen    (seq_dec_gen),
      .s_seq_query_valid(seq_query_valid),
      .s_seq_query_slot (seq_query_slot),
      .m_seq_query_count(seq_query_count),
      .m_stale_valid    (stale_valid),
      .m_stale_slot     (stale_slot),
      .s_pass_done      (pass_done),
      .init_done        (login_init_done),
      .busy             (unit_busy[UNIT_LOGIN])
  );

  // ---- Exchange lookup -------------------------------------------------------------------------
  cfx_xlookup #(
      .EXCH_LOG2 (EXCH_LOG2),
      .LOGIN_LOG2(LOGIN_LOG2)
  ) u_lookup (
      .clk            (unit_clock[UNIT_LOOKUP]),
      .rst            (rst),
      .s_op_valid     (login_op_valid),
      .s_op_ready     (login_op_ready),
      .s_op_data      (login_op_data),
      .s_op_login     (login_op_login),
      .m_op_valid     (lookup_op_valid),
      .m_op_ready     (lookup_op_ready),
      .m_op_data      (lookup_op_data),
      .m_op_login     (lookup_op_login),
      .m_op_lookup    (lookup_op_lookup),
      .live_valid     (live_valid),
      .live_gen       (live_gen),
      .s_commit_valid (commit_valid),
      .s_commit_keep  (commit_keep),
      .s_delete_valid (delete_valid),
      .s_delete_esb   (delete_esb),
      .s_delete_set   (delete_set),
      .s_delete_way   (delete_way),
      .s_delete_in_cam(delete_in_cam),
      .s_free_valid   (free_valid),
      .s_free_esb     (free_esb),
      .s_end_valid    (update_end_valid),
      .s_end_frame    (update_end_frame),
      .s_update_ready (update_ready),
      .s_close_ahead  (close_ahead),
      .s_tx_end_valid (tx_end_valid),
      .s_tx_end_esb   (tx_end_esb),
      .s_tx_end_set   (tx_end_set),
      .meet_ahead     (meet_ahead),
      .init_done      (lookup_init_done),
      .busy           (unit_busy[UNIT_LOOKUP])
  );

  // ---- Sequence tracker -------------------------------------------------------------------------
  cfx_seq_tracker #(
      .EXCH_LOG2  (EXCH_LOG2),
      .LOGIN_LOG2 (LOGIN_LOG2),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_tracker (
      .clk                 (unit_clock[UNIT_TRACKER]),
      .rst                 (rst),
      .s_op_valid          (lookup_op_valid),
      .s_op_ready          (lookup_op_ready),
      .s_op_data           (lookup_op_data),
      .s_op_login          (lookup_op_login),
      .s_op_lookup         (lookup_op_lookup),
      .live_valid          (live_valid),
      .live_gen            (live_gen),
      .m_param_rd_valid    (param_rd_valid),
      .m_param_rd_slot     (param_rd_slot),
      .s_param_rd_data     (param_rd_data),
      .m_seq_inc_valid     (seq_inc_valid),
      .m_seq_inc_slot      (seq_inc_slot),
      .m_seq_inc_gen       (seq_inc_gen),
      .m_seq_dec_valid     (seq_dec_valid),
      .m_seq_dec_slot      (seq_dec_slot),
      .m_seq_dec_gen       (seq_dec_gen),
      .m_seq_query_valid   (seq_query_valid),
      .m_seq_query_slot    (seq_query_slot),
      .s_seq_query_count   (seq_query_count),
      .m_commit_valid      (commit_valid),
      .m_commit_keep       (commit_keep),
      .m_delete_valid      (delete_valid),
      .m_delete_esb        (delete_esb),
      .m_delete_set        (delete_set),
      .m_delete_way        (delete_way),
      .m_delete_in_cam     (delete_in_cam),
      .m_free_valid        (free_valid),
      .m_free_esb          (free_esb),
      .m_end_valid         (update_end_valid),
      .m_end_frame         (update_end_frame),
      .m_update_ready      (update_ready),
      .m_close_ahead       (close_ahead),
      .m_tx_end_valid      (tx_end_valid),
      .m_tx_end_esb        (tx_end_esb),
      .m_tx_end_set        (tx_end_set),
      .s_meet_ahead        (meet_ahead),
      .s_host_valid        (host_valid),
      .s_host_ready        (host_ready),
      .s_host_opcode       (host_opcode),
      .s_host_rx_id        (host_rx_id),
      .s_host_tag          (host_tag),
      .s_host_bufd         (host_bufd),
      .m_uns_reserve_valid (uns_reserve_valid),
      .s_uns_reserve_ready (uns_reserve_ready),
      .s_uns_slot          (uns_reserve_slot),
      .timer_now           (timer_now),
      .s_check_valid       (timer_check_offered),
      .s_check_ready       (timer_check_ready),
      .s_check_ssb         (timer_check_ssb),
      .s_check_slot        (timer_check_slot),
      .m_arm_valid         (timer_arm_valid),
      .m_arm_ready         (timer_arm_ready),
      .m_arm_set           (timer_arm_set),
      .m_arm_ssb           (timer_arm_ssb),
      .m_arm_slot          (timer_arm_slot),
      .m_arm_now           (timer_arm_now),
      .s_term_valid        (term_valid),
      .s_term_ready        (term_ready),
      .s_term_esb          (term_esb),
      .m_map_valid         (map_valid),
      .m_map_ready         (map_ready),
      .m_map_esb           (map_esb),
      .m_map_slot          (map_slot),
      .m_map_set           (map_set),
      .s_start_valid       (start_valid),
      .s_start_ready       (start_ready),
      .s_start_slot        (start_slot),
      .s_start_rx_id       (start_rx_id),
      .s_start_tag         (start_tag),
      .m_started_valid     (started_valid),
      .m_started_slot      (started_slot),
      .m_started_ok        (started_ok),
      .m_started_seq_id    (started_seq_id),
      .m_started_seq_cnt   (started_seq_cnt),
      .m_started_ox_id     (started_ox_id),
      .m_started_d_id      (started_d_id),
      .m_started_frame_size(started_frame_size),
      .m_started_login_slot(started_login_slot),
      .m_started_concurrent(started_concurrent),
      .m_stop_valid        (stop_valid),
      .m_stop_rx_id        (stop_rx_id),
      .m_stop_seq_id       (stop_seq_id),
      .s_end_valid         (end_valid),
      .s_end_ready         (end_ready),
      .s_end_frame_only    (end_frame_only),
      // The sequencer's end RX_ID has the exchange index width, so a SEND_FRAME
      // header RX_ID at or above 1000h reaches TX_DONE cut to that width.
      .s_end_rx_id         (end_rx_id),
      .s_end_tag           (end_tag),
      .s_end_opcode        (end_opcode),
      .s_end_status        (end_status),
      .s_end_flags         (end_flags),
      .s_end_seq_id        (end_seq_id),
      .s_end_first_seq_cnt (end_first_seq_cnt),
      .s_end_last_seq_cnt  (end_last_seq_cnt),
      .s_end_bytes         (end_bytes),
      .s_end_ox_id         (end_ox_id),
      .s_end_d_id          (end_d_id),
      .s_end_login_slot    (end_login_slot),
      .m_plop_valid        (plop_valid),
      .m_plop_ready        (plop_ready),
      .m_plop_data         (plop_data),
      .m_drop_valid        (tracker_drop_valid),
      .m_drop_reason       (tracker_drop_reason),
      .m_accept_valid      (tracker_accept_valid),
      .init_done           (tracker_init_done),
      .busy                (unit_busy[UNIT_TRACKER])
  );

  // ---- Placement engine --------------------------------------------------------------------------
  // Timer checks yield to received frames while the placement event queue is
  // short of room for their entries.
  assign timer_check_offered = timer_check_valid && place_check_room;

  cfx_place #(
      .MAX_PAYLOAD(MAX_PAYLOAD),
      .EXCH_LOG2  (EXCH_LOG2)
  ) u_place (
      .clk               (unit_clock[UNIT_PLACE]),
      .rst               (rst),
      .s_plop_valid      (plop_valid),
      .s_plop_ready      (plop_ready),
      .s_plop_data       (plop_data),
      .m_pbuf_rd_valid   (pbuf_rd_valid),
      .m_pbuf_rd_ready   (pbuf_rd_ready),
      .m_pbuf_rd_row     (pbuf_rd_row),
      .s_pbuf_rd_valid   (pbuf_rd_data_valid),
      .s_pbuf_rd_data    (pbuf_rd_data),
      .pbuf_write_row    (pbuf_write_row),
      .pbuf_write_frame  (pbuf_write_frame),
      .m_pbuf_release_row(pbuf_release_row),
      .m_free_valid      (row_free_valid),
      .free_room         (row_free_room),
      .m_free_start      (row_free_start),
      .m_free_end        (row_free_end),
      .free_go           (row_free_go),
      .rows_in_use       (rows_in_use),
      .s_load_valid      (load_valid),
      .s_load_ready      (load_ready),
      .s_load_list_addr  (load_list_addr),
      .s_load_count      (load_count),
      .s_load_base       (load_base),
      .m_load_done       (load_done),
      .m_load_error      (load_error),
      .m_dw_aw_valid     (dw_aw_valid),
      .m_dw_aw_ready     (dw_aw_ready),
      .m_dw_aw_addr      (dw_aw_addr),
      .m_dw_aw_len       (dw_aw_len),
      .m_dw_w_valid      (dw_w_valid),
      .m_dw_w_ready      (dw_w_ready),
      .m_dw_w_data       (dw_w_data),
      .m_dw_w_strb       (dw_w_strb),
      .m_dw_w_last       (dw_w_last),
      .m_dw_b_valid      (dw_b_valid),
      .m_dw_b_ready      (dw_b_ready),
      .m_dw_b_resp       (dw_b_resp),
      .m_rw_aw_valid     (rw_aw_valid),
      .m_rw_aw_ready     (rw_aw_ready),
      .m_rw_aw_addr      (rw_aw_addr),
      .m_rw_aw_len       (rw_aw_len),
      .m_rw_w_valid      (rw_w_valid),
      .m_rw_w_ready      (rw_w_ready),
      .m_rw_w_data       (rw_w_data),
      .m_rw_w_strb       (rw_w_strb),
      .m_rw_w_last       (rw_w_last),
      .m_rw_b_valid      (rw_b_valid),
      .m_rw_b_ready      (rw_b_ready),
      .m_rw_b_resp       (rw_b_resp),
      .m_sr_ar_valid     (sr_ar_valid),
      .m_sr_ar_ready     (sr_ar_ready),
      .m_sr_ar_addr      (sr_ar_addr),
      .m_sr_ar_len       (sr_ar_len),
      .m_sr_r_valid      (sr_r_valid),
      .m_sr_r_ready      (sr_r_ready),
      .m_sr_r_data       (sr_r_data),
      .m_sr_r_resp       (sr_r_resp),
      .m_sr_r_last       (sr_r_last),
      .m_event_valid     (event_valid),
      .m_event_ready     (event_ready),
      .m_event_data      (event_data),
      .m_uns_filled_valid(uns_filled_valid),
      .m_uns_filled_error(uns_filled_error),
      .cfg_uns_base      (cfg_uns_base),
      .check_room        (place_check_room),
      .busy              (unit_busy[UNIT_PLACE])
  );

  // ---- AXI manager -------------------------------------------------------------------------------
  cfx_axi_manager u_axi (
      .clk          (unit_clock[UNIT_AXI]),
      .rst          (rst),
      .s_dw_aw_valid(dw_aw_valid),
      .s_dw_aw_ready(dw_aw_ready),
      .s_dw_aw_addr (dw_aw_addr),
      .s_dw_aw_len  (dw_aw_len),
      .s_dw_w_valid (dw_w_valid),
      .s_dw_w_ready (dw_w_ready),
      .s_dw_w_data  (dw_w_data),
      .s_dw_w_strb  (dw_w_strb),
      .s_dw_w_last  (dw_w_last),
      .s_dw_b_valid (dw_b_valid),
      .s_dw_b_ready (dw_b_ready),
      .s_dw_b_resp  (dw_b_resp),
      .s_rw_aw_valid(rw_aw_valid),
      .s_rw_aw_ready(rw_aw_ready),
      .s_rw_aw_addr (rw_aw_addr),
      .s_rw_aw_len  (rw_aw_len),
      .s_rw_w_valid (rw_w_valid),
      .s_rw_w_ready (rw_w_ready),
      .s_rw_w_data  (rw_w_data),
      .s_rw_w_strb  (rw_w_strb),
      .s_rw_w_last  (rw_w_last),
      .s_rw_b_valid (rw_b_valid),
      .s_rw_b_ready (rw_b_ready),
      .s_rw_b_resp  (rw_b_resp),
      .s_cw_aw_valid(cw_aw_valid),
      .s_cw_aw_ready(cw_aw_ready),
      .s_cw_aw_addr (cw_aw_addr),
      .s_cw_aw_len  (cw_aw_len),
      .s_cw_w_valid (cw_w_valid),
      .s_cw_w_ready (cw_w_ready),
      .s_cw_w_data  (cw_w_data),
      .s_cw_w_strb  (cw_w_strb),
      .s_cw_w_last  (cw_w_last),
      .s_cw_b_valid (cw_b_valid),
      .s_cw_b_ready (cw_b_ready),
      .s_cw_b_resp  (cw_b_resp),
      .s_cr_ar_valid(cr_ar_valid),
      .s_cr_ar_ready(cr_ar_ready),
      .s_cr_ar_addr (cr_ar_addr),
      .s_cr_ar_len  (cr_ar_len),
      .s_cr_r_valid (cr_r_valid),
      .s_cr_r_ready (cr_r_ready),
      .s_cr_r_data  (cr_r_data),
      .s_cr_r_resp  (cr_r_resp),
      .s_cr_r_last  (cr_r_last),
      .s_sr_ar_valid(sr_ar_valid),
      .s_sr_ar_ready(sr_ar_ready),
      .s_sr_ar_addr (sr_ar_addr),
      .s_sr_ar_len  (sr_ar_len),
      .s_sr_r_valid (sr_r_valid),
      .s_sr_r_ready (sr_r_ready),
      .s_sr_r_data  (sr_r_data),
      .s_sr_r_resp  (sr_r_resp),
      .s_sr_r_last  (sr_r_last),
      .s_tr_ar_valid(tr_ar_valid),
      .s_tr_ar_ready(tr_ar_ready),
      .s_tr_ar_addr (tr_ar_addr),
      .s_tr_ar_len  (tr_ar_len),
      .s_tr_r_valid (tr_r_valid),
      .s_tr_r_ready (tr_r_ready),
      .s_tr_r_data  (tr_r_data),
      .s_tr_r_resp  (tr_r_resp),
      .s_tr_r_last  (tr_r_last),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .busy         (unit_busy[UNIT_AXI])
  );

  // ---- Host queues ---------------------------------------------------------------------------------
  cfx_host_queues #(
      .EXCH_LOG2  (EXCH_LOG2),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_host (
      .clk                (unit_clock[UNIT_HOST]),
      .rst                (rst),
      .init_done          (init_done),
      .cfg_cmd_enable     (cfg_cmd_enable),
      .cfg_cmd_base       (cfg_cmd_base),
      .cfg_cmd_size       (cfg_cmd_size),
      .cfg_cmd_producer   (cfg_cmd_producer),
      .cfg_cpl_base       (cfg_cpl_base),
      .cfg_cpl_size       (cfg_cpl_size),
      .cfg_cpl_consumer   (cfg_cpl_consumer),
      .cfg_uns_size       (cfg_uns_size),
      .cfg_uns_consumer   (cfg_uns_consumer),
      .cmd_consumer       (cmd_consumer),
      .cpl_producer       (cpl_producer),
      .uns_producer       (uns_producer),
      .tx_held_count      (tx_held_count),
      .event_completion   (event_completion),
      .event_unsolicited  (event_unsolicited),
      .event_axi_error    (event_axi_error),
      .m_cr_ar_valid      (cr_ar_valid),
      .m_cr_ar_ready      (cr_ar_ready),
      .m_cr_ar_addr       (cr_ar_addr),
      .m_cr_ar_len        (cr_ar_len),
      .m_cr_r_valid       (cr_r_valid),
      .m_cr_r_ready       (cr_r_ready),
      .m_cr_r_data        (cr_r_data),
      .m_cr_r_resp        (cr_r_resp),
      .m_cr_r_last        (cr_r_last),
      .m_cw_aw_valid      (cw_aw_valid),
      .m_cw_aw_ready      (cw_aw_ready),
      .m_cw_aw_addr       (cw_aw_addr),
      .m_cw_aw_len        (cw_aw_len),
      .m_cw_w_valid       (cw_w_valid),
      .m_cw_w_ready       (cw_w_ready),
      .m_cw_w_data        (cw_w_data),
      .m_cw_w_strb        (cw_w_strb),
      .m_cw_w_last        (cw_w_last),
      .m_cw_b_valid       (cw_b_valid),
      .m_cw_b_ready       (cw_b_ready),
      .m_cw_b_resp        (cw_b_resp),
      .m_load_valid       (load_valid),
      .m_load_ready       (load_ready),
      .m_load_list_addr   (load_list_addr),
      .m_load_count       (load_count),
      .m_load_base        (load_base),
      .s_load_done        (load_done),
      .s_load_error       (load_error),
      .m_host_valid       (host_valid),
      .m_host_ready       (host_ready),
      .m_host_opcode      (host_opcode),
      .m_host_rx_id       (host_rx_id),
      .m_host_tag         (host_tag),
      .m_host_bufd        (host_bufd),
      .m_send_valid       (send_valid),
      .m_send_ready       (send_ready),
      .m_send_data        (send_data),
      .s_event_valid      (event_valid),
      .s_event_ready      (event_ready),
      .s_event_data       (event_data),
      .s_uns_reserve_valid(uns_reserve_valid),
      .s_uns_reserve_ready(uns_reserve_ready),
      .s_uns_reserve_slot (uns_reserve_slot),
      .s_uns_filled_valid (uns_filled_valid),
      .s_uns_filled_error (uns_filled_error),
      .busy               (unit_busy[UNIT_HOST])
  );

  // ---- Registers -------------------------------------------------------------------------------------
  cfx_regs #(
      .EXCH_LOG2  (EXCH_LOG2),
      .LOGIN_LOG2 (LOGIN_LOG2),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_regs (
      .clk                   (unit_clock[UNIT_REGS]),
      .rst                   (rst),
      .s_apb_paddr           (s_apb_paddr),
      .s_apb_psel            (s_apb_psel),
      .s_apb_penable         (s_apb_penable),
      .s_apb_pwrite          (s_apb_pwrite),
      .s_apb_pwdata          (s_apb_pwdata),
      .s_apb_prdata          (s_apb_prdata),
      .s_apb_pready          (s_apb_pready),
      .s_apb_pslverr         (s_apb_pslverr),
      .cfg_rx_enable         (cfg_rx_enable),
      .cfg_cmd_enable        (cfg_cmd_enable),
      .cfg_port_id           (cfg_port_id),
      .cfg_fcp_type          (cfg_fcp_type),
      .cfg_tick_period       (cfg_tick_period),
      .cfg_cmd_base          (cfg_cmd_base),
      .cfg_cmd_size          (cfg_cmd_size),
      .cfg_cmd_producer      (cfg_cmd_producer),
      .cfg_cpl_base          (cfg_cpl_base),
      .cfg_cpl_size          (cfg_cpl_size),
      .cfg_cpl_consumer      (cfg_cpl_consumer),
      .cfg_uns_base          (cfg_uns_base),
      .cfg_uns_size          (cfg_uns_size),
      .cfg_uns_consumer      (cfg_uns_consumer),
      .init_done             (init_done),
      .idle                  (~|unit_busy),
      .cmd_consumer          (cmd_consumer),
      .cpl_producer          (cpl_producer),
      .uns_producer          (uns_producer),
      .event_completion      (event_completion),
      .event_unsolicited     (event_unsolicited),
      .event_axi_error       (event_axi_error),
      .s_rx_drop_valid       (rx_drop_valid),
      .s_rx_drop_reason      (rx_drop_reason),
      .s_tracker_drop_valid  (tracker_drop_valid),
      .s_tracker_drop_reason (tracker_drop_reason),
      .s_tracker_accept_valid(tracker_accept_valid),
      .timer_now             (timer_now),
      .s_timer_check_valid   (timer_check_valid && timer_check_ready),
      .tx_frame              (tx_frame),
      .tx_active_count       (tx_active_count),
      .tx_waiting_count      (tx_waiting_count),
      .tx_started_count      (tx_started_count),
      .m_cmd_valid           (login_cmd_valid),
      .m_cmd_ready           (login_cmd_ready),
      .m_cmd_op              (login_cmd_op),
      .m_cmd_slot            (login_cmd_slot),
      .m_cmd_s_id            (login_cmd_s_id),
      .m_cmd_param           (login_cmd_param),
      .s_cmd_done            (login_cmd_done),
      .s_cmd_error           (login_cmd_error),
      .irq                   (irq),
      .busy                  (unit_busy[UNIT_REGS])
  );

  // ---- Login reclaim ---------------------------------------------------------------------

  cfx_reclaim #(
      .EXCH_LOG2 (EXCH_LOG2),
      .LOGIN_LOG2(LOGIN_LOG2)
  ) u_reclaim (
      .clk          (unit_clock[UNIT_RECLAIM]),
      .rst          (rst),
      .s_stale_valid(stale_valid),
      .s_stale_slot (stale_slot),
      .m_pass_done  (pass_done),
      .s_map_valid  (map_valid),
      .s_map_ready  (map_ready),
      .s_map_esb    (map_esb),
      .s_map_slot   (map_slot),
      .s_map_set    (map_set),
      .m_term_valid (term_valid),
      .m_term_ready (term_ready),
      .m_term_esb   (term_esb),
      .busy         (unit_busy[UNIT_RECLAIM])
  );

  // ---- Transmit sequencer ------------------------------------------------------------------------
  cfx_tx #(
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_tx (
      .clk                 (unit_clock[UNIT_TX]),
      .rst                 (rst),
      .cfg_port_id         (cfg_port_id),
      .s_cmd_valid         (send_valid),
      .s_cmd_ready         (send_ready),
      .s_cmd_data          (send_data),
      .m_start_valid       (start_valid),
      .m_start_ready       (start_ready),
      .m_start_slot        (start_slot),
      .m_start_rx_id       (start_rx_id),
      .m_start_tag         (start_tag),
      .s_started_valid     (started_valid),
      .s_started_slot      (started_slot),
      .s_started_ok        (started_ok),
      .s_started_seq_id    (started_seq_id),
      .s_started_seq_cnt   (started_seq_cnt),
      .s_started_ox_id     (started_ox_id),
      .s_started_d_id      (started_d_id),
      .s_started_frame_size(started_frame_size),
      .s_started_login_slot(started_login_slot),
      .s_started_concurrent(started_concurrent),
      .s_stop_valid        (stop_valid),
      .s_stop_rx_id        (stop_rx_id),
      .s_stop_seq_id       (stop_seq_id),
      .m_end_valid         (end_valid),
      .m_end_ready         (end_ready),
      .m_end_frame_only    (end_frame_only),
      .m_end_rx_id         (end_rx_id),
      .m_end_tag           (end_tag),
      .m_end_opcode        (end_opcode),
      .m_end_status        (end_status),
      .m_end_flags         (end_flags),
      .m_end_seq_id        (end_seq_id),
      .m_end_first_seq_cnt (end_first_seq_cnt),
      .m_end_last_seq_cnt  (end_last_seq_cnt),
      .m_end_bytes         (end_bytes),
      .m_end_ox_id         (end_ox_id),
      .m_end_d_id          (end_d_id),
      .m_end_login_slot    (end_login_slot),
      .m_tr_ar_valid       (tr_ar_valid),
      .m_tr_ar_ready       (tr_ar_ready),
      .m_tr_ar_addr        (tr_ar_addr),
      .m_tr_ar_len         (tr_ar_len),
      .m_tr_r_valid        (tr_r_valid),
      .m_tr_r_ready        (tr_r_ready),
      .m_tr_r_data         (tr_r_data),
      .m_tr_r_resp         (tr_r_resp),
      .m_tr_r_last         (tr_r_last),
      .m_tx_valid          (m_tx_valid),
      .m_tx_ready          (m_tx_ready),
      .m_tx_header         (m_tx_header),
      .m_tx_r_ctl          (m_tx_r_ctl),
      .m_tx_d_id           (m_tx_d_id),
      .m_tx_cs_ctl         (m_tx_cs_ctl),
      .m_tx_s_id           (m_tx_s_id),
      .m_tx_type           (m_tx_type),
      .m_tx_f_ctl          (m_tx_f_ctl),
      .m_tx_seq_id         (m_tx_seq_id),
      .m_tx_df_ctl         (m_tx_df_ctl),
      .m_tx_seq_cnt        (m_tx_seq_cnt),
      .m_tx_ox_id          (m_tx_ox_id),
      .m_tx_rx_id          (m_tx_rx_id),
      .m_tx_parameter      (m_tx_parameter),
      .m_tx_flags          (m_tx_flags),
      .m_tx_sof_initiate   (m_tx_sof_initiate),
      .m_tx_data           (m_tx_data),
      .m_tx_bytes          (m_tx_bytes),
      .m_tx_last           (m_tx_last),
      .tx_frame            (tx_frame),
      .tx_active_count     (tx_active_count),
      .tx_waiting_count    (tx_waiting_count),
      .tx_started_count    (tx_started_count),
      .tx_held_count       (tx_held_count),
      .busy                (unit_busy[UNIT_TX])
  );

endmodule
