// ============================================================================
// cfx_timer_tick.v : timer tick prescaler on the free-running clock
// ============================================================================
`include "cfx_defs.vh"

module cfx_timer_tick (
    input  wire                          clk,
    input  wire                          rst,
    input  wire [`CFX_TICK_PERIOD_W-1:0] cfg_tick_period,
    output wire                          tick
);

  localparam PERIOD_W = `CFX_TICK_PERIOD_W;

  // ---- Cycle count -----------------------------------------------------------
  // The count holds the cycles since the last tick, from one. A period written
  // below the count ends the period in progress at once.
  reg  [PERIOD_W-1:0] count_reg;
  reg  [PERIOD_W-1:0] count_next;
  reg                 tick_reg;
  reg                 tick_next;

  wire                stopped;

  assign stopped = (cfg_tick_period == {PERIOD_W{1'b0}});

  always @(*) begin
    tick_next  = 1'b0;
    count_next = count_reg + 1'b1;

    if (stopped) begin
      count_next = {{(PERIOD_W - 1) {1'b0}}, 1'b1};
    end else if (count_reg >= cfg_tick_period) begin
      tick_next  = 1'b1;
      count_next = {{(PERIOD_W - 1) {1'b0}}, 1'b1};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {{(PERIOD_W - 1) {1'b0}}, 1'b1};
      tick_reg  <= 1'b0;
    end else begin
      count_reg <= count_next;
      tick_reg  <= tick_next;
    end
  end

  assign tick = tick_reg;

endmodule
