// ============================================================================
// cfx_seq_tracker_checker.sv : sequence tracker handshake and order assertions
// ============================================================================
`include "cfx_defs.vh"
`include "cfx_tracker_defs.vh"

module cfx_seq_tracker_checker #(
    parameter int EXCH_LOG2  = 12,
    parameter int LOGIN_LOG2 = 9
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   s_op_valid,
    input logic                   s_op_ready,
    input logic [`CFX_RXOP_W-1:0] s_op_data,
    input logic                   s_host_valid,
    input logic                   s_host_ready,
    input logic                   m_plop_valid,
    input logic                   m_plop_ready,
    input logic [`CFX_PLOP_W-1:0] m_plop_data,
    input logic                   m_drop_valid,
    input logic                   m_accept_valid,
    input logic                   m_commit_valid,
    input logic                   m_delete_valid,
    input logic                   m_free_valid,
    input logic                   m_seq_inc_valid,
    input logic                   m_seq_dec_valid,
    input logic                   m_uns_reserve_valid,
    input logic                   m_param_rd_valid,
    input logic                   init_done,
    input logic                   s_check_valid,
    input logic                   s_check_ready,
    input logic                   s_term_valid,
    input logic                   s_term_ready,
    input logic                   m_arm_valid,
    input logic                   m_arm_ready,
    input logic                   m_arm_set,
    input logic [ `CFX_SSB_W-1:0] m_arm_ssb,
    input logic [            5:0] m_arm_slot,
    input logic                   m_map_valid,
    input logic                   m_map_ready,
    input logic                   m_map_set,
    input logic [ `CFX_ESB_W-1:0] m_map_esb,
    input logic [`CFX_SLOT_W-1:0] m_map_slot,
    input logic [            2:0] monitor_valid,
    input logic [            5:0] monitor_ram,
    input logic [            2:0] monitor_write,
    // decision stage
    input logic                   advance,
    input logic                   d_valid_reg,
    input logic [ `CFX_OPR_W-1:0] d_op_reg,
    input logic [`CFX_PLAN_W-1:0] held_plan_reg,
    input logic                   free_pop,
    input logic                   dec_esb_we,
    input logic                   dec_ssb_we,
    input logic                   dec_inc_valid,
    input logic [            1:0] dec_dec_count,
    input logic [            1:0] dec_push_count,
    input logic                   s_start_valid,
    input logic                   s_start_ready,
    input logic                   s_end_valid,
    input logic                   s_end_ready,
    input logic                   m_started_valid,
    input logic                   m_stop_valid
);

  // ---- Reset and initialisation ------------------------------------------------
  a_idle_in_reset :
  assert property (@(posedge clk) rst |-> !s_op_ready && !s_host_ready && !s_check_ready
      && !s_term_ready);

  a_no_output_in_reset :
  assert property (@(posedge clk) rst |=> !m_plop_valid && !m_drop_valid && !m_accept_valid
      && !m_commit_valid && !m_delete_valid && !m_free_valid && !m_seq_inc_valid
      && !m_seq_dec_valid && !m_uns_reserve_valid && !m_arm_valid && !m_map_valid);

  a_ready_after_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !s_op_ready && !s_host_ready);

  // ---- Placement record stream --------------------------------------------------
  a_plop_held :
  assert property (@(posedge clk) disable iff (rst)
      m_plop_valid && !m_plop_ready |=> m_plop_valid && $stable(
      m_plop_data
  ));

  a_plop_kind :
  assert property (@(posedge clk) disable iff (rst)
      m_plop_valid |-> m_plop_data[`CFX_PLOP_KIND] != 2'd3);

  // FRAME and VERDICT alternate on the stream
  logic frame_open_reg;
  always @(posedge clk) begin
    if (rst) frame_open_reg <= 1'b0;
    else if (m_plop_valid && m_plop_ready) begin
      if (m_plop_data[`CFX_PLOP_KIND] == `CFX_PL_FRAME) frame_open_reg <= 1'b1;
      if (m_plop_data[`CFX_PLOP_KIND] == `CFX_PL_VERDICT) frame_open_reg <= 1'b0;
    end
  end

  a_frame_verdict_order :
  assert property (@(posedge clk) disable iff (rst)
      m_plop_valid && m_plop_data[`CFX_PLOP_KIND] == `CFX_PL_FRAME |-> !frame_open_reg);

  a_verdict_after_frame :
  assert property (@(posedge clk) disable iff (rst)
      m_plop_valid && m_plop_data[`CFX_PLOP_KIND] == `CFX_PL_VERDICT |-> frame_open_reg);

  // ---- Wheel and login map requests -----------------------------------------------------
  a_arm_held :
  assert property (@(posedge clk) disable iff (rst)
      m_arm_valid && !m_arm_ready |=> m_arm_valid && $stable(
      {m_arm_set, m_arm_ssb, m_arm_slot}
  ));

  a_map_held :
  assert property (@(posedge clk) disable iff (rst)
      m_map_valid && !m_map_ready |=> m_map_valid && $stable(
      {m_map_set, m_map_esb, m_map_slot}
  ));

  a_check_after_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !s_check_ready && !s_term_ready);

  // ---- Frame outcomes ---------------------------------------------------------------
  a_one_outcome :
  assert property (@(posedge clk) disable iff (rst) !(m_drop_valid && m_accept_valid));

  // ---- Context accesses ----------------------------------------------------------------
  // lane i reports RAM i (0 ESB, 1 SSB, 2 login); the login RAM is only read
  a_monitor_ram :
  assert property (@(posedge clk) disable iff (rst)
      monitor_ram == 6'b10_01_00 && !monitor_write[2]);

  a_login_read_monitored :
  assert property (@(posedge clk) disable iff (rst) m_param_rd_valid == monitor_valid[2]);

  // ---- Parked opening ----------------------------------------------------------------
  logic d_end_pass;
  assign d_end_pass = d_valid_reg && advance && d_op_reg[`CFX_OPR_KIND] == `CFX_TOP_RX_END;

  // a parked sequence keeps the ended one's SSB and its place in the login count
  a_park_keeps_ssb :
  assert property (@(posedge clk) disable iff (rst)
      d_end_pass && held_plan_reg[`CFX_PLAN_PARK] |-> !free_pop && dec_push_count == 2'd0 &&
      !dec_inc_valid && dec_dec_count == 2'd0 && !dec_ssb_we);

  // the SSB row of a parked sequence is written only with the ESB that clears the park
  a_unpark_with_esb :
  assert property (@(posedge clk) disable iff (rst)
      d_end_pass && held_plan_reg[`CFX_PLAN_PARKED] && dec_ssb_we |-> dec_esb_we);

  // ---- Transmit operations -----------------------------------------------------------
  a_transmit_idle_in_reset :
  assert property (@(posedge clk) rst |-> !s_start_ready && !s_end_ready);

  a_transmit_after_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !s_start_ready && !s_end_ready);

  a_transmit_no_answer_in_reset :
  assert property (@(posedge clk) rst |=> !m_started_valid && !m_stop_valid);

  a_transmit_ready_with_valid :
  assert property (@(posedge clk) disable iff (rst)
      (!s_start_ready || s_start_valid) && (!s_end_ready || s_end_valid) &&
      !(s_start_ready && s_end_ready));

  // An end goes before a waiting start.
  a_transmit_end_first :
  assert property (@(posedge clk) disable iff (rst) s_start_ready |-> !s_end_valid);

  // Exactly one answer per start: a start is answered as it leaves D, so at
  // most E, S, D and the answer register hold starts not yet answered.
  int starts_open;

  always @(posedge clk) begin
    if (rst) starts_open <= 0;
    else starts_open <= starts_open + int'(s_start_valid && s_start_ready) - int'(m_started_valid);
  end

  a_transmit_answer_expected :
  assert property (@(posedge clk) disable iff (rst) m_started_valid |-> starts_open > 0);

  a_transmit_answers_bounded :
  assert property (@(posedge clk) disable iff (rst) starts_open <= 4);

endmodule
