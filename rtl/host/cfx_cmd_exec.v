// ============================================================================
// cfx_cmd_exec.v : command checks, scatter load and tracker handover
// ============================================================================
`include "cfx_defs.vh"

module cfx_cmd_exec #(
    parameter EXCH_LOG2   = 12,
    parameter MAX_PAYLOAD = 2112
) (
    input wire clk,
    input wire rst,

    // ---- Entries from the fetcher --------------------------------------------
    input  wire                s_entry_valid,
    output wire                s_entry_ready,
    input  wire [`CFX_CMD_W:0] s_entry_data,

    // ---- Scatter load --------------------------------------------------------
    output wire                       m_load_valid,
    input  wire                       m_load_ready,
    output wire [`CFX_AXI_ADDR_W-1:0] m_load_list_addr,
    output wire [               15:0] m_load_count,
    output wire [ `CFX_SCATTER_W-1:0] m_load_base,
    input  wire                       s_load_done,
    input  wire                       s_load_error,

    // ---- Sequence tracker ----------------------------------------------------
    output wire                         m_host_valid,
    input  wire                         m_host_ready,
    output wire [`CFX_CMD_OPCODE_W-1:0] m_host_opcode,
    output wire [       `CFX_ESB_W-1:0] m_host_rx_id,
    output wire [                 31:0] m_host_tag,
    output wire [      `CFX_BUFD_W-1:0] m_host_bufd,

    // ---- Transmit sequencer --------------------------------------------------
    output wire                  m_send_valid,
    input  wire                  m_send_ready,
    output wire [`CFX_CMD_W-1:0] m_send_data,

    // ---- Own command errors --------------------------------------------------
    output wire                  m_error_valid,
    input  wire                  m_error_ready,
    output wire [`CFX_CPL_W-1:0] m_error_data,
    input  wire                  command_done,

    output wire load_error,
    output wire busy
);

  localparam [`CFX_SCATTER_W+3:0] SCATTER_LIMIT = `CFX_SCATTER_ENTRIES;
  localparam [4:0] PAGE_SHIFT_MIN = 5'd12;
  localparam [4:0] PAGE_SHIFT_MAX = 5'd16;
  localparam PENDING_W = 6;
  localparam [PENDING_W-1:0] PENDING_MAX = {PENDING_W{1'b1}};

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_DECIDE = 3'd1;
  localparam [STATE_W-1:0] STATE_LOAD = 3'd2;
  localparam [STATE_W-1:0] STATE_LOAD_WAIT = 3'd3;
  localparam [STATE_W-1:0] STATE_HOST = 3'd4;
  localparam [STATE_W-1:0] STATE_ERROR = 3'd5;
  localparam [STATE_W-1:0] STATE_SEND = 3'd6;

  localparam ENTRY_W = `CFX_CMD_W;
  localparam [31:0] FRAME_LIMIT = MAX_PAYLOAD;
  localparam [31:0] SEQUENCE_LIMIT = {8'd0, `CFX_TX_LENGTH_MAX};

  // ---- Command fields --------------------------------------------------------------
  reg  [          ENTRY_W-1:0] entry_reg;
  reg                          read_error_reg;

  wire                         entry_take;
  wire [`CFX_CMD_OPCODE_W-1:0] opcode;
  wire [                 15:0] rx_id;
  wire [                 31:0] tag;
  wire [                 31:0] length;
  wire [                  4:0] page_shift;
  wire [                 15:0] first_offset;
  wire [   `CFX_SCATTER_W-1:0] scatter_base;
  wire [                 15:0] page_count;
  wire [  `CFX_AXI_ADDR_W-1:0] list_addr;

  assign opcode       = entry_reg[`CFX_CMD_OPCODE];
  assign rx_id        = entry_reg[`CFX_CMD_RX_ID];
  assign tag          = entry_reg[`CFX_CMD_TAG];
  assign length       = entry_reg[`CFX_CMD_LENGTH];
  assign page_shift   = entry_reg[`CFX_CMD_PAGE_SHIFT];
  assign first_offset = entry_reg[`CFX_CMD_FIRST_OFFSET];
  assign scatter_base = entry_reg[`CFX_CMD_SCATTER_BASE];
  assign page_count   = entry_reg[`CFX_CMD_PAGE_COUNT];
  assign list_addr    = entry_reg[`CFX_CMD_LIST_ADDR];

  // ---- Range checks, first stage ---------------------------------------------------
  // These are taken from the entry as it is accepted, so the decision follows
  // in the next cycle.
  reg  [`CFX_SCATTER_W+3:0] scatter_end_reg;
  reg  [              32:0] buffer_end_reg;
  reg  [              31:0] page_bytes_reg;
  reg                       shift_ok_reg;
  reg                       first_ok_reg;
  reg                       count_ok_reg;
  reg                       rx_id_ok_reg;
  reg                       sequence_length_ok_reg;
  reg                       frame_length_ok_reg;

  wire [              15:0] incoming_rx_id;
  wire [              31:0] incoming_length;
  wire [               4:0] incoming_shift;
  wire [              15:0] incoming_first;
  wire [`CFX_SCATTER_W-1:0] incoming_base;
  wire [              15:0] incoming_count;
  wire [              31:0] page_bytes;
  wire [              15:0] first_page_rest;

  assign incoming_rx_id  = s_entry_data[`CFX_CMD_RX_ID];
  assign incoming_length = s_entry_data[`CFX_CMD_LENGTH];
  assign incoming_shift  = s_entry_data[`CFX_CMD_PAGE_SHIFT];
  assign incoming_first  = s_entry_data[`CFX_CMD_FIRST_OFFSET];
  assign incoming_base   = s_entry_data[`CFX_CMD_SCATTER_BASE];
  assign incoming_count  = s_entry_data[`CFX_CMD_PAGE_COUNT];
  assign page_bytes      = {16'd0, incoming_count} << incoming_shift;
  assign first_page_rest = incoming_first >> incoming_shift;

  always @(posedge clk) begin
    if (entry_take) begin
      scatter_end_reg <= {4'd0, incoming_base} + {{(`CFX_SCATTER_W - 12) {1'b0}}, incoming_count};
      buffer_end_reg <= {17'd0, incoming_first} + {1'b0, incoming_length};
      page_bytes_reg <= page_bytes;
      shift_ok_reg <= (incoming_shift >= PAGE_SHIFT_MIN) && (incoming_shift <= PAGE_SHIFT_MAX);
      first_ok_reg <= first_page_rest == 16'd0;
      count_ok_reg <= incoming_count != 16'd0;
      rx_id_ok_reg <= (incoming_rx_id >> EXCH_LOG2) == 16'd0;
      sequence_length_ok_reg <= (incoming_length != 32'd0) && (incoming_length <= SEQUENCE_LIMIT);
      frame_length_ok_reg <= incoming_length <= FRAME_LIMIT;
    end
  end

  // ---- Range checks, second stage --------------------------------------------------
  wire range_ok;

  assign range_ok = shift_ok_reg && first_ok_reg && count_ok_reg &&
      (scatter_end_reg <= SCATTER_LIMIT) && (buffer_end_reg <= {1'b0, page_bytes_reg});

  // ---- Control -------------------------------------------------------------------
  // An error entry waits until every command handed to the tracker has its
  // completion, so completions of commands follow the ring order.
  reg  [  STATE_W-1:0] state_reg;
  reg  [  STATE_W-1:0] state_next;
  reg  [          7:0] reason_reg;
  reg  [          7:0] reason_next;
  reg  [PENDING_W-1:0] pending_reg;
  reg  [PENDING_W-1:0] pending_next;

  wire                 host_take;
  wire                 load_take;
  wire                 is_post;
  wire                 is_tracker_op;
  wire                 is_sequence;
  wire                 is_frame;
  wire                 send_take;

  assign entry_take = s_entry_valid && (state_reg == STATE_IDLE);
  assign load_take = (state_reg == STATE_LOAD) && m_load_ready;
  assign host_take = (state_reg == STATE_HOST) && (pending_reg != PENDING_MAX) && m_host_ready;
  assign is_post = opcode == `CFX_CMD_POST_BUFFER;
  assign is_tracker_op = (opcode == `CFX_CMD_ABORT_EXCHANGE) || (opcode == `CFX_CMD_CLOSE_EXCHANGE);
  assign is_sequence = opcode == `CFX_CMD_SEND_SEQUENCE;
  assign is_frame = opcode == `CFX_CMD_SEND_FRAME;
  assign send_take = (state_reg == STATE_SEND) && m_send_ready;

  always @(*) begin
    state_next  = state_reg;
    reason_next = reason_reg;

    case (state_reg)
      STATE_IDLE: begin
        if (entry_take) begin
          state_next = STATE_DECIDE;
        end
      end

      STATE_DECIDE: begin
        state_next = STATE_ERROR;
        if (read_error_reg) begin
          reason_next = `CFX_CMDERR_READ;
        end else if (!is_post && !is_tracker_op && !is_sequence && !is_frame) begin
          reason_next = `CFX_CMDERR_OPCODE;
        end else if (!is_frame && !rx_id_ok_reg) begin
          reason_next = `CFX_CMDERR_RX_ID;
        end else if ((is_post && !range_ok) || (is_sequence && !sequence_length_ok_reg) ||
                     (is_frame && !frame_length_ok_reg)) begin
          reason_next = `CFX_CMDERR_RANGE;
        end else if (is_sequence || is_frame) begin
          state_next = STATE_SEND;
        end else if (is_post) begin
          state_next = STATE_LOAD;
        end else begin
          state_next = STATE_HOST;
        end
      end

      STATE_LOAD: begin
        if (load_take) begin
          state_next = STATE_LOAD_WAIT;
        end
      end

      STATE_LOAD_WAIT: begin
        if (s_load_done) begin
          if (s_load_error) begin
            state_next  = STATE_ERROR;
            reason_next = `CFX_CMDERR_READ;
          end else begin
            state_next = STATE_HOST;
          end
        end
      end

      STATE_HOST: begin
        if (host_take) begin
          state_next = STATE_IDLE;
        end
      end

      STATE_SEND: begin
        if (send_take) begin
          state_next = STATE_IDLE;
        end
      end

      STATE_ERROR: begin
        if (m_error_valid && m_error_ready) begin
          state_next = STATE_IDLE;
        end
      end

      default: state_next = STATE_IDLE;
    endcase
  end

  always @(*) begin
    pending_next = pending_reg;
    if (host_take && !command_done) begin
      pending_next = pending_reg + 1'b1;
    end else if (command_done && !host_take && (pending_reg != {PENDING_W{1'b0}})) begin
      pending_next = pending_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg   <= STATE_IDLE;
      reason_reg  <= 8'd0;
      pending_reg <= {PENDING_W{1'b0}};
    end else begin
      state_reg   <= state_next;
      reason_reg  <= reason_next;
      pending_reg <= pending_next;
    end
  end

  always @(posedge clk) begin
    if (entry_take) begin
      entry_reg      <= s_entry_data[ENTRY_W-1:0];
      read_error_reg <= s_entry_data[ENTRY_W];
    end
  end

  // ---- Outputs ---------------------------------------------------------------------
  reg [`CFX_CPL_W-1:0] error_entry;

  always @(*) begin
    error_entry                      = {`CFX_CPL_W{1'b0}};
    error_entry[`CFX_CPL_TYPE]       = `CFX_CPL_COMMAND_ERROR;
    error_entry[`CFX_CPL_REASON]     = reason_reg;
    error_entry[`CFX_CPL_RX_ID]      = rx_id;
    error_entry[`CFX_CPL_CMD_TAG]    = tag;
    error_entry[`CFX_CPL_CMD_OPCODE] = opcode;
  end

  assign s_entry_ready = state_reg == STATE_IDLE;

  assign m_load_valid = state_reg == STATE_LOAD;
  assign m_load_list_addr = list_addr;
  assign m_load_count = page_count;
  assign m_load_base = scatter_base;

  assign m_host_valid = (state_reg == STATE_HOST) && (pending_reg != PENDING_MAX);
  assign m_host_opcode = opcode;
  assign m_host_rx_id = rx_id[`CFX_ESB_W-1:0];
  assign m_host_tag = tag;
  assign m_host_bufd      = is_post ? {1'b1, length, page_shift, first_offset, scatter_base} :
      {`CFX_BUFD_W{1'b0}};

  // Transmit commands are not counted as pending: their TX_DONE or
  // COMMAND_ERROR entries do not keep ring order with other commands.
  assign m_send_valid = state_reg == STATE_SEND;
  assign m_send_data = entry_reg;

  assign m_error_valid = (state_reg == STATE_ERROR) && (pending_reg == {PENDING_W{1'b0}});
  assign m_error_data = error_entry;

  assign load_error = (state_reg == STATE_LOAD_WAIT) && s_load_done && s_load_error;
  assign busy = (state_reg != STATE_IDLE) || (pending_reg != {PENDING_W{1'b0}});


endmodule
