// ============================================================================
// cfx_login_table_checker.sv : login table handshake and port assertions
// ============================================================================
`include "cfx_defs.vh"

module cfx_login_table_checker #(
    parameter int LOGIN_LOG2   = 9,
    parameter int CMD_BUNDLE_W = 1
) (
    input logic                         clk,
    input logic                         rst,
    input logic                         s_op_valid,
    input logic                         s_op_ready,
    input logic [      `CFX_RXOP_W-1:0] s_op_data,
    input logic                         m_op_valid,
    input logic                         m_op_ready,
    input logic [      `CFX_RXOP_W-1:0] m_op_data,
    input logic [       `CFX_LKL_W-1:0] m_op_login,
    input logic                         s_cmd_valid,
    input logic                         s_cmd_ready,
    input logic [     CMD_BUNDLE_W-1:0] s_cmd_bundle,
    input logic                         m_cmd_done,
    input logic [ `CFX_LOGIN_ERR_W-1:0] m_cmd_error,
    input logic                         m_stale_valid,
    input logic                         s_pass_done,
    input logic                         pass_wait,
    input logic                         s_param_rd_valid,
    input logic [      `CFX_SLOT_W-1:0] s_param_rd_slot,
    input logic                         s_seq_inc_valid,
    input logic [      `CFX_SLOT_W-1:0] s_seq_inc_slot,
    input logic                         s_seq_dec_valid,
    input logic [      `CFX_SLOT_W-1:0] s_seq_dec_slot,
    input logic [8*(1<<LOGIN_LOG2)-1:0] seq_counts,
    input logic                         init_done,
    input logic                         init_active,
    input logic                         index_lookup,
    input logic                         compare_lookup,
    input logic                         cmd_index_read,
    input logic                         cmd_index_write,
    input logic                         cmd_login_read,
    input logic                         cmd_login_write,
    input logic                         cam_write,
    input logic                         live_update,
    input logic                         push,
    input logic                         hit,
    input logic                         hit_live,
    input logic                         fifo_ready,
    input logic                         hold
);

  localparam int LOGINS = 1 << LOGIN_LOG2;
  localparam int HOLD_LIMIT = 3;

  // ---- Reset and initialisation ---------------------------------------------
  a_op_ready_idle :
  assert property (@(posedge clk) (rst || !init_done) |-> !s_op_ready);

  a_cmd_ready_idle :
  assert property (@(posedge clk) (rst || !init_done) |-> !s_cmd_ready);

  a_empty_after_reset :
  assert property (@(posedge clk) rst |=> !m_op_valid && !m_cmd_done && !m_stale_valid);

  a_init_once :
  assert property (@(posedge clk) disable iff (rst) init_done |=> init_done);

  // ---- Input streams, as their sources must drive them ----------------------
  a_op_in_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_op_valid && !s_op_ready |=> s_op_valid && $stable(
      s_op_data
  ));

  a_cmd_in_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_cmd_valid && !s_cmd_ready |=> s_cmd_valid && $stable(
      s_cmd_bundle
  ));

  a_param_slot :
  assert property (@(posedge clk) disable iff (rst)
      s_param_rd_valid |-> int'(s_param_rd_slot) < LOGINS);

  // The sequence tracker keeps every counter between 0 and 255.
  logic inc_hit;
  logic dec_hit;
  logic same_slot;

  assign inc_hit   = s_seq_inc_valid && int'(s_seq_inc_slot) < LOGINS;
  assign dec_hit   = s_seq_dec_valid && int'(s_seq_dec_slot) < LOGINS;
  assign same_slot = inc_hit && dec_hit && s_seq_inc_slot == s_seq_dec_slot;

  a_counter_overflow :
  assert property (@(posedge clk) disable iff (rst)
      inc_hit && !same_slot |-> seq_counts[8*s_seq_inc_slot[LOGIN_LOG2-1:0]+:8] != 8'hFF);

  a_counter_underflow :
  assert property (@(posedge clk) disable iff (rst)
      dec_hit && !same_slot |-> seq_counts[8*s_seq_dec_slot[LOGIN_LOG2-1:0]+:8] != 8'h00);

  // ---- Output stream --------------------------------------------------------
  a_op_out_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_op_valid && !m_op_ready |=> m_op_valid && $stable(
      {m_op_data, m_op_login}
  ));

  logic out_lookup;

  assign out_lookup = (m_op_data[`CFX_RXOP_KIND] == `CFX_OP_HEADER) &&
      (m_op_data[`CFX_RXOP_CLASS] == `CFX_CLASS_CONTEXT ||
       m_op_data[`CFX_RXOP_CLASS] == `CFX_CLASS_ABTS);

  a_result_zero :
  assert property (@(posedge clk) disable iff (rst) m_op_valid && !out_lookup |-> m_op_login == '0);

  a_result_form :
  assert property (@(posedge clk) disable iff (rst)
      m_op_valid && out_lookup |-> m_op_login[`CFX_LKL_HIT] ?
          (m_op_login[`CFX_LKL_DROP] == `CFX_DROP_NONE && int'(m_op_login[`CFX_LKL_SLOT]) < LOGINS) :
          (m_op_login == {`CFX_DROP_NO_LOGIN, {(`CFX_LKL_W - `CFX_DROP_W) {1'b0}}}));

  // The index holds exactly the S_IDs of valid slots.
  a_hit_live :
  assert property (@(posedge clk) disable iff (rst) hit |-> hit_live);

  a_push_room :
  assert property (@(posedge clk) disable iff (rst) push |-> fifo_ready);

  // ---- Commands -------------------------------------------------------------
  // A re-login or remove reports done the cycle after its reclaim pass ends,
  // every other command the cycle after it is accepted.
  logic [1:0] cmd_op;
  logic       pass_start;

  assign cmd_op = s_cmd_bundle[CMD_BUNDLE_W-1-:2];
  assign pass_start = s_cmd_valid && s_cmd_ready && live_update &&
      (cmd_op == `CFX_LOGIN_OP_RELOGIN || cmd_op == `CFX_LOGIN_OP_REMOVE);

  a_done :
  assert property (@(posedge clk) disable iff (rst) m_cmd_done == $past(
      (s_cmd_valid && s_cmd_ready && !pass_start) || (pass_wait && s_pass_done)
  ));

  a_pass_wait :
  assert property (@(posedge clk) disable iff (rst) pass_start |=> pass_wait);

  a_one_command :
  assert property (@(posedge clk) disable iff (rst) pass_wait |-> !s_cmd_ready);

  a_error_code :
  assert property (@(posedge clk) disable iff (rst)
      m_cmd_done |-> m_cmd_error <= `CFX_LOGIN_ERR_NOT_VALID);

  a_stale_start :
  assert property (@(posedge clk) disable iff (rst) m_stale_valid |-> pass_wait && !m_cmd_done);

  // State that header passes read changes only with no header pass between
  // the index read and the liveness read.
  a_commit_clear :
  assert property (@(posedge clk) disable iff (rst)
      (live_update || cmd_index_write || cam_write) |->
          !index_lookup && !compare_lookup && s_cmd_valid && s_cmd_ready);

  // ---- RAM ports ------------------------------------------------------------
  a_index_port :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {init_active, index_lookup, cmd_index_read, cmd_index_write}
  ));

  a_login_port :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {s_param_rd_valid, cmd_login_read, cmd_login_write}
  ));

  // ---- Command wait bound ---------------------------------------------------
  // Once the starvation guard holds the record input, the waiting phase runs
  // within HOLD_LIMIT cycles that have no parameter read.
  int hold_cycles;

  always @(posedge clk) begin
    if (rst || !hold) begin
      hold_cycles <= 0;
    end else if (!s_param_rd_valid) begin
      hold_cycles <= hold_cycles + 1;
    end
  end

  a_hold_bound :
  assert property (@(posedge clk) disable iff (rst) hold_cycles <= HOLD_LIMIT);

endmodule
