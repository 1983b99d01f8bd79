// ============================================================================
// cfx_uns_alloc_checker.sv : unsolicited slot order and ownership assertions
// ============================================================================
`include "cfx_defs.vh"

module cfx_uns_alloc_checker #(
    parameter int INDEX_W = 12
) (
    input logic                       clk,
    input logic                       rst,
    input logic [                3:0] cfg_uns_size,
    input logic [        INDEX_W-1:0] cfg_uns_consumer,
    input logic [        INDEX_W-1:0] uns_producer,
    input logic                       s_uns_reserve_valid,
    input logic                       s_uns_reserve_ready,
    input logic [`CFX_UNS_SLOT_W-1:0] s_uns_reserve_slot,
    input logic                       s_uns_filled_valid,
    input logic                       s_uns_filled_error,
    input logic                       filled,
    input logic                       fill_error
);

  logic               reserve;
  logic [INDEX_W-1:0] slot_index;
  logic               slot_phase;
  logic [INDEX_W-1:0] mask;

  assign reserve    = s_uns_reserve_valid && s_uns_reserve_ready;
  assign slot_index = s_uns_reserve_slot[`CFX_UNS_SLOT_INDEX];
  assign slot_phase = s_uns_reserve_slot[`CFX_UNS_SLOT_PHASE];

  always_comb begin
    for (int i = 0; i < INDEX_W; i++) mask[i] = (i == 0) || (i < int'(cfg_uns_size));
  end

  // ---- Ring model --------------------------------------------------------------
  // A slot is used from its reservation until the consumer passes it. The
  // consumer is taken as it stands in the first cycle after reset, and slots
  // up to a nonzero one count as used, as the full test does.
  logic               started_reg;
  logic [INDEX_W-1:0] consumer_reg;
  logic [INDEX_W-1:0] consumed;
  int                 used_reg;
  int                 used;
  int                 unfilled_reg;
  logic [INDEX_W-1:0] expected_index_reg;
  logic [INDEX_W-1:0] filled_index_reg;
  logic               expected_phase_reg;
  logic [INDEX_W-1:0] used_at_start;

  assign used_at_start = (~cfg_uns_consumer + 1'b1) & mask;
  assign consumed = started_reg ? (cfg_uns_consumer - consumer_reg) & mask : '0;
  assign used = started_reg ? used_reg - int'(consumed) : int'(used_at_start);

  always @(posedge clk) begin
    if (rst) begin
      started_reg        <= 1'b0;
      used_reg           <= 0;
      unfilled_reg       <= 0;
      expected_index_reg <= '0;
      filled_index_reg   <= '0;
      expected_phase_reg <= 1'b1;
    end else begin
      started_reg  <= 1'b1;
      used_reg     <= used + int'(reserve);
      unfilled_reg <= unfilled_reg + int'(reserve) - int'(s_uns_filled_valid);
      if (s_uns_filled_valid) filled_index_reg <= (filled_index_reg + 1'b1) & mask;
      if (reserve) begin
        expected_index_reg <= (expected_index_reg + 1'b1) & mask;
        if (expected_index_reg == mask) expected_phase_reg <= !expected_phase_reg;
      end
    end
    consumer_reg <= cfg_uns_consumer;
  end

  // ---- Slot owners ---------------------------------------------------------------
  // A slot is held from its reservation until the consumer passes it.
  localparam int SLOTS = 1 << INDEX_W;

  logic [SLOTS-1:0] slot_used_reg;

  function automatic logic [INDEX_W-1:0] ring_slot(logic [INDEX_W-1:0] base,
                                                   logic [INDEX_W-1:0] offset);
    return (base + offset) & mask;
  endfunction

  always @(posedge clk) begin
    if (rst || !started_reg) begin
      slot_used_reg <= '0;
      for (int offset = 0; offset < int'(used_at_start); offset++) begin
        slot_used_reg[ring_slot(cfg_uns_consumer, INDEX_W'(offset))] <= 1'b1;
      end
    end else begin
      for (int offset = 0; offset < int'(consumed); offset++) begin
        slot_used_reg[ring_slot(consumer_reg, INDEX_W'(offset))] <= 1'b0;
      end
    end
    if (!rst && reserve) slot_used_reg[slot_index] <= 1'b1;
  end

  // ---- Host and filler ---------------------------------------------------------
  a_consume_reserved :
  assert property (@(posedge clk) disable iff (rst) started_reg |-> int'(consumed) <= used_reg);

  a_fill_reserved :
  assert property (@(posedge clk) disable iff (rst) s_uns_filled_valid |-> unfilled_reg != 0);

  // ---- Slots -------------------------------------------------------------------
  a_slot_order :
  assert property (@(posedge clk) disable iff (rst)
      reserve |-> slot_index == expected_index_reg && slot_phase == expected_phase_reg);

  logic [INDEX_W-1:0] slot_offset;

  assign slot_offset = (slot_index - consumer_reg) & mask;

  a_slot_free :
  assert property (@(posedge clk) disable iff (rst)
      reserve && started_reg |-> !slot_used_reg[slot_index] || consumed > slot_offset);

  a_used_bound :
  assert property (@(posedge clk) disable iff (rst) used <= int'(mask));

  a_ready_room :
  assert property (@(posedge clk) disable iff (rst) s_uns_reserve_ready == (used < int'(mask)));

  a_producer :
  assert property (@(posedge clk) disable iff (rst) uns_producer == filled_index_reg);

  a_producer_range :
  assert property (@(posedge clk) disable iff (rst) (uns_producer & ~mask) == '0);

  // ---- Events ------------------------------------------------------------------
  a_filled_event :
  assert property (@(posedge clk) disable iff (rst) ##1 filled == $past(s_uns_filled_valid));

  a_fill_error_event :
  assert property (@(posedge clk) disable iff (rst) ##1 fill_error == $past(
      s_uns_filled_valid && s_uns_filled_error
  ));

endmodule
