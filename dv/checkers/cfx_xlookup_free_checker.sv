// ============================================================================
// cfx_xlookup_free_checker.sv : ESB free list ownership assertions
// ============================================================================
`include "cfx_defs.vh"

module cfx_xlookup_free_checker #(
    parameter int EXCH_LOG2 = 12
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  free_valid,
    input logic [`CFX_ESB_W-1:0] free_esb,
    input logic                  return_valid,
    input logic [`CFX_ESB_W-1:0] return_esb,
    input logic                  ready_valid,
    input logic [`CFX_ESB_W-1:0] ready_esb,
    input logic                  take,
    input logic [   EXCH_LOG2:0] free_count,
    input logic                  room,
    input logic                  stage_overflow
);

  localparam int EXCHANGES = 1 << EXCH_LOG2;
  localparam int REFILL_BOUND = 1;

  // ---- Owners ----------------------------------------------------------------
  // An index is held from its take to its return.
  logic [EXCHANGES-1:0] held_reg;
  int                   held_count_reg;
  int                   refill_wait_reg;
  logic                 returned_reg;

  always @(posedge clk) begin
    if (rst) begin
      held_reg        <= '0;
      held_count_reg  <= 0;
      refill_wait_reg <= 0;
      returned_reg    <= 1'b0;
    end else begin
      if (free_valid) held_reg[free_esb[EXCH_LOG2-1:0]] <= 1'b0;
      if (return_valid) held_reg[return_esb[EXCH_LOG2-1:0]] <= 1'b0;
      if (take) held_reg[ready_esb[EXCH_LOG2-1:0]] <= 1'b1;
      held_count_reg  <= held_count_reg + int'(take) - int'(free_valid) - int'(return_valid);
      refill_wait_reg <= (!ready_valid && free_count != 0) ? refill_wait_reg + 1 : 0;
      returned_reg    <= free_valid || return_valid;
    end
  end

  // ---- User --------------------------------------------------------------------
  a_take_ready :
  assert property (@(posedge clk) disable iff (rst) take |-> ready_valid);

  a_free_held :
  assert property (@(posedge clk) disable iff (rst)
      free_valid |-> int'(free_esb) < EXCHANGES && held_reg[free_esb[EXCH_LOG2-1:0]]);

  a_return_held :
  assert property (@(posedge clk) disable iff (rst)
      return_valid |-> int'(return_esb) < EXCHANGES && held_reg[return_esb[EXCH_LOG2-1:0]]);

  a_returns_distinct :
  assert property (@(posedge clk) disable iff (rst)
      free_valid && return_valid |-> free_esb != return_esb);

  // ---- Ownership ---------------------------------------------------------------
  a_ready_range :
  assert property (@(posedge clk) disable iff (rst) ready_valid |-> int'(ready_esb) < EXCHANGES);

  a_ready_free :
  assert property (@(posedge clk) disable iff (rst)
      ready_valid |-> !held_reg[ready_esb[EXCH_LOG2-1:0]]);

  a_free_count :
  assert property (@(posedge clk) disable iff (rst) int'(free_count) + held_count_reg == EXCHANGES);

  // ---- Progress and staging ----------------------------------------------------
  a_refill_bound :
  assert property (@(posedge clk) disable iff (rst) refill_wait_reg <= REFILL_BOUND);

  // Returns come only while room is set, and the staging queue is proved not
  // to overflow under that rule.
  a_return_room :
  assert property (@(posedge clk) disable iff (rst) free_valid || return_valid |-> room);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) !stage_overflow);

  c_two_returns_after_return :
  cover property (@(posedge clk) disable iff (rst) free_valid && return_valid && returned_reg);

endmodule
