// ============================================================================
// cfx_uns_alloc_formal.sv : unsolicited slot allocator proof wrapper
// ============================================================================
`include "cfx_defs.vh"

module cfx_uns_alloc_formal #(
    parameter INDEX_W = 3
) (
    input wire               clk,
    input wire               rst,
    input wire [        3:0] cfg_uns_size,
    input wire [INDEX_W-1:0] cfg_uns_consumer,
    input wire               s_uns_reserve_valid,
    input wire               s_uns_filled_valid,
    input wire               s_uns_filled_error
);

  localparam COUNT_W = INDEX_W + 1;

  wire [        INDEX_W-1:0] uns_producer;
  wire                       s_uns_reserve_ready;
  wire [`CFX_UNS_SLOT_W-1:0] s_uns_reserve_slot;
  wire                       filled;
  wire                       fill_error;
  wire                       busy;

  cfx_uns_alloc #(
      .INDEX_W(INDEX_W)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .cfg_uns_size       (cfg_uns_size),
      .cfg_uns_consumer   (cfg_uns_consumer),
      .uns_producer       (uns_producer),
      .s_uns_reserve_valid(s_uns_reserve_valid),
      .s_uns_reserve_ready(s_uns_reserve_ready),
      .s_uns_reserve_slot (s_uns_reserve_slot),
      .s_uns_filled_valid (s_uns_filled_valid),
      .s_uns_filled_error (s_uns_filled_error),
      .filled             (filled),
      .fill_error         (fill_error),
      .busy               (busy)
  );

  wire               reserve = s_uns_reserve_valid && s_uns_reserve_ready;
  wire [INDEX_W-1:0] slot_index = s_uns_reserve_slot[`CFX_UNS_SLOT_INDEX];
  wire               slot_phase = s_uns_reserve_slot[`CFX_UNS_SLOT_PHASE];

  // ---- Reset -----------------------------------------------------------------
  reg                stepped_reg = 1'b0;

  always @(posedge clk) begin
    stepped_reg <= 1'b1;
  end

  always @(*) begin
    if (!stepped_reg) assume (rst);
  end

  // ---- Ring size ---------------------------------------------------------------
  // The size is fixed for the run, and the smallest ring has two slots.
  reg     [INDEX_W-1:0] mask;
  integer               i;

  always @(*) begin
    for (i = 0; i < INDEX_W; i = i + 1) mask[i] = (i < cfg_uns_size);
  end

  always @(posedge clk) begin
    if (stepped_reg) assume (cfg_uns_size == $past(cfg_uns_size));
  end

  always @(*) begin
    assume (cfg_uns_size >= 1 && cfg_uns_size <= INDEX_W);
    assume ((cfg_uns_consumer & ~mask) == {INDEX_W{1'b0}});
    if (rst) assume (cfg_uns_consumer == {INDEX_W{1'b0}});
  end

  // ---- Host and filler ---------------------------------------------------------
  // The host consumes only reserved slots. It reads a slot once its
  // descriptor is written, which can be ahead of the producer. A slot is used
  // from its reservation to its consumption.
  reg  [COUNT_W-1:0] used_reg;
  reg  [INDEX_W-1:0] filled_index_reg;
  reg  [INDEX_W-1:0] consumer_reg;
  reg  [INDEX_W-1:0] expected_index_reg;
  reg                expected_phase_reg;

  wire [INDEX_W-1:0] consumed = (cfg_uns_consumer - consumer_reg) & mask;
  wire [COUNT_W-1:0] used = used_reg - consumed;

  always @(posedge clk) begin
    if (rst) begin
      used_reg           <= {COUNT_W{1'b0}};
      filled_index_reg   <= {INDEX_W{1'b0}};
      consumer_reg       <= {INDEX_W{1'b0}};
      expected_index_reg <= {INDEX_W{1'b0}};
      expected_phase_reg <= 1'b1;
    end else begin
      used_reg <= used + reserve;
      if (s_uns_filled_valid) filled_index_reg <= (filled_index_reg + 1'b1) & mask;
      consumer_reg <= cfg_uns_consumer;
      if (reserve) begin
        expected_index_reg <= (expected_index_reg + 1'b1) & mask;
        if (expected_index_reg == mask) expected_phase_reg <= !expected_phase_reg;
      end
    end
  end

  always @(*) begin
    if (stepped_reg && !rst) begin
      assume (consumed <= used_reg);
    end
  end

  // ---- Slot owner --------------------------------------------------------------
  // One slot chosen by the solver, held from its reservation to its
  // consumption.
  reg  [INDEX_W-1:0] watched_reg;
  reg                watched_used_reg;
  wire [INDEX_W-1:0] watched_offset = (watched_reg - consumer_reg) & mask;
  wire               watched_used = watched_used_reg && consumed <= watched_offset;

  always @(posedge clk) begin
    watched_reg <= watched_reg;
    if (rst) begin
      watched_used_reg <= 1'b0;
    end else begin
      watched_used_reg <= watched_used || (reserve && slot_index == watched_reg);
    end
  end

  always @(*) begin
    assume ((watched_reg & ~mask) == {INDEX_W{1'b0}});
  end

  // ---- Properties ------------------------------------------------------------
  always @(*) begin
    if (stepped_reg && !rst) begin
      if (reserve) begin
        a_slot_order :
        assert (slot_index == expected_index_reg && slot_phase == expected_phase_reg);
        if (slot_index == watched_reg) a_slot_free : assert (!watched_used);
      end
      a_used_bound : assert (used <= mask);
      a_ready_room : assert (s_uns_reserve_ready == (used < mask));
      a_producer : assert (uns_producer == filled_index_reg);
      a_producer_range : assert ((uns_producer & ~mask) == {INDEX_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (stepped_reg && !$past(rst)) begin
      a_filled_event : assert (filled == $past(s_uns_filled_valid));
      a_fill_error_event : assert (fill_error == $past(s_uns_filled_valid && s_uns_filled_error));
    end
  end

  // ---- Reachability ----------------------------------------------------------
  always @(*) begin
    if (stepped_reg && !rst) begin
      c_second_pass : cover (reserve && !slot_phase && slot_index == watched_reg);
      c_full : cover (!s_uns_reserve_ready && mask == 3'd7);
    end
  end

endmodule
