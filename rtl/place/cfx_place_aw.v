// ============================================================================
// cfx_place_aw.v : write address issue and burst accounting
// ============================================================================
`include "cfx_defs.vh"

module cfx_place_aw #(
    parameter MAX_OUTSTANDING = 32
) (
    input wire clk,
    input wire rst,

    // ---- Planned bursts ----------------------------------------------------
    input  wire                   s_aw_valid,
    output wire                   s_aw_ready,
    input  wire                   s_aw_ring,
    input  wire                   s_aw_last,
    input  wire [`CFX_ADDR_W-1:0] s_aw_addr,
    input  wire [            3:0] s_aw_len,

    // ---- Data requester ----------------------------------------------------
    output wire                   m_dw_aw_valid,
    input  wire                   m_dw_aw_ready,
    output wire [`CFX_ADDR_W-1:0] m_dw_aw_addr,
    output wire [            7:0] m_dw_aw_len,
    input  wire                   data_response,

    // ---- Ring payload addresses --------------------------------------------
    output wire                   m_ring_aw_valid,
    input  wire                   m_ring_aw_ready,
    output wire [`CFX_ADDR_W-1:0] m_ring_aw_addr,
    output wire [            3:0] m_ring_aw_len,
    output wire                   m_ring_aw_last,
    input  wire                   ring_aw_accepted,

    // ---- Write data progress -----------------------------------------------
    input  wire data_w_done,
    input  wire ring_w_done,
    output wire aw_accepted,

    output wire busy
);

  localparam COUNT_W = $clog2(MAX_OUTSTANDING + 8) + 1;

  reg                    valid_reg;
  reg  [`CFX_ADDR_W-1:0] addr_reg;
  reg  [            3:0] len_reg;
  reg  [    COUNT_W-1:0] outstanding_reg;
  reg  [    COUNT_W-1:0] data_pending_reg;
  reg  [    COUNT_W-1:0] ring_pending_reg;

  reg                    valid_next;
  reg  [    COUNT_W-1:0] outstanding_next;
  reg  [    COUNT_W-1:0] data_pending_next;
  reg  [    COUNT_W-1:0] ring_pending_next;

  // ---- Issue rules -----------------------------------------------------------
  // The manager sends W beats in the order it grants addresses across
  // requesters. An address of one requester therefore waits until every
  // earlier burst of the other requester has sent its last beat, because the
  // beats of both come from the same generator in planning order.
  wire                   data_accept;
  wire [    COUNT_W-1:0] outstanding_sum;
  wire                   data_room;
  wire                   ring_idle;
  wire                   data_idle;
  wire                   data_load;
  wire                   ring_offer;
  wire                   ring_load;

  assign data_accept = valid_reg && m_dw_aw_ready;
  assign outstanding_sum = outstanding_reg + {{(COUNT_W - 1) {1'b0}}, data_accept};
  assign data_room = (outstanding_sum < MAX_OUTSTANDING);
  assign ring_idle = (ring_pending_reg == {COUNT_W{1'b0}});
  assign data_idle = (data_pending_reg == {COUNT_W{1'b0}});
  assign data_load = s_aw_valid && !s_aw_ring && ring_idle &&
    (!valid_reg || data_accept) && data_room;
  assign ring_offer = s_aw_valid && s_aw_ring && data_idle;
  assign ring_load = ring_offer && m_ring_aw_ready;

  assign s_aw_ready = data_load || ring_load;

  assign m_dw_aw_valid = valid_reg;
  assign m_dw_aw_addr = addr_reg;
  assign m_dw_aw_len = {4'd0, len_reg};

  assign m_ring_aw_valid = ring_offer;
  assign m_ring_aw_addr = s_aw_addr;
  assign m_ring_aw_len = s_aw_len;
  assign m_ring_aw_last = s_aw_last;

  assign aw_accepted = data_accept || ring_aw_accepted;

  always @(*) begin
    valid_next        = valid_reg;
    outstanding_next  = outstanding_reg;
    data_pending_next = data_pending_reg;
    ring_pending_next = ring_pending_reg;

    if (data_accept) begin
      valid_next = 1'b0;
    end
    if (data_load) begin
      valid_next = 1'b1;
    end

    if (data_accept && !data_response) begin
      outstanding_next = outstanding_reg + 1'b1;
    end else if (data_response && !data_accept) begin
      outstanding_next = outstanding_reg - 1'b1;
    end

    if (data_load && !data_w_done) begin
      data_pending_next = data_pending_reg + 1'b1;
    end else if (data_w_done && !data_load) begin
      data_pending_next = data_pending_reg - 1'b1;
    end

    if (ring_load && !ring_w_done) begin
      ring_pending_next = ring_pending_reg + 1'b1;
    end else if (ring_w_done && !ring_load) begin
      ring_pending_next = ring_pending_reg - 1'b1;
    end
  end

  assign busy = valid_reg || (outstanding_reg != {COUNT_W{1'b0}}) || !data_idle || !ring_idle;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg        <= 1'b0;
      outstanding_reg  <= {COUNT_W{1'b0}};
      data_pending_reg <= {COUNT_W{1'b0}};
      ring_pending_reg <= {COUNT_W{1'b0}};
    end else begin
      valid_reg        <= valid_next;
      outstanding_reg  <= outstanding_next;
      data_pending_reg <= data_pending_next;
      ring_pending_reg <= ring_pending_next;
    end
  end

  always @(posedge clk) begin
    if (data_load) begin
      addr_reg <= s_aw_addr;
      len_reg  <= s_aw_len;
    end
  end

endmodule
