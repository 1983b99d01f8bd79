// ============================================================================
// cfx_tx.v : transmit sequencer
// ============================================================================
`include "cfx_defs.vh"
`include "cfx_tx.vh"

module cfx_tx #(
    parameter MAX_PAYLOAD = 2112,
    parameter FRAME_DEPTH = 64
) (
    input wire clk,
    input wire rst,

    input wire [23:0] cfg_port_id,

    // ---- Commands from the command executor ------------------------------------
    input  wire                  s_cmd_valid,
    output wire                  s_cmd_ready,
    input  wire [`CFX_CMD_W-1:0] s_cmd_data,

    // ---- Start operation -------------------------------------------------------
    output wire                      m_start_valid,
    input  wire                      m_start_ready,
    output wire [`CFX_TX_SLOT_W-1:0] m_start_slot,
    output wire [    `CFX_ESB_W-1:0] m_start_rx_id,
    output wire [              31:0] m_start_tag,
    input  wire                      s_started_valid,
    input  wire [`CFX_TX_SLOT_W-1:0] s_started_slot,
    input  wire                      s_started_ok,
    input  wire [               7:0] s_started_seq_id,
    input  wire [              15:0] s_started_seq_cnt,
    input  wire [              15:0] s_started_ox_id,
    input  wire [              23:0] s_started_d_id,
    input  wire [              11:0] s_started_frame_size,
    input  wire [   `CFX_SLOT_W-1:0] s_started_login_slot,
    input  wire [               7:0] s_started_concurrent,

    // ---- Stop ------------------------------------------------------------------
    input wire                  s_stop_valid,
    input wire [`CFX_ESB_W-1:0] s_stop_rx_id,
    input wire [           7:0] s_stop_seq_id,

    // ---- End operation ---------------------------------------------------------
    output wire                        m_end_valid,
    input  wire                        m_end_ready,
    output wire                        m_end_frame_only,
    output wire [                15:0] m_end_rx_id,
    output wire [                31:0] m_end_tag,
    output wire [                 7:0] m_end_opcode,
    output wire [`CFX_TX_STATUS_W-1:0] m_end_status,
    output wire [                 3:0] m_end_flags,
    output wire [                 7:0] m_end_seq_id,
    output wire [                15:0] m_end_first_seq_cnt,
    output wire [                15:0] m_end_last_seq_cnt,
    output wire [                31:0] m_end_bytes,
    output wire [                15:0] m_end_ox_id,
    output wire [                23:0] m_end_d_id,
    output wire [     `CFX_SLOT_W-1:0] m_end_login_slot,

    // ---- Transmit read requester -----------------------------------------------
    output wire                       m_tr_ar_valid,
    input  wire                       m_tr_ar_ready,
    output wire [`CFX_AXI_ADDR_W-1:0] m_tr_ar_addr,
    output wire [                7:0] m_tr_ar_len,
    input  wire                       m_tr_r_valid,
    output wire                       m_tr_r_ready,
    input  wire [`CFX_AXI_DATA_W-1:0] m_tr_r_data,
    input  wire [                1:0] m_tr_r_resp,
    input  wire                       m_tr_r_last,

    // ---- MAC transmit ----------------------------------------------------------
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

    // ---- Status ----------------------------------------------------------------
    output wire       tx_frame,
    output wire [4:0] tx_active_count,
    output wire [5:0] tx_waiting_count,
    output wire [5:0] tx_started_count,
    output wire [6:0] tx_held_count,
    output wire       busy
);

  // ---- Queue to slots ------------------------------------------------------------
  wire                                          slot_one;
  wire                                          slot_two;
  wire                                          start_free;
  wire                                          dispatch_early;
  wire [                 `CFX_TX_CONTEXT_W-1:0] dispatch_pred;
  wire                                          final_valid;
  wire                                          final_ready;
  wire [                 `CFX_TX_CONTEXT_W-1:0] final_context;
  wire [                        `CFX_ESB_W-1:0] final_rx_id;
  wire [                                  31:0] final_tag;
  wire                                          park_valid;
  wire [                 `CFX_TX_CONTEXT_W-1:0] park_context;
  wire                                          dispatch_valid;
  wire                                          dispatch_ready;
  wire [                        `CFX_CMD_W-1:0] dispatch_data;
  wire [                 `CFX_TX_CONTEXT_W-1:0] dispatch_context;
  wire                                          retire_valid;
  wire [                 `CFX_TX_CONTEXT_W-1:0] retire_context;
  wire                                          refuse_valid;
  wire [                 `CFX_TX_CONTEXT_W-1:0] refuse_context;
  wire                                          queue_busy;

  // ---- Slots to sequence contexts ---------------------------------------------------
  wire                                          context_free;
  wire [                 `CFX_TX_CONTEXT_W-1:0] free_context;
  wire                                          alloc_valid;
  wire [                        `CFX_TXS_W-1:0] alloc_static;
  wire [                                  31:0] alloc_tag;
  wire [                                  15:0] alloc_seq_cnt;
  wire                                          alloc_early;
  wire [                 `CFX_TX_CONTEXT_W-1:0] alloc_pred;
  wire [                 `CFX_TX_SEGMENT_W-1:0] answer_segment;
  wire                                          answer_valid;
  wire [                 `CFX_TX_CONTEXT_W-1:0] answer_context;
  wire                                          answer_stop;
  wire                                          sending_valid;
  wire [                 `CFX_TX_CONTEXT_W-1:0] sending_context;
  wire                                          push_valid;
  wire [                 `CFX_TX_CONTEXT_W-1:0] push_context;
  wire                                          release_valid;
  wire [                 `CFX_TX_CONTEXT_W-1:0] release_context;
  wire                                          release_unfinished;
  wire [                  `CFX_TX_CONTEXTS-1:0] context_failed;
  wire [                  `CFX_TX_CONTEXTS-1:0] context_sending;
  wire [                  `CFX_TX_CONTEXTS-1:0] context_login_valid;
  wire [      `CFX_TX_CONTEXTS*`CFX_SLOT_W-1:0] context_login;
  wire [       `CFX_TX_CONTEXTS*`CFX_ESB_W-1:0] context_rx_id;
  wire [                  `CFX_TX_CONTEXTS-1:0] context_early;
  wire [`CFX_TX_CONTEXTS*`CFX_TX_SEGMENT_W-1:0] context_segment;
  wire [                  `CFX_TX_CONTEXTS-1:0] context_hold;
  wire                                          hold_any;
  wire [                                  15:0] frame_first_seq_cnt;
  wire                                          context_busy;

  // ---- Scheduler to fetch ----------------------------------------------------------
  wire                                          frame_valid;
  wire                                          frame_ready;
  wire [                        `CFX_TXD_W-1:0] frame_data;
  wire                                          start_valid;
  wire                                          end_valid;
  wire                                          sched_busy;

  // ---- Fetch, realignment and buffer --------------------------------------------------
  wire                                          ar_valid;
  wire                                          job_valid;
  wire                                          job_ready;
  wire [                        `CFX_TXJ_W-1:0] job_data;
  wire                                          record_valid;
  wire                                          record_ready;
  wire [                        `CFX_TXF_W-1:0] record_data;
  wire                                          done_valid;
  wire                                          done_ready;
  wire                                          done_error;
  wire                                          row_write;
  wire [                     2*`CFX_BEAT_W-1:0] row_data;
  wire                                          read_valid;
  wire                                          read_ready;
  wire [                     `CFX_TX_ROW_W-1:0] read_row;
  wire                                          read_data_valid;
  wire [                     2*`CFX_BEAT_W-1:0] read_data;
  wire [              `CFX_TX_FRAME_ROWS_W-1:0] rows_released;
  wire                                          fetch_busy;
  wire                                          align_busy;

  // ---- Frame builder -------------------------------------------------------------------
  wire [                 `CFX_TX_CONTEXT_W-1:0] frame_context;
  wire [                        `CFX_TXS_W-1:0] frame_static;
  wire [                  `CFX_TX_CONTEXTS-1:0] context_drop;
  wire                                          sent_valid;
  wire [                 `CFX_TX_CONTEXT_W-1:0] sent_context;
  wire [                                  11:0] sent_length;
  wire [                                  15:0] sent_seq_cnt;
  wire                                          drop_valid;
  wire [                 `CFX_TX_CONTEXT_W-1:0] drop_context;
  wire                                          drop_error;
  wire                                          tx_valid;
  wire                                          frame_busy;

  // ---- Command queue -------------------------------------------------------------------
  cfx_tx_queue queue (
      .clk             (clk),
      .rst             (rst),
      .s_cmd_valid     (s_cmd_valid),
      .s_cmd_ready     (s_cmd_ready),
      .s_cmd_data      (s_cmd_data),
      .slot_one        (slot_one),
      .slot_two        (slot_two),
      .start_free      (start_free),
      .context_free    (context_free),
      .hold_any        (hold_any),
      .m_dispatch_valid(dispatch_valid),
      .m_dispatch_ready(dispatch_ready),
      .m_dispatch_data (dispatch_data),
      .m_dispatch_early(dispatch_early),
      .m_dispatch_pred (dispatch_pred),
      .m_final_valid   (final_valid),
      .m_final_ready   (final_ready),
      .m_final_context (final_context),
      .m_final_rx_id   (final_rx_id),
      .dispatch_context(dispatch_context),
      .context_rx_id   (context_rx_id),
      .context_early   (context_early),
      .context_segment (context_segment),
      .s_park_valid    (park_valid),
      .s_park_context  (park_context),
      .s_retire_valid  (retire_valid),
      .s_retire_context(retire_context),
      .s_refuse_valid  (refuse_valid),
      .s_refuse_context(refuse_context),
      .waiting_count   (tx_waiting_count),
      .busy            (queue_busy)
  );

  // ---- Slots and scheduling ----------------------------------------------------------
  cfx_tx_sched #(
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) sched (
      .clk                 (clk),
      .rst                 (rst),
      .slot_one            (slot_one),
      .slot_two            (slot_two),
      .start_free          (start_free),
      .s_dispatch_valid    (dispatch_valid),
      .s_dispatch_ready    (dispatch_ready),
      .s_dispatch_data     (dispatch_data),
      .s_dispatch_early    (dispatch_early),
      .s_dispatch_pred     (dispatch_pred),
      .s_final_valid       (final_valid),
      .s_final_ready       (final_ready),
      .s_final_context     (final_context),
      .s_final_rx_id       (final_rx_id),
      .final_tag           (final_tag),
      .dispatch_context    (dispatch_context),
      .m_refuse_valid      (refuse_valid),
      .m_refuse_context    (refuse_context),
      .m_start_valid       (start_valid),
      .m_start_ready       (m_start_ready),
      .m_start_slot        (m_start_slot),
      .m_start_rx_id       (m_start_rx_id),
      .m_start_tag         (m_start_tag),
      .s_started_valid     (s_started_valid),
      .s_started_slot      (s_started_slot),
      .s_started_ok        (s_started_ok),
      .s_started_seq_id    (s_started_seq_id),
      .s_started_seq_cnt   (s_started_seq_cnt),
      .s_started_frame_size(s_started_frame_size),
      .s_started_login_slot(s_started_login_slot),
      .s_started_concurrent(s_started_concurrent),
      .s_stop_valid        (s_stop_valid),
      .s_stop_rx_id        (s_stop_rx_id),
      .s_stop_seq_id       (s_stop_seq_id),
      .context_free        (context_free),
      .hold_any            (hold_any),
      .free_context        (free_context),
      .m_alloc_valid       (alloc_valid),
      .m_alloc_static      (alloc_static),
      .m_alloc_tag         (alloc_tag),
      .m_alloc_seq_cnt     (alloc_seq_cnt),
      .m_alloc_early       (alloc_early),
      .m_alloc_pred        (alloc_pred),
      .m_answer_valid      (answer_valid),
      .m_answer_context    (answer_context),
      .m_answer_stop       (answer_stop),
      .m_answer_segment    (answer_segment),
      .m_sending_valid     (sending_valid),
      .m_sending_context   (sending_context),
      .m_push_valid        (push_valid),
      .m_push_context      (push_context),
      .m_release_valid     (release_valid),
      .m_release_context   (release_context),
      .m_release_unfinished(release_unfinished),
      .m_park_valid        (park_valid),
      .m_park_context      (park_context),
      .context_failed      (context_failed),
      .context_sending     (context_sending),
      .context_login_valid (context_login_valid),
      .context_login       (context_login),
      .m_frame_valid       (frame_valid),
      .m_frame_ready       (frame_ready),
      .m_frame_data        (frame_data),
      .active_count        (tx_active_count),
      .busy                (sched_busy)
  );

  // ---- Sequences in flight and end operations -----------------------------------------
  cfx_tx_context contexts (
      .clk                 (clk),
      .rst                 (rst),
      .free_any            (context_free),
      .free_context        (free_context),
      .s_alloc_valid       (alloc_valid),
      .s_alloc_static      (alloc_static),
      .s_alloc_tag         (alloc_tag),
      .s_alloc_seq_cnt     (alloc_seq_cnt),
      .final_context       (final_context),
      .final_tag           (final_tag),
      .s_alloc_early       (alloc_early),
      .s_alloc_pred        (alloc_pred),
      .s_answer_valid      (answer_valid),
      .s_answer_context    (answer_context),
      .s_answer_d_id       (s_started_d_id),
      .s_answer_ox_id      (s_started_ox_id),
      .s_answer_seq_id     (s_started_seq_id),
      .s_answer_seq_cnt    (s_started_seq_cnt),
      .s_answer_login      (s_started_login_slot),
      .s_answer_stop       (answer_stop),
      .s_answer_segment    (answer_segment),
      .s_refuse_valid      (refuse_valid),
      .s_refuse_context    (refuse_context),
      .s_stop_valid        (s_stop_valid),
      .s_stop_rx_id        (s_stop_rx_id),
      .s_stop_seq_id       (s_stop_seq_id),
      .s_sending_valid     (sending_valid),
      .s_sending_context   (sending_context),
      .s_push_valid        (push_valid),
      .s_push_context      (push_context),
      .s_release_valid     (release_valid),
      .s_release_context   (release_context),
      .s_release_unfinished(release_unfinished),
      .s_park_valid        (park_valid),
      .s_park_context      (park_context),
      .frame_context       (frame_context),
      .frame_static        (frame_static),
      .frame_first_seq_cnt (frame_first_seq_cnt),
      .context_drop        (context_drop),
      .context_hold        (context_hold),
      .s_sent_valid        (sent_valid),
      .s_sent_context      (sent_context),
      .s_sent_length       (sent_length),
      .s_sent_seq_cnt      (sent_seq_cnt),
      .s_drop_valid        (drop_valid),
      .s_drop_context      (drop_context),
      .s_drop_error        (drop_error),
      .m_end_valid         (end_valid),
      .m_end_ready         (m_end_ready),
      .m_end_frame_only    (m_end_frame_only),
      .m_end_rx_id         (m_end_rx_id),
      .m_end_tag           (m_end_tag),
      .m_end_opcode        (m_end_opcode),
      .m_end_status        (m_end_status),
      .m_end_flags         (m_end_flags),
      .m_end_seq_id        (m_end_seq_id),
      .m_end_first_seq_cnt (m_end_first_seq_cnt),
      .m_end_last_seq_cnt  (m_end_last_seq_cnt),
      .m_end_bytes         (m_end_bytes),
      .m_end_ox_id         (m_end_ox_id),
      .m_end_d_id          (m_end_d_id),
      .m_end_login_slot    (m_end_login_slot),
      .m_retire_valid      (retire_valid),
      .m_retire_context    (retire_context),
      .context_failed      (context_failed),
      .context_sending     (context_sending),
      .context_login_valid (context_login_valid),
      .context_login       (context_login),
      .context_rx_id       (context_rx_id),
      .context_early       (context_early),
      .context_segment     (context_segment),
      .hold_any            (hold_any),
      .started_count       (tx_started_count),
      .busy                (context_busy)
  );

  // ---- Payload fetch -------------------------------------------------------------------
  cfx_tx_fetch #(
      .FRAME_DEPTH(FRAME_DEPTH)
  ) fetch (
      .clk           (clk),
      .rst           (rst),
      .s_frame_valid (frame_valid),
      .s_frame_ready (frame_ready),
      .s_frame_data  (frame_data),
      .m_tr_ar_valid (ar_valid),
      .m_tr_ar_ready (m_tr_ar_ready),
      .m_tr_ar_addr  (m_tr_ar_addr),
      .m_tr_ar_len   (m_tr_ar_len),
      .m_job_valid   (job_valid),
      .m_job_ready   (job_ready),
      .m_job_data    (job_data),
      .m_record_valid(record_valid),
      .m_record_ready(record_ready),
      .m_record_data (record_data),
      .rows_released (rows_released),
      .busy          (fetch_busy)
  );

  cfx_tx_align #(
      .FRAME_DEPTH(FRAME_DEPTH)
  ) align (
      .clk         (clk),
      .rst         (rst),
      .s_job_valid (job_valid),
      .s_job_ready (job_ready),
      .s_job_data  (job_data),
      .m_tr_r_valid(m_tr_r_valid),
      .m_tr_r_ready(m_tr_r_ready),
      .m_tr_r_data (m_tr_r_data),
      .m_tr_r_resp (m_tr_r_resp),
      .m_tr_r_last (m_tr_r_last),
      .row_write   (row_write),
      .row_data    (row_data),
      .m_done_valid(done_valid),
      .m_done_ready(done_ready),
      .m_done_error(done_error),
      .busy        (align_busy)
  );

  cfx_tx_buffer buffer (
      .clk         (clk),
      .rst         (rst),
      .row_write   (row_write),
      .row_data    (row_data),
      .s_read_valid(read_valid),
      .s_read_ready(read_ready),
      .s_read_row  (read_row),
      .m_read_valid(read_data_valid),
      .m_read_data (read_data)
  );

  // ---- Frame builder -------------------------------------------------------------------
  cfx_tx_frame #(
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) frame (
      .clk                (clk),
      .rst                (rst),
      .cfg_port_id        (cfg_port_id),
      .s_record_valid     (record_valid),
      .s_record_ready     (record_ready),
      .s_record_data      (record_data),
      .s_done_valid       (done_valid),
      .s_done_ready       (done_ready),
      .s_done_error       (done_error),
      .reserve_valid      (frame_valid && frame_ready),
      .reserve_length     (frame_data[`CFX_TXD_LENGTH]),
      .row_written        (row_write),
      .frame_context      (frame_context),
      .frame_static       (frame_static),
      .frame_first_seq_cnt(frame_first_seq_cnt),
      .context_drop       (context_drop),
      .context_hold       (context_hold),
      .m_read_valid       (read_valid),
      .m_read_ready       (read_ready),
      .m_read_row         (read_row),
      .s_read_valid       (read_data_valid),
      .s_read_data        (read_data),
      .rows_released      (rows_released),
      .m_sent_valid       (sent_valid),
      .m_sent_context     (sent_context),
      .m_sent_length      (sent_length),
      .m_sent_seq_cnt     (sent_seq_cnt),
      .m_drop_valid       (drop_valid),
      .m_drop_context     (drop_context),
      .m_drop_error       (drop_error),
      .m_tx_valid         (tx_valid),
      .m_tx_ready         (m_tx_ready),
      .m_tx_header        (m_tx_header),
      .m_tx_r_ctl         (m_tx_r_ctl),
      .m_tx_d_id          (m_tx_d_id),
      .m_tx_cs_ctl        (m_tx_cs_ctl),
      .m_tx_s_id          (m_tx_s_id),
      .m_tx_type          (m_tx_type),
      .m_tx_f_ctl         (m_tx_f_ctl),
      .m_tx_seq_id        (m_tx_seq_id),
      .m_tx_df_ctl        (m_tx_df_ctl),
      .m_tx_seq_cnt       (m_tx_seq_cnt),
      .m_tx_ox_id         (m_tx_ox_id),
      .m_tx_rx_id         (m_tx_rx_id),
      .m_tx_parameter     (m_tx_parameter),
      .m_tx_flags         (m_tx_flags),
      .m_tx_sof_initiate  (m_tx_sof_initiate),
      .m_tx_data          (m_tx_data),
      .m_tx_bytes         (m_tx_bytes),
      .m_tx_last          (m_tx_last),
      .busy               (frame_busy)
  );

  // ---- Commands held ---------------------------------------------------------------------
  // Every command taken leaves with its end operation or a refused start.
  reg [6:0] held_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      held_count_reg <= 7'd0;
    end else begin
      held_count_reg <= held_count_reg + {6'd0, s_cmd_valid && s_cmd_ready} -
          {6'd0, m_end_valid && m_end_ready} - {6'd0, refuse_valid};
    end
  end

  // ---- Outputs -------------------------------------------------------------------------
  // No transfer is offered while the unit is in reset.
  assign m_start_valid = start_valid && !rst;
  assign m_end_valid = end_valid && !rst;
  assign m_tr_ar_valid = ar_valid && !rst;
  assign m_tx_valid = tx_valid && !rst;
  assign tx_frame = sent_valid && !rst;
  assign tx_held_count = held_count_reg;
  assign busy = queue_busy || sched_busy || context_busy || fetch_busy || align_busy || frame_busy;

endmodule
