// ============================================================================
// cfx_tracker_free_list_formal.sv : SSB free list proof wrapper
// ============================================================================

module cfx_tracker_free_list_formal #(
    parameter DEPTH = 4,
    parameter REFILL_BOUND = 3
) (
    input wire                     clk,
    input wire                     rst,
    input wire                     pop,
    input wire                     push_valid,
    input wire [$clog2(DEPTH)-1:0] push_index
);

  localparam INDEX_W = $clog2(DEPTH);
  localparam COUNT_W = INDEX_W + 1;

  wire               available;
  wire [INDEX_W-1:0] pop_index;
  wire [COUNT_W-1:0] free_count;
  wire               push_ready;

  cfx_tracker_free_list #(
      .DEPTH(DEPTH)
  ) dut (
      .clk       (clk),
      .rst       (rst),
      .available (available),
      .pop_index (pop_index),
      .pop       (pop),
      .free_count(free_count),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_index(push_index)
  );

  wire push = push_valid && push_ready;

  // ---- Reset -----------------------------------------------------------------
  reg  stepped_reg = 1'b0;

  always @(posedge clk) begin
    stepped_reg <= 1'b1;
  end

  always @(*) begin
    if (!stepped_reg) assume (rst);
  end

  // ---- Owners ----------------------------------------------------------------
  // An index is held from its pop to its return. The user pops only an
  // available index and returns only one it holds.
  reg [  DEPTH-1:0] held_reg;
  reg [COUNT_W-1:0] held_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      held_reg       <= {DEPTH{1'b0}};
      held_count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (push) held_reg[push_index] <= 1'b0;
      if (pop) held_reg[pop_index] <= 1'b1;
      held_count_reg <= held_count_reg + pop - push;
    end
  end

  always @(*) begin
    if (!rst) begin
      if (pop) assume (available);
      if (push_valid) assume (held_reg[push_index]);
    end
  end

  // ---- Refill wait -----------------------------------------------------------
  reg [3:0] wait_reg;

  always @(posedge clk) begin
    if (rst || available || free_count == 0) wait_reg <= 4'd0;
    else if (wait_reg != 4'hF) wait_reg <= wait_reg + 1'b1;
  end

  // ---- Properties ------------------------------------------------------------
  always @(*) begin
    if (stepped_reg && !rst) begin
      if (pop) a_pop_free : assert (!held_reg[pop_index]);
      a_free_count : assert (free_count + held_count_reg == DEPTH);
      a_refill_bound : assert (wait_reg <= REFILL_BOUND);
    end
  end

  // ---- Reachability ----------------------------------------------------------
  always @(*) begin
    if (stepped_reg && !rst) begin
      c_returned_pop : cover (pop && !dut.fresh_left && held_count_reg == DEPTH - 1);
      c_refill_wait : cover (wait_reg == REFILL_BOUND);
    end
  end

endmodule
