// ============================================================================
// cfx_fifo_formal.sv : FIFO proof wrapper
// ============================================================================

module cfx_fifo_formal #(
    parameter DEPTH = 4,
    parameter WIDTH = 2
) (
    input wire             clk,
    input wire             rst,
    input wire             s_valid,
    input wire [WIDTH-1:0] s_data,
    input wire             m_ready
);

  localparam POINTER_W = $clog2(DEPTH);
  localparam COUNT_W = POINTER_W + 1;

  wire               s_ready;
  wire               m_valid;
  wire [  WIDTH-1:0] m_data;
  wire [COUNT_W-1:0] count;

  cfx_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // ---- Reset -----------------------------------------------------------------
  reg  stepped_reg = 1'b0;

  always @(posedge clk) begin
    stepped_reg <= 1'b1;
  end

  always @(*) begin
    if (!stepped_reg) assume (rst);
  end

  // ---- Reference queue -------------------------------------------------------
  // Entry 0 is the oldest. Entries at and above the count are don't-care.
  reg     [  WIDTH-1:0] model_reg       [0:DEPTH-1];
  reg     [COUNT_W-1:0] model_count_reg;
  integer               i;

  always @(posedge clk) begin
    if (rst) begin
      model_count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (pop) begin
        for (i = 0; i < DEPTH - 1; i = i + 1) model_reg[i] <= model_reg[i+1];
      end
      if (push) begin
        model_reg[model_count_reg-pop] <= s_data;
      end
      model_count_reg <= model_count_reg + push - pop;
    end
  end

  // ---- Properties ------------------------------------------------------------
  always @(posedge clk) begin
    if (stepped_reg && !$past(rst) && !rst) begin
      // count follows the transfers, so nothing is lost or duplicated
      a_count_step : assert (count == $past(count) + $past(push) - $past(pop));
    end

    if (stepped_reg && !$past(rst)) begin
      // held output
      if ($past(m_valid && !m_ready)) a_hold : assert (m_valid && m_data == $past(m_data));
    end

    if (stepped_reg && $past(rst)) begin
      a_empty_after_reset : assert (count == 0 && !m_valid && s_ready);
    end
  end

  always @(*) begin
    if (stepped_reg && !rst) begin
      a_count_bound : assert (count <= DEPTH);
      a_full : assert (s_ready == (count < DEPTH));
      a_empty : assert (m_valid == (count != 0));
      a_model_count : assert (count == model_count_reg);
      if (m_valid) a_order : assert (m_data == model_reg[0]);
    end
  end

  // ---- Induction support -----------------------------------------------------
  // Every stored entry matches its place in the reference queue.
  genvar place;
  generate
    for (place = 0; place < DEPTH; place = place + 1) begin : g_storage
      always @(*) begin
        if (stepped_reg && !rst && place < count) begin
          a_storage : assert (dut.storage[(dut.read_pointer_reg+place)%DEPTH] == model_reg[place]);
        end
      end
    end
  endgenerate

  always @(*) begin
    if (stepped_reg && !rst) begin
      a_pointers :
      assert (((dut.write_pointer_reg - dut.read_pointer_reg) % DEPTH) == (count % DEPTH));
    end
  end

  // ---- Reachability ----------------------------------------------------------
  always @(*) begin
    if (stepped_reg && !rst) begin
      c_full_pop : cover (count == DEPTH && pop);
      c_wrapped_pop : cover (pop && dut.read_pointer_reg == DEPTH - 1 && model_count_reg == DEPTH);
    end
  end

endmodule
