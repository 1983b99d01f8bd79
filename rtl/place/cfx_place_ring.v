// ============================================================================
// cfx_place_ring.v : unsolicited slot payload and descriptor writes
// ============================================================================
`include "cfx_defs.vh"

module cfx_place_ring #(
    parameter INDEX_W = 10
) (
    input wire clk,
    input wire rst,
    input wire run,

    // ---- Slots to fill -----------------------------------------------------
    input  wire                       s_slot_valid,
    output wire                       s_slot_ready,
    input  wire [`CFX_UNS_SLOT_W-1:0] s_slot_reference,
    input  wire [     `CFX_HDR_W-1:0] s_slot_header,
    input  wire [     `CFX_LEN_W-1:0] s_slot_length,
    input  wire [               15:0] s_slot_rx_id,
    input  wire [   `CFX_FLAGS_W-1:0] s_slot_flags,
    input  wire [   `CFX_CLASS_W-1:0] s_slot_class,
    input  wire                       s_slot_payload,
    input  wire [        INDEX_W-1:0] s_slot_frame,

    // ---- Payload bursts ----------------------------------------------------
    input  wire                       s_aw_valid,
    output wire                       s_aw_ready,
    input  wire [    `CFX_ADDR_W-1:0] s_aw_addr,
    input  wire [                3:0] s_aw_len,
    input  wire                       s_aw_last,
    output wire                       payload_aw_accepted,
    input  wire                       s_w_valid,
    output wire                       s_w_ready,
    input  wire [    `CFX_BEAT_W-1:0] s_w_data,
    input  wire [`CFX_AXI_STRB_W-1:0] s_w_strb,
    input  wire                       s_w_last,

    // ---- Ring write requester ----------------------------------------------
    output wire                       m_rw_aw_valid,
    input  wire                       m_rw_aw_ready,
    output wire [    `CFX_ADDR_W-1:0] m_rw_aw_addr,
    output wire [                7:0] m_rw_aw_len,
    output wire                       m_rw_w_valid,
    input  wire                       m_rw_w_ready,
    output wire [    `CFX_BEAT_W-1:0] m_rw_w_data,
    output wire [`CFX_AXI_STRB_W-1:0] m_rw_w_strb,
    output wire                       m_rw_w_last,
    input  wire                       m_rw_b_valid,
    output wire                       m_rw_b_ready,
    input  wire [                1:0] m_rw_b_resp,

    input wire [`CFX_ADDR_W-1:0] cfg_uns_base,

    // ---- Filled slots ------------------------------------------------------
    output wire               m_uns_filled_valid,
    output wire               m_uns_filled_error,
    output wire               slot_pending,
    output wire [INDEX_W-1:0] slot_frame,

    output wire busy
);

  // ---- Sizes -----------------------------------------------------------------
  // Each slot waits two write response times, one for its payload and one
  // for its descriptor, so sixteen keep one slot every 17 cycles at the
  // 128-cycle response latency of the rate target.
  localparam SLOTS = 16;
  localparam POINTER_W = $clog2(SLOTS) + 1;
  localparam ORDER_DEPTH = 32;
  localparam PAGE_OFFSET_W = `CFX_UNS_SLOT_SHIFT;
  localparam PAGE_W = `CFX_ADDR_W - PAGE_OFFSET_W;
  localparam SLOT_INDEX_W = `CFX_UNS_SLOT_W - 1;
  localparam DESCRIPTOR_BEATS = `CFX_UNS_DESC_BYTES / `CFX_BEAT_BYTES;
  localparam [3:0] DESCRIPTOR_LEN = DESCRIPTOR_BEATS[3:0] - 4'd1;

  // ---- Slot table ------------------------------------------------------------
  // The descriptor beat of each slot is kept in a RAM and the rest in flops.
  reg  [SLOT_INDEX_W-1:0] slot_index_reg[0:SLOTS-1];
  reg  [       SLOTS-1:0] payload_reg;
  reg  [     INDEX_W-1:0] frame_reg     [0:SLOTS-1];
  reg  [       SLOTS-1:0] drained_reg;
  reg  [       SLOTS-1:0] error_reg;

  // slot pointers
  reg  [   POINTER_W-1:0] push_ptr_reg;
  reg  [   POINTER_W-1:0] drain_ptr_reg;
  reg  [   POINTER_W-1:0] aw_ptr_reg;
  reg  [   POINTER_W-1:0] w_ptr_reg;
  reg  [   POINTER_W-1:0] fill_ptr_reg;

  wire [   POINTER_W-2:0] push_index;
  wire [   POINTER_W-2:0] drain_index;
  wire [   POINTER_W-2:0] aw_index;
  wire [   POINTER_W-2:0] w_index;
  wire [   POINTER_W-2:0] fill_index;

  assign push_index  = push_ptr_reg[POINTER_W-2:0];
  assign drain_index = drain_ptr_reg[POINTER_W-2:0];
  assign aw_index    = aw_ptr_reg[POINTER_W-2:0];
  assign w_index     = w_ptr_reg[POINTER_W-2:0];
  assign fill_index  = fill_ptr_reg[POINTER_W-2:0];

  wire table_full;
  wire slot_push;
  wire descriptor_read;

  assign table_full   = (push_ptr_reg == {~fill_ptr_reg[POINTER_W-1], fill_ptr_reg[POINTER_W-2:0]});
  assign slot_push    = s_slot_valid && s_slot_ready;

  // a read of the next descriptor takes the RAM port from a new slot
  assign s_slot_ready = !table_full && !descriptor_read;

  // ---- Payload responses -----------------------------------------------------
  // Payload response errors queue in order and are folded into their slot
  // one per cycle. The response of a slot's last burst ends the slot, because
  // a throttled frame sends bursts of any size.
  wire                         payload_error_valid;
  wire                         payload_error;
  wire                         payload_error_last;
  wire                         payload_error_push;
  wire                         payload_error_ready;
  wire [$clog2(ORDER_DEPTH):0] payload_error_count;

  wire                         drain_pending;
  wire                         drain_full;
  wire                         drain_take;

  assign drain_pending = (drain_ptr_reg != push_ptr_reg);
  assign drain_full    = drain_pending && (!payload_reg[drain_index] || drained_reg[drain_index]);
  assign drain_take    = drain_pending && !drain_full && payload_error_valid;

  // ---- Address register ------------------------------------------------------
  reg                          aw_valid_reg;
  reg  [      `CFX_ADDR_W-1:0] aw_addr_reg;
  reg  [                  3:0] aw_len_reg;
  reg                          aw_descriptor_reg;
  reg                          aw_last_reg;

  wire [$clog2(ORDER_DEPTH):0] response_count;
  wire                         aw_accept;
  wire                         order_room;
  wire                         descriptor_ready;
  wire                         aw_load_descriptor;
  wire                         aw_load_payload;
  wire [     SLOT_INDEX_W-1:0] aw_slot;
  wire [           PAGE_W-1:0] descriptor_page;

  assign aw_accept = aw_valid_reg && m_rw_aw_ready;
  assign order_room = (response_count < ORDER_DEPTH - 1);
  assign descriptor_ready = (aw_ptr_reg != drain_ptr_reg);
  assign aw_load_descriptor = !aw_valid_reg && order_room && descriptor_ready;
  assign aw_load_payload = !aw_valid_reg && order_room && !descriptor_ready && s_aw_valid;
  assign aw_slot = slot_index_reg[aw_index];
  assign descriptor_page = cfg_uns_base[`CFX_ADDR_W-1:PAGE_OFFSET_W] +
    {{(PAGE_W - SLOT_INDEX_W) {1'b0}}, aw_slot};

  assign s_aw_ready = aw_load_payload;
  assign payload_aw_accepted = aw_accept && !aw_descriptor_reg;

  assign m_rw_aw_valid = aw_valid_reg;
  assign m_rw_aw_addr = aw_addr_reg;
  assign m_rw_aw_len = {4'd0, aw_len_reg};

  // ---- Write data order ------------------------------------------------------
  wire                         w_order_valid;
  wire                         w_order_descriptor;
  wire                         w_order_ready;
  wire                         w_order_pop;
  wire [$clog2(ORDER_DEPTH):0] w_order_count;

  cfx_fifo #(
      .DEPTH(ORDER_DEPTH),
      .WIDTH(1)
  ) w_order (
      .clk    (clk),
      .rst    (rst),
      .s_valid(aw_accept),
      .s_ready(w_order_ready),
      .s_data (aw_descriptor_reg),
      .m_valid(w_order_valid),
      .m_ready(w_order_pop),
      .m_data (w_order_descriptor),
      .count  (w_order_count)
  );

  // ---- Descriptor beats ------------------------------------------------------
  // The descriptor of the oldest slot still to be written is read ahead and
  // held on the RAM output until its first beat is sent. Its status is set
  // from the payload responses as it leaves.
  reg                    descriptor_loaded_reg;
  reg                    descriptor_beat_reg;

  wire [`CFX_BEAT_W-1:0] descriptor_in;
  wire [`CFX_BEAT_W-1:0] descriptor_stored;
  reg  [`CFX_BEAT_W-1:0] descriptor_data;

  assign descriptor_in[`CFX_UNS_DESC_HEADER] = s_slot_header;
  assign descriptor_in[`CFX_UNS_DESC_LENGTH] = {{(16 - `CFX_LEN_W) {1'b0}}, s_slot_length};
  assign descriptor_in[`CFX_UNS_DESC_RX_ID] = s_slot_rx_id;
  assign descriptor_in[`CFX_UNS_DESC_FLAGS] = s_slot_flags;
  assign descriptor_in[`CFX_UNS_DESC_STATUS] = `CFX_UNS_STATUS_GOOD;
  assign descriptor_in[`CFX_UNS_DESC_CLASS] = s_slot_class;
  assign descriptor_in[254:242] = 13'd0;
  assign descriptor_in[`CFX_UNS_DESC_PHASE] = s_slot_reference[`CFX_UNS_SLOT_PHASE];

  assign descriptor_read = !descriptor_loaded_reg && (w_ptr_reg != push_ptr_reg);

  cfx_ram_sp #(
      .DEPTH(SLOTS),
      .WIDTH(`CFX_BEAT_W)
  ) descriptors (
      .clk  (clk),
      .en   (descriptor_read || slot_push),
      .we   (slot_push),
      .addr (slot_push ? push_index : w_index),
      .wdata(descriptor_in),
      .rdata(descriptor_stored)
  );

  always @(*) begin
    descriptor_data = descriptor_stored;
    descriptor_data[`CFX_UNS_DESC_STATUS] = error_reg[w_index] ? `CFX_UNS_STATUS_WRITE_ERROR :
                                                                `CFX_UNS_STATUS_GOOD;
  end

  wire w_descriptor;
  wire w_payload;

  assign w_descriptor = w_order_valid && w_order_descriptor && descriptor_loaded_reg;
  assign w_payload    = w_order_valid && !w_order_descriptor;

  assign m_rw_w_valid = w_descriptor || (w_payload && s_w_valid);
  wire [`CFX_BEAT_W-1:0] descriptor_beat;

  // the second descriptor beat holds the reserved bytes 32 to 63
  assign descriptor_beat = descriptor_beat_reg ? {`CFX_BEAT_W{1'b0}} : descriptor_data;

  assign m_rw_w_data     = w_descriptor ? descriptor_beat : s_w_data;
  assign m_rw_w_strb     = w_descriptor ? {`CFX_AXI_STRB_W{1'b1}} : s_w_strb;
  assign m_rw_w_last     = w_descriptor ? descriptor_beat_reg : s_w_last;
  assign s_w_ready       = w_payload && m_rw_w_ready;

  wire w_accept;
  wire descriptor_done;

  assign w_accept        = m_rw_w_valid && m_rw_w_ready;
  assign descriptor_done = w_accept && w_descriptor && descriptor_beat_reg;

  assign w_order_pop     = w_accept && m_rw_w_last;

  // ---- Responses -------------------------------------------------------------
  wire response_valid;
  wire response_descriptor;
  wire response_last;
  wire response_ready;
  wire response_pop;
  wire response_bad;

  assign response_pop = m_rw_b_valid && m_rw_b_ready;
  assign response_bad = (m_rw_b_resp != `CFX_AXI_RESP_OKAY);

  cfx_fifo #(
      .DEPTH(ORDER_DEPTH),
      .WIDTH(2)
  ) b_order (
      .clk    (clk),
      .rst    (rst),
      .s_valid(aw_accept),
      .s_ready(response_ready),
      .s_data ({aw_descriptor_reg, aw_last_reg}),
      .m_valid(response_valid),
      .m_ready(response_pop),
      .m_data ({response_descriptor, response_last}),
      .count  (response_count)
  );

  assign payload_error_push = response_pop && !response_descriptor;

  cfx_fifo #(
      .DEPTH(ORDER_DEPTH),
      .WIDTH(2)
  ) payload_errors (
      .clk    (clk),
      .rst    (rst),
      .s_valid(payload_error_push),
      .s_ready(payload_error_ready),
      .s_data ({response_bad, response_last}),
      .m_valid(payload_error_valid),
      .m_ready(drain_take),
      .m_data ({payload_error, payload_error_last}),
      .count  (payload_error_count)
  );

  wire slot_filled;

  assign slot_filled = response_pop && response_descriptor;

  assign m_rw_b_ready = run;
  assign m_uns_filled_valid = slot_filled;
  assign m_uns_filled_error = error_reg[fill_index] || response_bad;
  assign slot_pending = (fill_ptr_reg != push_ptr_reg);
  assign slot_frame = frame_reg[fill_index];

  assign busy = (push_ptr_reg != fill_ptr_reg) || aw_valid_reg || w_order_valid || response_valid ||
                payload_error_valid;

  wire unused_order;

  assign unused_order = &{
    1'b0,
    cfg_uns_base[PAGE_OFFSET_W-1:0],
    w_order_ready,
    w_order_count,
    response_ready,
    payload_error_ready,
    payload_error_count,
    response_valid
    };

  // ---- Registers -------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      push_ptr_reg          <= {POINTER_W{1'b0}};
      drain_ptr_reg         <= {POINTER_W{1'b0}};
      aw_ptr_reg            <= {POINTER_W{1'b0}};
      w_ptr_reg             <= {POINTER_W{1'b0}};
      fill_ptr_reg          <= {POINTER_W{1'b0}};
      aw_valid_reg          <= 1'b0;
      descriptor_loaded_reg <= 1'b0;
      descriptor_beat_reg   <= 1'b0;
    end else begin
      if (slot_push) begin
        push_ptr_reg <= push_ptr_reg + 1'b1;
      end
      if (drain_full) begin
        drain_ptr_reg <= drain_ptr_reg + 1'b1;
      end
      if (aw_load_descriptor) begin
        aw_ptr_reg <= aw_ptr_reg + 1'b1;
      end
      if (descriptor_done) begin
        w_ptr_reg             <= w_ptr_reg + 1'b1;
        descriptor_loaded_reg <= 1'b0;
      end else if (descriptor_read) begin
        descriptor_loaded_reg <= 1'b1;
      end
      if (slot_filled) begin
        fill_ptr_reg <= fill_ptr_reg + 1'b1;
      end
      if (aw_accept) begin
        aw_valid_reg <= 1'b0;
      end else if (aw_load_descriptor || aw_load_payload) begin
        aw_valid_reg <= 1'b1;
      end
      if (w_accept && w_descriptor) begin
        descriptor_beat_reg <= !descriptor_beat_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (slot_push) begin
      slot_index_reg[push_index] <= s_slot_reference[`CFX_UNS_SLOT_INDEX];
      payload_reg[push_index]    <= s_slot_payload;
      frame_reg[push_index]      <= s_slot_frame;
      drained_reg[push_index]    <= 1'b0;
      error_reg[push_index]      <= 1'b0;
    end
    if (drain_take) begin
      if (payload_error_last) begin
        drained_reg[drain_index] <= 1'b1;
      end
      if (payload_error) begin
        error_reg[drain_index] <= 1'b1;
      end
    end

    if (aw_load_descriptor) begin
      aw_addr_reg       <= {descriptor_page, {PAGE_OFFSET_W{1'b0}}};
      aw_len_reg        <= DESCRIPTOR_LEN;
      aw_descriptor_reg <= 1'b1;
      aw_last_reg       <= 1'b0;
    end else if (aw_load_payload) begin
      aw_addr_reg       <= s_aw_addr;
      aw_len_reg        <= s_aw_len;
      aw_descriptor_reg <= 1'b0;
      aw_last_reg       <= s_aw_last;
    end
  end

endmodule
