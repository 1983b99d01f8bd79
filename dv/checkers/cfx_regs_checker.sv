// ============================================================================
// cfx_regs_checker.sv : APB, login command and interrupt assertions
// ============================================================================
`include "cfx_defs.vh"

module cfx_regs_checker (
    input logic        clk,
    input logic        rst,
    input logic [11:0] s_apb_paddr,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [31:0] s_apb_prdata,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic        m_cmd_valid,
    input logic        m_cmd_ready,
    input logic [ 1:0] m_cmd_op,
    input logic [ 8:0] m_cmd_slot,
    input logic [23:0] m_cmd_s_id,
    input logic [63:0] m_cmd_param,
    input logic        s_cmd_done,
    input logic        login_busy,
    input logic [ 3:0] irq_status,
    input logic [ 3:0] irq_mask,
    input logic        irq,
    input logic        busy
);

  int reset_cycles;

  initial reset_cycles = 0;

  always @(posedge clk) begin
    reset_cycles <= rst ? reset_cycles + 1 : 0;
  end

  // ---- APB -------------------------------------------------------------------------
  a_pready_low_in_reset :
  assert property (@(posedge clk) rst && reset_cycles > 0 |-> !s_apb_pready && !irq);

  a_pready_in_access :
  assert property (@(posedge clk) disable iff (rst) s_apb_pready |-> s_apb_psel && s_apb_penable);

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (rst) s_apb_pslverr |-> s_apb_pready);

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (rst)
      s_apb_pslverr && !s_apb_pwrite |-> s_apb_prdata == 32'd0);

  // The manager side holds address and direction through the access.
  logic        setup_reg;
  logic [11:0] address_reg;
  logic        write_reg;

  always @(posedge clk) begin
    setup_reg   <= !rst && s_apb_psel && !(s_apb_penable && s_apb_pready);
    address_reg <= s_apb_paddr;
    write_reg   <= s_apb_pwrite;
  end

  a_apb_held :
  assert property (@(posedge clk) disable iff (rst)
      setup_reg |-> s_apb_psel && s_apb_paddr == address_reg && s_apb_pwrite == write_reg);

  // ---- Login command ------------------------------------------------------------------
  logic        command_held_reg;
  logic [98:0] command_reg;

  always @(posedge clk) begin
    command_held_reg <= !rst && m_cmd_valid && !m_cmd_ready;
    command_reg      <= {m_cmd_op, m_cmd_slot, m_cmd_s_id, m_cmd_param};
  end

  a_command_held :
  assert property (@(posedge clk) disable iff (rst)
      command_held_reg |-> m_cmd_valid && {m_cmd_op, m_cmd_slot, m_cmd_s_id, m_cmd_param} ==
      command_reg);

  a_command_while_busy :
  assert property (@(posedge clk) disable iff (rst) m_cmd_valid |-> login_busy && busy);

  a_done_while_busy :
  assert property (@(posedge clk) disable iff (rst) s_cmd_done |-> login_busy && !m_cmd_valid);

  // ---- Interrupt -----------------------------------------------------------------------
  a_irq_level :
  assert property (@(posedge clk) disable iff (rst) irq == |(irq_status & irq_mask));

  // ---- Coverage --------------------------------------------------------------
  c_login_command_waits :
  cover property (@(posedge clk) disable iff (rst) m_cmd_valid && !m_cmd_ready);

endmodule
