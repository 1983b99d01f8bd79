// ============================================================================
// tb_cfx_seq_tracker.sv : sequence tracker unit testbench
// ============================================================================
`include "cfx_defs.vh"
`include "cfx_tracker_defs.vh"

// Expected values are written as plain integers and compared with record
// fields, so width warnings are off for the testbench.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// Models keep their state in blocking assignments inside clocked processes.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */

module tb_cfx_seq_tracker
  import cfx_ref_pkg::*;
#(
    parameter int EXCH_LOG2   = 8,
    parameter int LOGIN_LOG2  = 4,
    parameter int MAX_PAYLOAD = 2112
);

  localparam int EXCHANGES = 1 << EXCH_LOG2;
  localparam int LOGINS = 1 << LOGIN_LOG2;
  localparam int SEQUENCES = (EXCHANGES / 4 < 64) ? 64 : EXCHANGES / 4;
  localparam int WATCHDOG = 3_000_000;

  logic                           clk;
  logic                           rst;
  int                             cycle;
  int                             errors;
  int                             checks;
  string                          test_name;

  // ---- DUT ports ---------------------------------------------------------------
  logic                           s_op_valid;
  logic                           s_op_ready;
  logic  [       `CFX_RXOP_W-1:0] s_op_data;
  logic  [        `CFX_LKL_W-1:0] s_op_login;
  logic  [        `CFX_XLU_W-1:0] s_op_lookup;
  logic  [            LOGINS-1:0] live_valid;
  logic  [          4*LOGINS-1:0] live_gen;
  logic                           m_param_rd_valid;
  logic  [       `CFX_SLOT_W-1:0] m_param_rd_slot;
  logic  [`CFX_LOGIN_PARAM_W-1:0] s_param_rd_data;
  logic                           m_seq_inc_valid;
  logic  [       `CFX_SLOT_W-1:0] m_seq_inc_slot;
  logic  [        `CFX_GEN_W-1:0] m_seq_inc_gen;
  logic                           m_seq_dec_valid;
  logic  [       `CFX_SLOT_W-1:0] m_seq_dec_slot;
  logic  [        `CFX_GEN_W-1:0] m_seq_dec_gen;
  logic                           m_seq_query_valid;
  logic  [       `CFX_SLOT_W-1:0] m_seq_query_slot;
  logic  [                   7:0] s_seq_query_count;
  logic                           m_commit_valid;
  logic                           m_commit_keep;
  logic                           m_delete_valid;
  logic  [        `CFX_ESB_W-1:0] m_delete_esb;
  logic  [    `CFX_TAG_SET_W-1:0] m_delete_set;
  logic  [                   3:0] m_delete_way;
  logic                           m_delete_in_cam;
  logic                           m_free_valid;
  logic  [        `CFX_ESB_W-1:0] m_free_esb;
  logic                           s_host_valid;
  logic                           s_host_ready;
  logic  [ `CFX_CMD_OPCODE_W-1:0] s_host_opcode;
  logic  [        `CFX_ESB_W-1:0] s_host_rx_id;
  logic  [                  31:0] s_host_tag;
  logic  [       `CFX_BUFD_W-1:0] s_host_bufd;
  logic                           m_uns_reserve_valid;
  logic                           s_uns_reserve_ready;
  logic  [                  12:0] s_uns_slot;
  logic                           m_plop_valid;
  logic                           m_plop_ready;
  logic  [       `CFX_PLOP_W-1:0] m_plop_data;
  logic                           m_drop_valid;
  logic  [       `CFX_DROP_W-1:0] m_drop_reason;
  logic                           m_accept_valid;  logic  [                  15:0] timer_now;
  logic                           s_check_valid;
  logic                           s_check_ready;
  logic  [        `CFX_SSB_W-1:0] s_check_ssb;
  logic  [                   5:0] s_check_slot;
  logic                           m_arm_valid;
  logic                           m_arm_ready;
  logic                           m_arm_set;
  logic  [        `CFX_SSB_W-1:0] m_arm_ssb;
  logic  [                   5:0] m_arm_slot;
  logic                           s_term_valid;
  logic                           s_term_ready;
  logic  [        `CFX_ESB_W-1:0] s_term_esb;
  logic                           m_map_valid;
  logic                           m_map_ready;
  logic  [        `CFX_ESB_W-1:0] m_map_esb;
  logic  [       `CFX_SLOT_W-1:0] m_map_slot;
  logic                           m_map_set;
  logic                           s_start_valid;
  logic                           s_start_ready;
  logic  [                   3:0] s_start_slot;
  logic  [        `CFX_ESB_W-1:0] s_start_rx_id;
  logic  [                  31:0] s_start_tag;
  logic                           m_started_valid;
  logic  [                   3:0] m_started_slot;
  logic                           m_started_ok;
  logic  [                   7:0] m_started_seq_id;
  logic  [                  15:0] m_started_seq_cnt;
  logic  [                  15:0] m_started_ox_id;
  logic  [                  23:0] m_started_d_id;
  logic  [                  11:0] m_started_frame_size;
  logic  [       `CFX_SLOT_W-1:0] m_started_login_slot;
  logic  [                   7:0] m_started_concurrent;
  logic                           m_stop_valid;
  logic  [        `CFX_ESB_W-1:0] m_stop_rx_id;
  logic  [                   7:0] m_stop_seq_id;
  logic                           s_end_valid;
  logic                           s_end_ready;
  logic                           s_end_frame_only;
  logic  [                  15:0] s_end_rx_id;
  logic  [                  31:0] s_end_tag;
  logic  [                   7:0] s_end_opcode;
  logic  [                   7:0] s_end_status;
  logic  [                   3:0] s_end_flags;
  logic  [                   7:0] s_end_seq_id;
  logic  [                  15:0] s_end_first_seq_cnt;
  logic  [                  15:0] s_end_last_seq_cnt;
  logic  [                  31:0] s_end_bytes;
  logic  [                  15:0] s_end_ox_id;
  logic  [                  23:0] s_end_d_id;
  logic  [       `CFX_SLOT_W-1:0] s_end_login_slot;
  logic  [ `CFX_TX_END_SLOTS-1:0] m_tx_end_valid;
  logic  [ `CFX_TX_END_ESB_W-1:0] m_tx_end_esb;
  logic  [ `CFX_TX_END_SET_W-1:0] m_tx_end_set;
  logic                           s_meet_ahead = 1'b0;
