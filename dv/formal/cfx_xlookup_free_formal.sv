// ============================================================================
// cfx_xlookup_free_formal.sv : ESB free list proof wrapper
// ============================================================================
`include "cfx_defs.vh"

module cfx_xlookup_free_formal #(
    parameter EXCH_LOG2 = 2,
    parameter REFILL_BOUND = 1,
    parameter OWNERSHIP = 1
) (
    input wire                  clk,
    input wire                  rst,
    input wire                  free_valid,
    input wire [`CFX_ESB_W-1:0] free_esb,
    input wire                  return_valid,
    input wire [`CFX_ESB_W-1:0] return_esb,
    input wire                  take
);

  localparam EXCHANGES = 1 << EXCH_LOG2;
  localparam COUNT_W = EXCH_LOG2 + 1;

  wire                  ready_valid;
  wire [`CFX_ESB_W-1:0] ready_esb;
  wire [   COUNT_W-1:0] free_count;
  wire                  room;
  wire                  stage_overflow;
  wire                  busy;

  cfx_xlookup_free #(
      .EXCH_LOG2(EXCH_LOG2)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .free_valid    (free_valid),
      .free_esb      (free_esb),
      .return_valid  (return_valid),
      .return_esb    (return_esb),
      .ready_valid   (ready_valid),
      .ready_esb     (ready_esb),
      .take          (take),
      .free_count    (free_count),
      .room          (room),
      .stage_overflow(stage_overflow),
      .busy          (busy)
  );

  // ---- Reset -----------------------------------------------------------------
  reg stepped_reg = 1'b0;

  always @(posedge clk) begin
    stepped_reg <= 1'b1;
  end

  always @(*) begin
    if (!stepped_reg) assume (rst);
  end

  // ---- Owners ----------------------------------------------------------------
  // An index is held from its take to its return. The user takes only a
  // ready index, returns only indices it holds, and returns only while room
  // is set. The staging queue drains whatever the index values, so its bound
  // is also checked with ownership left free, and then at a larger size.
  reg [EXCHANGES-1:0] held_reg;
  reg [  COUNT_W-1:0] held_count_reg;
  reg                 returned_two_reg;

  always @(posedge clk) begin
    if (rst) begin
      held_reg         <= {EXCHANGES{1'b0}};
      held_count_reg   <= {COUNT_W{1'b0}};
      returned_two_reg <= 1'b0;
    end else begin
      if (free_valid) held_reg[free_esb[EXCH_LOG2-1:0]] <= 1'b0;
      if (return_valid) held_reg[return_esb[EXCH_LOG2-1:0]] <= 1'b0;
      if (take) held_reg[ready_esb[EXCH_LOG2-1:0]] <= 1'b1;
      held_count_reg   <= held_count_reg + take - free_valid - return_valid;
      returned_two_reg <= free_valid && return_valid;
    end
  end

  always @(*) begin
    if (!rst) begin
      if (take) assume (ready_valid);
      if (OWNERSHIP && free_valid)
        assume (free_esb < EXCHANGES && held_reg[free_esb[EXCH_LOG2-1:0]]);
      if (OWNERSHIP && return_valid)
        assume (return_esb < EXCHANGES && held_reg[return_esb[EXCH_LOG2-1:0]]);
      if (OWNERSHIP && free_valid && return_valid) assume (free_esb != return_esb);
      if (free_valid || return_valid) assume (room);
    end
  end

  // ---- Refill wait -----------------------------------------------------------
  reg [3:0] wait_reg;

  always @(posedge clk) begin
    if (rst || ready_valid || free_count == 0) wait_reg <= 4'd0;
    else if (wait_reg != 4'hF) wait_reg <= wait_reg + 1'b1;
  end

  // ---- Properties ------------------------------------------------------------
  always @(*) begin
    if (stepped_reg && !rst) begin
      if (OWNERSHIP && ready_valid) begin
        a_ready_range : assert (ready_esb < EXCHANGES);
        a_ready_free : assert (!held_reg[ready_esb[EXCH_LOG2-1:0]]);
      end
      if (OWNERSHIP) begin
        a_free_count : assert (free_count + held_count_reg == EXCHANGES);
        a_refill_bound : assert (wait_reg <= REFILL_BOUND);
      end
      a_no_overflow : assert (!stage_overflow);
    end
  end

  // ---- Reachability ----------------------------------------------------------
  always @(*) begin
    if (stepped_reg && !rst) begin
      c_ram_refill : cover (OWNERSHIP && dut.reading_reg);
      c_refill_wait : cover (OWNERSHIP && wait_reg == REFILL_BOUND);
      c_two_returns : cover (free_valid && return_valid);
      c_two_returns_twice : cover (free_valid && return_valid && returned_two_reg);
    end
  end

endmodule
