// ============================================================================
// cfx_tx_checker.sv : transmit sequencer handshake and buffer assertions
// ============================================================================
`include "cfx_defs.vh"

module cfx_tx_checker (
    input logic clk,
    input logic rst,

    // ---- Ports ---------------------------------------------------------------
    input logic         s_cmd_valid,
    input logic         s_cmd_ready,
    input logic [511:0] s_cmd_data,
    input logic         m_start_valid,
    input logic         m_start_ready,
    input logic [  3:0] m_start_slot,
    input logic [ 11:0] m_start_rx_id,
    input logic [ 31:0] m_start_tag,
    input logic         s_started_valid,
    input logic         m_end_valid,
    input logic         m_end_ready,
    input logic [ 31:0] m_end_tag,
    input logic [  7:0] m_end_status,
    input logic [ 31:0] m_end_bytes,
    input logic [ 15:0] m_end_last_seq_cnt,
    input logic         m_tr_ar_valid,
    input logic         m_tr_ar_ready,
    input logic [ 63:0] m_tr_ar_addr,
    input logic [  7:0] m_tr_ar_len,
    input logic         m_tr_r_valid,
    input logic         m_tr_r_ready,
    input logic         m_tx_valid,
    input logic         m_tx_ready,
    input logic         m_tx_header,
    input logic [255:0] m_tx_data,
    input logic [ 15:0] m_tx_seq_cnt,
    input logic [ 23:0] m_tx_f_ctl,
    input logic [ 31:0] m_tx_parameter,
    input logic [  5:0] m_tx_bytes,
    input logic         m_tx_last,
    input logic         tx_frame,
    input logic [  4:0] tx_active_count,
    input logic [  5:0] tx_waiting_count,
    input logic         busy,

    // ---- Observation points --------------------------------------------------
    input logic       frame_valid,
    input logic       frame_ready,
    input logic       dispatch_valid,
    input logic       dispatch_ready,
    input logic       retire_valid,
    input logic       row_write,
    input logic       read_valid,
    input logic       read_ready,
    input logic       record_valid,
    input logic       done_valid,
    input logic [5:0] rows_released,
    input logic [8:0] free_rows,
    input logic [8:0] rows_ready,
    input logic [8:0] rows_reading,
    input logic [5:0] rows_left,
    input logic       lead_armed,
    input logic       lead_wait,

    // ---- Sequence contexts ---------------------------------------------------
    input logic [  47:0] context_used,
    input logic [  47:0] context_started,
    input logic [7151:0] context_static,
    input logic [ 575:0] context_rx_id,
    input logic          end_in_flight
);

  localparam int ROWS = 256;
  localparam int CONTEXTS = 48;
  localparam int RX_ID_W = 12;
  localparam int STATIC_W = 149;

  logic [47:0] context_frame_only;

  always_comb begin
    for (int k = 0; k < CONTEXTS; k++)
    context_frame_only[k] = context_static[k*STATIC_W+STATIC_W-1];
  end

  // two started sequence contexts of one exchange
  function automatic logic exchange_twice(logic [47:0] used, logic [47:0] frame_only,
                                          logic [575:0] rx_id);
    for (int k = 0; k < CONTEXTS; k++) begin
      for (int l = k + 1; l < CONTEXTS; l++) begin
        if (used[k] && used[l] && !frame_only[k] && !frame_only[l] &&
            rx_id[k*RX_ID_W+:RX_ID_W] == rx_id[l*RX_ID_W+:RX_ID_W])
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ---- Reset -----------------------------------------------------------------
  a_idle_in_reset :
  assert property (@(posedge clk) rst |->
      !m_tx_valid && !m_tr_ar_valid && !m_start_valid && !m_end_valid && !s_cmd_ready &&
      !m_tr_r_ready && !tx_frame);

  // ---- Valid held until taken --------------------------------------------------
  a_tx_held :
  assert property (@(posedge clk) disable iff (rst) m_tx_valid && !m_tx_ready |=>
      m_tx_valid && $stable(
      m_tx_header
  ) && $stable(
      m_tx_data
  ) && $stable(
      m_tx_bytes
  ) && $stable(
      m_tx_last
  ) && $stable(
      m_tx_seq_cnt
  ) && $stable(
      m_tx_f_ctl
  ) && $stable(
      m_tx_parameter
  ));

  a_ar_held :
  assert property (@(posedge clk) disable iff (rst) m_tr_ar_valid && !m_tr_ar_ready |=>
      m_tr_ar_valid && $stable(
      m_tr_ar_addr
  ) && $stable(
      m_tr_ar_len
  ));

  a_start_held :
  assert property (@(posedge clk) disable iff (rst) m_start_valid && !m_start_ready |=>
      m_start_valid && $stable(
      m_start_slot
  ) && $stable(
      m_start_rx_id
  ) && $stable(
      m_start_tag
  ));

  a_end_held :
  assert property (@(posedge clk) disable iff (rst) m_end_valid && !m_end_ready |=>
      m_end_valid && $stable(
      m_end_tag
  ) && $stable(
      m_end_status
  ) && $stable(
      m_end_bytes
  ) && $stable(
      m_end_last_seq_cnt
  ));

  // ---- Read bursts ---------------------------------------------------------------
  a_burst_rules :
  assert property (@(posedge clk) disable iff (rst) m_tr_ar_valid |->
      m_tr_ar_addr[4:0] == 5'd0 && m_tr_ar_len < 8'd16 &&
      ({1'b0, m_tr_ar_addr[11:5]} + {1'b0, m_tr_ar_len[6:0]}) < 8'd128);

  a_read_data_taken :
  assert property (@(posedge clk) disable iff (rst) m_tr_r_ready);

  // ---- Transfers -----------------------------------------------------------------
  a_payload_bytes :
  assert property (@(posedge clk) disable iff (rst) m_tx_valid && !m_tx_header |->
      (m_tx_last ? (m_tx_bytes != 6'd0 && m_tx_bytes <= 6'd32 && m_tx_bytes[1:0] == 2'd0) :
                   m_tx_bytes == 6'd32));

  a_frame_pulse :
  assert property (@(posedge clk) disable iff (rst) m_tx_valid && m_tx_ready && m_tx_last |=>
      tx_frame);

  // ---- Counts --------------------------------------------------------------------
  a_active_bound :
  assert property (@(posedge clk) disable iff (rst) tx_active_count <= 5'd16);

  a_waiting_bound :
  assert property (@(posedge clk) disable iff (rst) tx_waiting_count <= 6'd32);

  a_held_bound :
  assert property (@(posedge clk) disable iff (rst)
      {1'b0, tx_active_count} + tx_waiting_count <= 7'd32 + 7'd16);

  a_active_within_contexts :
  assert property (@(posedge clk) disable iff (rst) int'(tx_active_count) <= $countones(
      context_used
  ));

  // ---- Sequence contexts ---------------------------------------------------------
  a_one_sequence_per_exchange :
  assert property (@(posedge clk) disable iff (rst) !exchange_twice(
      context_started, context_frame_only, context_rx_id
  ));

  a_end_after_last_frame :
  assert property (@(posedge clk) disable iff (rst) m_end_valid |-> !end_in_flight);

  // ---- Payload buffer ------------------------------------------------------------
  a_rows_bound :
  assert property (@(posedge clk) disable iff (rst) int'(free_rows) <= ROWS);

  a_rows_release :
  assert property (@(posedge clk) disable iff (rst)
      rows_released != 6'd0 |-> int'(free_rows) + int'(rows_released) <= ROWS);

  // Every row is free, reserved and not yet written, written ahead of its
  // frame's dispatch, or dispatched and not yet read.
  a_rows_accounted :
  assert property (@(posedge clk) disable iff (rst)
      int'(free_rows) + int'(rows_ready) + int'(rows_reading) + int'(rows_left) == ROWS);

  a_read_after_write_turn :
  assert property (@(posedge clk) disable iff (rst) row_write |-> !(read_valid && read_ready));

  a_done_with_record :
  assert property (@(posedge clk) disable iff (rst) done_valid |-> record_valid);

  // ---- Activity ------------------------------------------------------------------
  a_busy_with_work :
  assert property (@(posedge clk) disable iff (rst)
      m_tx_valid || m_tr_ar_valid || m_start_valid || m_end_valid || dispatch_valid ||
      frame_valid || record_valid |-> busy);

  // ---- Coverage ------------------------------------------------------------------
  c_tx_stall :
  cover property (@(posedge clk) disable iff (rst) m_tx_valid && !m_tx_ready);

  c_all_slots :
  cover property (@(posedge clk) disable iff (rst) tx_active_count == 5'd16 && tx_waiting_count != 0);

  c_all_contexts :
  cover property (@(posedge clk) disable iff (rst) &context_used && tx_active_count < 5'd16);

  c_read_error_end :
  cover property (@(posedge clk) disable iff (rst) m_end_valid && m_end_status == 8'd1);

  c_stopped_end :
  cover property (@(posedge clk) disable iff (rst) m_end_valid && m_end_status == 8'd2);

  c_lead_wait :
  cover property (@(posedge clk) disable iff (rst) record_valid && done_valid && lead_wait);

  c_lead_none_left :
  cover property (@(posedge clk) disable iff (rst)
      record_valid && done_valid && lead_armed && !lead_wait && rows_reading == 9'd0);

  c_queue_full :
  cover property (@(posedge clk) disable iff (rst) s_cmd_valid && !s_cmd_ready && !rst);

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ports = &{1'b0, s_cmd_data, s_started_valid, m_tr_r_valid, dispatch_ready, frame_ready,
                        retire_valid};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