logic                           busy;
  logic                           init_done;

  cfx_seq_tracker #(
      .EXCH_LOG2  (EXCH_LOG2),
      .LOGIN_LOG2 (LOGIN_LOG2),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .s_op_valid         (s_op_valid),
      .s_op_ready         (s_op_ready),
      .s_op_data          (s_op_data),
      .s_op_login         (s_op_login),
      .s_op_lookup        (s_op_lookup),
      .live_valid         (live_valid),
      .live_gen           (live_gen),
      .m_param_rd_valid   (m_param_rd_valid),
      .m_param_rd_slot    (m_param_rd_slot),
      .s_param_rd_data    (s_param_rd_data),
      .m_seq_inc_valid    (m_seq_inc_valid),
      .m_seq_inc_slot     (m_seq_inc_slot),
      .m_seq_inc_gen      (m_seq_inc_gen),
      .m_seq_dec_valid    (m_seq_dec_valid),
      .m_seq_dec_slot     (m_seq_dec_slot),
      .m_seq_dec_gen      (m_seq_dec_gen),
      .m_seq_query_valid  (m_seq_query_valid),
      .m_seq_query_slot   (m_seq_query_slot),
      .s_seq_query_count  (s_seq_query_count),
      .m_commit_valid     (m_commit_valid),
      .m_commit_keep      (m_commit_keep),
      .m_delete_valid     (m_delete_valid),
      .m_delete_esb       (m_delete_esb),
      .m_delete_set       (m_delete_set),
      .m_delete_way       (m_delete_way),
      .m_delete_in_cam    (m_delete_in_cam),
      .m_free_valid       (m_free_valid),
      .m_free_esb         (m_free_esb),
      .m_end_valid        (),
      .m_end_frame        (),
      .m_update_ready     (1'b1),
      .m_close_ahead      (),
      .m_tx_end_valid     (m_tx_end_valid),
      .m_tx_end_esb       (m_tx_end_esb),
      .m_tx_end_set       (m_tx_end_set),
      .m_arm_now          (),
      .s_meet_ahead       (s_meet_ahead),
      .s_host_valid       (s_host_valid),
      .s_host_ready       (s_host_ready),
      .s_host_opcode      (s_host_opcode),
      .s_host_rx_id       (s_host_rx_id),
      .s_host_tag         (s_host_tag),
      .s_host_bufd        (s_host_bufd),
      .m_uns_reserve_valid(m_uns_reserve_valid),
      .s_uns_reserve_ready(s_uns_reserve_ready),
      .s_uns_slot         (s_uns_slot),
      .m_plop_valid       (m_plop_valid),
      .m_plop_ready       (m_plop_ready),
      .m_plop_data        (m_plop_data),
      .m_drop_valid       (m_drop_valid),
      .m_drop_reason      (m_drop_reason),
      .m_accept_valid     (m_accept_valid),      .timer_now          (timer_now),
      .s_check_valid      (s_check_valid),
      .s_check_ready      (s_check_ready),
      .s_check_ssb        (s_check_ssb),
      .s_check_slot       (s_check_slot),
      .m_arm_valid        (m_arm_valid),
      .m_arm_ready        (m_arm_ready),
      .m_arm_set          (m_arm_set),
      .m_arm_ssb          (m_arm_ssb),
      .m_arm_slot         (m_arm_slot),
      .s_term_valid       (s_term_valid),
      .s_term_ready       (s_term_ready),
      .s_term_esb         (s_term_esb),
      .m_map_valid        (m_map_valid),
      .m_map_ready        (m_map_ready),
      .m_map_esb          (m_map_esb),
      .m_map_slot         (m_map_slot),
      .m_map_set          (m_map_set),
      .s_start_valid      (s_start_valid),
      .s_start_ready      (s_start_ready),
      .s_start_slot       (s_start_slot),
      .s_start_rx_id      (s_start_rx_id),
      .s_start_tag        (s_start_tag),
      .m_started_valid    (m_started_valid),
      .m_started_slot     (m_started_slot),
      .m_started_ok       (m_started_ok),
      .m_started_seq_id   (m_started_seq_id),
      .m_started_seq_cnt  (m_started_seq_cnt),
      .m_started_ox_id    (m_started_ox_id),
      .m_started_d_id     (m_started_d_id),
      .m_started_frame_size(m_started_frame_size),
      .m_started_login_slot(m_started_login_slot),
      .m_started_concurrent(m_started_concurrent),
      .m_stop_valid       (m_stop_valid),
      .m_stop_rx_id       (m_stop_rx_id),
      .m_stop_seq_id      (m_stop_seq_id),
      .s_end_valid        (s_end_valid),
      .s_end_ready        (s_end_ready),
      .s_end_frame_only   (s_end_frame_only),
      .s_end_rx_id        (s_end_rx_id),
      .s_end_tag          (s_end_tag),
      .s_end_opcode       (s_end_opcode),
      .s_end_status       (s_end_status),
      .s_end_flags        (s_end_flags),
      .s_end_seq_id       (s_end_seq_id),
      .s_end_first_seq_cnt(s_end_first_seq_cnt),
      .s_end_last_seq_cnt (s_end_last_seq_cnt),
      .s_end_bytes        (s_end_bytes),
      .s_end_ox_id        (s_end_ox_id),
      .s_end_d_id         (s_end_d_id),
      .s_end_login_slot   (s_end_login_slot),
.busy               (busy),
      .init_done          (init_done)
  );

  bind cfx_seq_tracker cfx_seq_tracker_checker #(
      .EXCH_LOG2 (EXCH_LOG2),
      .LOGIN_LOG2(LOGIN_LOG2)
  ) checker_inst (.*);

  bind cfx_tracker_free_list cfx_tracker_free_list_checker #(.DEPTH(DEPTH)) free_list_checker (.*);

  // ---- Clock, reset and watchdog -------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_cfx_seq_tracker: watchdog at cycle %0d in %s", cycle, test_name);
      $finish;
    end
  end  // The tick follows the cycle count unless a test sets the time itself.
  bit          manual_time;
  logic [15:0] manual_now;

  assign timer_now = manual_time ? manual_now : cycle[15:0];
function automatic void fail(string message);
    errors++;
    if (errors < 40) $display("ERROR [%s] cycle %0d: %s", test_name, cycle, message);
  endfunction

  `include "tracker_env.svh"
  `include "tracker_tests.svh"
  `include "tracker_park_tests.svh"
  `include "tracker_tx_tests.svh"
  `include "tracker_report_tests.svh"
  `include "tracker_seqcnt_tests.svh"

endmodule
