// ============================================================================
// cfx_cpl_writer.v : completion ring entry writes and phase
// ============================================================================
`include "cfx_defs.vh"

module cfx_cpl_writer #(
    parameter INDEX_W = 15
) (
    input wire clk,
    input wire rst,

    input  wire [`CFX_AXI_ADDR_W-1:0] cfg_cpl_base,
    input  wire [                3:0] cfg_cpl_size,
    input  wire [        INDEX_W-1:0] cfg_cpl_consumer,
    output wire [        INDEX_W-1:0] cpl_producer,

    // ---- Entries from the placement engine -----------------------------------
    input  wire                  s_event_valid,
    output wire                  s_event_ready,
    input  wire [`CFX_CPL_W-1:0] s_event_data,

    // ---- Own command errors --------------------------------------------------
    input  wire                  s_error_valid,
    output wire                  s_error_ready,
    input  wire [`CFX_CPL_W-1:0] s_error_data,

    // ---- Completion write requester ------------------------------------------
    output wire                       m_cw_aw_valid,
    input  wire                       m_cw_aw_ready,
    output wire [`CFX_AXI_ADDR_W-1:0] m_cw_aw_addr,
    output wire [                7:0] m_cw_aw_len,
    output wire                       m_cw_w_valid,
    input  wire                       m_cw_w_ready,
    output wire [`CFX_AXI_DATA_W-1:0] m_cw_w_data,
    output wire [`CFX_AXI_STRB_W-1:0] m_cw_w_strb,
    output wire                       m_cw_w_last,
    input  wire                       m_cw_b_valid,
    output wire                       m_cw_b_ready,
    input  wire [                1:0] m_cw_b_resp,

    output wire command_done,
    output wire written,
    output wire write_error,
    output wire busy
);

  localparam ADDR_W = `CFX_AXI_ADDR_W;
  localparam ENTRY_SHIFT = 5;
  localparam OUTSTANDING_W = 6;
  localparam [OUTSTANDING_W-1:0] OUTSTANDING_MAX = 6'd32;

  // ---- Ring index mask -----------------------------------------------------------
  reg     [INDEX_W-1:0] index_mask;
  integer               i;

  always @(*) begin
    for (i = 0; i < INDEX_W; i = i + 1) begin
      index_mask[i] = (i == 0) || (i < cfg_cpl_size);
    end
  end

  // ---- Source selection ------------------------------------------------------------
  // The two sources alternate when both have an entry.
  reg                      last_error_reg;
  reg  [      INDEX_W-1:0] issue_index_reg;
  reg  [      INDEX_W-1:0] issue_index_next;
  reg                      phase_reg;
  reg                      phase_next;
  reg  [      INDEX_W-1:0] producer_reg;
  reg  [      INDEX_W-1:0] producer_next;
  reg  [OUTSTANDING_W-1:0] outstanding_reg;
  reg  [OUTSTANDING_W-1:0] outstanding_next;

  wire                     aw_ready;
  wire                     w_ready;
  wire                     ring_full;
  wire                     can_issue;
  wire                     pick_error;
  wire                     issue;
  wire                     response;
  wire [   `CFX_CPL_W-1:0] entry;
  reg  [   `CFX_CPL_W-1:0] entry_with_phase;
  wire [       ADDR_W-1:0] entry_addr;
  wire [              7:0] event_type;
  wire [              7:0] event_opcode;

  assign ring_full = ((issue_index_reg + 1'b1) & index_mask) == (cfg_cpl_consumer & index_mask);
  assign can_issue = aw_ready && w_ready && !ring_full && (outstanding_reg != OUTSTANDING_MAX);
  assign pick_error = s_error_valid && (!s_event_valid || !last_error_reg);
  assign issue = can_issue && (s_event_valid || s_error_valid);

  assign s_event_ready = can_issue && !pick_error;
  assign s_error_ready = can_issue && pick_error;

  assign entry = pick_error ? s_error_data : s_event_data;

  always @(*) begin
    entry_with_phase                 = entry;
    entry_with_phase[`CFX_CPL_PHASE] = phase_reg;
  end

  assign entry_addr = cfg_cpl_base + {{(ADDR_W - INDEX_W - ENTRY_SHIFT) {1'b0}}, issue_index_reg,
                                      {ENTRY_SHIFT{1'b0}}};

  assign event_type = s_event_data[`CFX_CPL_TYPE];
  // A refused transmit start also writes COMMAND_ERROR, but transmit commands
  // are not counted as pending tracker commands.
  assign event_opcode = s_event_data[`CFX_CPL_CMD_OPCODE];
  assign command_done = s_event_valid && s_event_ready &&
      ((event_type == `CFX_CPL_COMMAND_DONE) || (event_type == `CFX_CPL_COMMAND_ERROR)) &&
      (event_opcode != `CFX_CMD_SEND_SEQUENCE) && (event_opcode != `CFX_CMD_SEND_FRAME);

  // ---- Indices -------------------------------------------------------------------
  // The issue index runs ahead of the producer by the writes in flight. The
  // producer moves only with a write response, in order, as one ID is used.
  assign response = m_cw_b_valid;

  always @(*) begin
    issue_index_next = issue_index_reg;
    phase_next       = phase_reg;
    producer_next    = producer_reg;
    outstanding_next = outstanding_reg;

    if (issue) begin
      issue_index_next = (issue_index_reg + 1'b1) & index_mask;
      if (issue_index_reg == index_mask) begin
        phase_next = !phase_reg;
      end
    end

    if (response) begin
      producer_next = (producer_reg + 1'b1) & index_mask;
    end

    if (issue && !response) begin
      outstanding_next = outstanding_reg + 1'b1;
    end else if (response && !issue) begin
      outstanding_next = outstanding_reg - 1'b1;
    end
  end

  reg written_reg;
  reg write_error_reg;

  always @(posedge clk) begin
    if (rst) begin
      last_error_reg  <= 1'b0;
      issue_index_reg <= {INDEX_W{1'b0}};
      phase_reg       <= 1'b1;
      producer_reg    <= {INDEX_W{1'b0}};
      outstanding_reg <= {OUTSTANDING_W{1'b0}};
      written_reg     <= 1'b0;
      write_error_reg <= 1'b0;
    end else begin
      if (issue) begin
        last_error_reg <= pick_error;
      end
      issue_index_reg <= issue_index_next;
      phase_reg       <= phase_next;
      producer_reg    <= producer_next;
      outstanding_reg <= outstanding_next;
      written_reg     <= response;
      write_error_reg <= response && (m_cw_b_resp != `CFX_AXI_RESP_OKAY);
    end
  end

  // ---- Address and data slices -----------------------------------------------------
  cfx_axi_slice #(
      .WIDTH(ADDR_W)
  ) aw_slice (
      .clk    (clk),
      .rst    (rst),
      .s_valid(issue),
      .s_ready(aw_ready),
      .s_data (entry_addr),
      .m_valid(m_cw_aw_valid),
      .m_ready(m_cw_aw_ready),
      .m_data (m_cw_aw_addr)
  );

  cfx_axi_slice #(
      .WIDTH(`CFX_CPL_W)
  ) w_slice (
      .clk    (clk),
      .rst    (rst),
      .s_valid(issue),
      .s_ready(w_ready),
      .s_data (entry_with_phase),
      .m_valid(m_cw_w_valid),
      .m_ready(m_cw_w_ready),
      .m_data (m_cw_w_data)
  );

  assign m_cw_aw_len = 8'd0;
  assign m_cw_w_strb = {`CFX_AXI_STRB_W{1'b1}};
  assign m_cw_w_last = 1'b1;
  assign m_cw_b_ready = 1'b1;

  assign cpl_producer = producer_reg;
  assign written = written_reg;
  assign write_error = write_error_reg;
  assign busy = m_cw_aw_valid || m_cw_w_valid || (outstanding_reg != {OUTSTANDING_W{1'b0}}) ||
      written_reg || s_error_valid;

endmodule
