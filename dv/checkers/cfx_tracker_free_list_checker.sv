// ============================================================================
// cfx_tracker_free_list_checker.sv : SSB free list ownership assertions
// ============================================================================

module cfx_tracker_free_list_checker #(
    parameter int DEPTH = 1024
) (
    input logic                     clk,
    input logic                     rst,
    input logic                     available,
    input logic [$clog2(DEPTH)-1:0] pop_index,
    input logic                     pop,
    input logic [  $clog2(DEPTH):0] free_count,
    input logic                     push_valid,
    input logic                     push_ready,
    input logic [$clog2(DEPTH)-1:0] push_index
);

  localparam int REFILL_BOUND = 3;

  logic push;

  assign push = push_valid && push_ready;

  // ---- Owners ----------------------------------------------------------------
  // An index is held from its pop to its return.
  logic [DEPTH-1:0] held_reg;
  int               held_count_reg;
  int               refill_wait_reg;

  always @(posedge clk) begin
    if (rst) begin
      held_reg        <= '0;
      held_count_reg  <= 0;
      refill_wait_reg <= 0;
    end else begin
      if (push) held_reg[push_index] <= 1'b0;
      if (pop) held_reg[pop_index] <= 1'b1;
      held_count_reg  <= held_count_reg + int'(pop) - int'(push);
      refill_wait_reg <= (!available && free_count != 0) ? refill_wait_reg + 1 : 0;
    end
  end

  // ---- User --------------------------------------------------------------------
  a_pop_available :
  assert property (@(posedge clk) disable iff (rst) pop |-> available);

  a_push_held :
  assert property (@(posedge clk) disable iff (rst) push_valid |-> held_reg[push_index]);

  // ---- Ownership ---------------------------------------------------------------
  a_pop_free :
  assert property (@(posedge clk) disable iff (rst) pop |-> !held_reg[pop_index]);

  a_free_count :
  assert property (@(posedge clk) disable iff (rst) int'(free_count) + held_count_reg == DEPTH);

  // ---- Progress ----------------------------------------------------------------
  a_refill_bound :
  assert property (@(posedge clk) disable iff (rst) refill_wait_reg <= REFILL_BOUND);

endmodule
