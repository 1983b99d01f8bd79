// ============================================================================
// cfx_fifo_checker.sv : FIFO handshake, count and order assertions
// ============================================================================

module cfx_fifo_checker #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 8
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   s_valid,
    input logic                   s_ready,
    input logic [      WIDTH-1:0] s_data,
    input logic                   m_valid,
    input logic                   m_ready,
    input logic [      WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH):0] count
);

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // ---- Build parameters ------------------------------------------------------
  initial begin
    assert (DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "cfx_fifo DEPTH %0d is not a power of two of at least 2", DEPTH);
  end

  // ---- Reset -----------------------------------------------------------------
  property p_empty_after_reset;
    @(posedge clk) rst |=> (count == 0) && !m_valid && s_ready;
  endproperty
  a_empty_after_reset :
  assert property (p_empty_after_reset);

  // ---- Count -----------------------------------------------------------------
  a_count_bound :
  assert property (@(posedge clk) disable iff (rst) int'(count) <= DEPTH);

  a_full :
  assert property (@(posedge clk) disable iff (rst) s_ready == (int'(count) < DEPTH));

  a_empty :
  assert property (@(posedge clk) disable iff (rst) m_valid == (count != 0));

  // ---- Previous cycle --------------------------------------------------------
  logic                   stepped_reg;
  logic [$clog2(DEPTH):0] count_last_reg;
  logic                   push_last_reg;
  logic                   pop_last_reg;
  logic                   held_last_reg;
  logic [      WIDTH-1:0] m_data_last_reg;

  always @(posedge clk) begin
    stepped_reg     <= !rst;
    count_last_reg  <= count;
    push_last_reg   <= push;
    pop_last_reg    <= pop;
    held_last_reg   <= m_valid && !m_ready;
    m_data_last_reg <= m_data;
  end

  a_count_step :
  assert property (@(posedge clk) disable iff (rst)
      stepped_reg |-> int'(count) == int'(count_last_reg) + int'(push_last_reg) - int'(pop_last_reg));

  // ---- Output stability ------------------------------------------------------
  a_hold :
  assert property (@(posedge clk) disable iff (rst)
      stepped_reg && held_last_reg |-> m_valid && m_data == m_data_last_reg);

  // ---- Order -----------------------------------------------------------------
  logic [WIDTH-1:0] expected      [$];
  logic [WIDTH-1:0] expected_head;
  int               expected_size;

  always @(posedge clk) begin
    if (rst) begin
      expected.delete();
    end else begin
      if (pop && expected.size() != 0) begin
        void'(expected.pop_front());
      end
      if (push) begin
        expected.push_back(s_data);
      end
    end
    expected_size <= expected.size();
    expected_head <= (expected.size() != 0) ? expected[0] : '0;
  end

  a_order :
  assert property (@(posedge clk) disable iff (rst)
      pop |-> stepped_reg && expected_size != 0 && m_data == expected_head)
  else $error("cfx_fifo popped %h, expected %h", m_data, expected_head);

  a_model_count :
  assert property (@(posedge clk) disable iff (rst) stepped_reg |-> int'(count) == expected_size);

  // ---- Coverage --------------------------------------------------------------
  c_fifo_full :
  cover property (@(posedge clk) disable iff (rst) s_valid && !s_ready);

endmodule
