// ============================================================================
// cfx_host_queues_checker.sv : ring requester and command flow assertions
// ============================================================================
`include "cfx_defs.vh"

module cfx_host_queues_checker (
    input logic                   clk,
    input logic                   rst,
    input logic [           63:0] cfg_cmd_base,
    input logic [           63:0] cfg_cpl_base,
    input logic [            3:0] cfg_cpl_size,
    input logic [           14:0] cfg_cpl_consumer,
    input logic                   m_cr_ar_valid,
    input logic                   m_cr_ar_ready,
    input logic [           63:0] m_cr_ar_addr,
    input logic [            7:0] m_cr_ar_len,
    input logic                   m_cr_r_valid,
    input logic                   m_cr_r_ready,
    input logic                   m_cw_aw_valid,
    input logic                   m_cw_aw_ready,
    input logic [           63:0] m_cw_aw_addr,
    input logic [            7:0] m_cw_aw_len,
    input logic                   m_cw_w_valid,
    input logic                   m_cw_w_ready,
    input logic [          255:0] m_cw_w_data,
    input logic [           31:0] m_cw_w_strb,
    input logic                   m_cw_w_last,
    input logic                   m_cw_b_valid,
    input logic                   m_cw_b_ready,
    input logic                   m_load_valid,
    input logic                   m_load_ready,
    input logic [           63:0] m_load_list_addr,
    input logic [           15:0] m_load_count,
    input logic [           12:0] m_load_base,
    input logic                   s_load_done,
    input logic                   m_host_valid,
    input logic                   m_host_ready,
    input logic [            7:0] m_host_opcode,
    input logic [           11:0] m_host_rx_id,
    input logic [           31:0] m_host_tag,
    input logic [`CFX_BUFD_W-1:0] m_host_bufd,
    input logic                   m_send_valid,
    input logic                   m_send_ready,
    input logic [          511:0] m_send_data,
    input logic                   s_event_valid,
    input logic                   s_event_ready,
    input logic [          255:0] s_event_data,
    input logic                   s_uns_reserve_valid,
    input logic                   s_uns_reserve_ready,
    input logic [           12:0] s_uns_reserve_slot,
    input logic                   load_waiting,
    input logic                   command_done,
    input logic [            5:0] tracker_pending,
    input logic                   busy
);

  int reset_cycles;

  initial reset_cycles = 0;

  always @(posedge clk) begin
    reset_cycles <= rst ? reset_cycles + 1 : 0;
  end

  // ---- Held requests -----------------------------------------------------------------
  // Stability is checked against registered copies of each request.
  logic                    ar_held_reg;
  logic                    aw_held_reg;
  logic                    w_held_reg;
  logic                    load_held_reg;
  logic                    host_held_reg;
  logic                    event_held_reg;
  logic                    send_held_reg;
  logic [           511:0] send_reg;
  logic [            63:0] ar_reg;
  logic [            63:0] aw_reg;
  logic [           255:0] w_reg;
  logic [            92:0] load_reg;
  logic [`CFX_BUFD_W+51:0] host_reg;
  logic [           255:0] event_reg;

  always @(posedge clk) begin
    ar_held_reg    <= !rst && m_cr_ar_valid && !m_cr_ar_ready;
    aw_held_reg    <= !rst && m_cw_aw_valid && !m_cw_aw_ready;
    w_held_reg     <= !rst && m_cw_w_valid && !m_cw_w_ready;
    load_held_reg  <= !rst && m_load_valid && !m_load_ready;
    host_held_reg  <= !rst && m_host_valid && !m_host_ready;
    event_held_reg <= !rst && s_event_valid && !s_event_ready;
    send_held_reg  <= !rst && m_send_valid && !m_send_ready;
    send_reg       <= m_send_data;
    ar_reg         <= m_cr_ar_addr;
    aw_reg         <= m_cw_aw_addr;
    w_reg          <= m_cw_w_data;
    load_reg       <= {m_load_list_addr, m_load_count, m_load_base};
    host_reg       <= {m_host_opcode, m_host_rx_id, m_host_tag, m_host_bufd};
    event_reg      <= s_event_data;
  end

  a_ar_held :
  assert property (@(posedge clk) disable iff (rst)
      ar_held_reg |-> m_cr_ar_valid && m_cr_ar_addr == ar_reg);
  a_aw_held :
  assert property (@(posedge clk) disable iff (rst)
      aw_held_reg |-> m_cw_aw_valid && m_cw_aw_addr == aw_reg);
  a_w_held :
  assert property (@(posedge clk) disable iff (rst)
      w_held_reg |-> m_cw_w_valid && m_cw_w_data == w_reg);
  a_load_held :
  assert property (@(posedge clk) disable iff (rst)
      load_held_reg |-> m_load_valid && {m_load_list_addr, m_load_count, m_load_base} == load_reg);
  a_host_held :
  assert property (@(posedge clk) disable iff (rst)
      host_held_reg |-> m_host_valid &&
      {m_host_opcode, m_host_rx_id, m_host_tag, m_host_bufd} == host_reg);
  a_send_held :
  assert property (@(posedge clk) disable iff (rst)
      send_held_reg |-> m_send_valid && m_send_data == send_reg);
  a_send_opcode :
  assert property (@(posedge clk) disable iff (rst)
      m_send_valid |-> m_send_data[7:0] == `CFX_CMD_SEND_SEQUENCE ||
                       m_send_data[7:0] == `CFX_CMD_SEND_FRAME);
  a_event_input_held :
  assert property (@(posedge clk) disable iff (rst)
      event_held_reg |-> s_event_valid && s_event_data == event_reg);

  // ---- Request form ------------------------------------------------------------------
  a_command_read_form :
  assert property (@(posedge clk) disable iff (rst)
      m_cr_ar_valid |-> m_cr_ar_len[0] && m_cr_ar_len <= 8'd15 && m_cr_ar_addr[5:0] == 6'd0);
  a_completion_write_form :
  assert property (@(posedge clk) disable iff (rst)
      m_cw_aw_valid |-> m_cw_aw_len == 8'd0 && m_cw_aw_addr[4:0] == 5'd0);
  a_completion_data_form :
  assert property (@(posedge clk) disable iff (rst)
      m_cw_w_valid |-> m_cw_w_last && m_cw_w_strb == '1);
  a_read_data_taken :
  assert property (@(posedge clk) disable iff (rst) m_cr_r_ready && m_cw_b_ready);
  a_idle_in_reset :
  assert property (@(posedge clk) rst && reset_cycles > 0 |->
      !m_cr_ar_valid && !m_cw_aw_valid && !m_cw_w_valid && !m_load_valid && !m_host_valid &&
      !m_send_valid);

  // ---- Completion ring space ----------------------------------------------------------
  // No entry is written at the slot before the consumer, which would make the
  // ring look empty while full.
  logic [14:0] mask;
  logic [14:0] aw_index;

  always @(*) begin
    for (int i = 0; i < 15; i++) begin
      mask[i] = (i == 0) || (i < int'(cfg_cpl_size));
    end
    aw_index = 15'((m_cw_aw_addr - cfg_cpl_base) >> 5);
  end

  a_completion_not_full :
  assert property (@(posedge clk) disable iff (rst)
      m_cw_aw_valid && m_cw_aw_ready |-> ((aw_index + 15'd1) & mask) != (cfg_cpl_consumer & mask));

  // ---- Command flow ----------------------------------------------------------------------
  a_load_done_expected :
  assert property (@(posedge clk) disable iff (rst) s_load_done |-> load_waiting);
  a_tracker_completion_expected :
  assert property (@(posedge clk) disable iff (rst) command_done |-> tracker_pending != 0);
  a_busy :
  assert property (@(posedge clk) disable iff (rst)
      m_cr_ar_valid || m_cw_aw_valid || m_cw_w_valid || m_load_valid || m_host_valid ||
      m_send_valid |-> busy);

  // Unused here, carried for the binding
  wire unused_checker = &{1'b0, cfg_cmd_base, s_uns_reserve_valid, s_uns_reserve_ready,
                          s_uns_reserve_slot, m_cr_r_valid, m_cw_b_valid};

endmodule
