// ============================================================================
// cfx_regs.v : APB register file, drop counters and interrupt
// ============================================================================
`include "cfx_defs.vh"

module cfx_regs #(
    parameter EXCH_LOG2   = 12,
    parameter LOGIN_LOG2  = 9,
    parameter MAX_PAYLOAD = 2112
) (
    input wire clk,
    input wire rst,

    // ---- APB ---------------------------------------------------------------
    input  wire [`CFX_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [               31:0] s_apb_pwdata,
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    // ---- Configuration -----------------------------------------------------
    output wire                       cfg_rx_enable,
    output wire                       cfg_cmd_enable,
    output wire [               23:0] cfg_port_id,
    output wire [                7:0] cfg_fcp_type,
    output wire [               23:0] cfg_tick_period,
    output wire [`CFX_AXI_ADDR_W-1:0] cfg_cmd_base,
    output wire [                3:0] cfg_cmd_size,
    output wire [               11:0] cfg_cmd_producer,
    output wire [`CFX_AXI_ADDR_W-1:0] cfg_cpl_base,
    output wire [                3:0] cfg_cpl_size,
    output wire [               14:0] cfg_cpl_consumer,
    output wire [`CFX_AXI_ADDR_W-1:0] cfg_uns_base,
    output wire [                3:0] cfg_uns_size,
    output wire [               11:0] cfg_uns_consumer,

    // ---- Status ------------------------------------------------------------
    input wire        init_done,
    input wire        idle,
    input wire [11:0] cmd_consumer,
    input wire [14:0] cpl_producer,
    input wire [11:0] uns_producer,
    input wire        event_completion,
    input wire        event_unsolicited,
    input wire        event_axi_error,

    // ---- Drop and accept events --------------------------------------------
    input wire                   s_rx_drop_valid,
    input wire [`CFX_DROP_W-1:0] s_rx_drop_reason,
    input wire                   s_tracker_drop_valid,
    input wire [`CFX_DROP_W-1:0] s_tracker_drop_reason,
    input wire                   s_tracker_accept_valid,

    // ---- Timer wheel -------------------------------------------------------
    input wire [`CFX_TIMER_NOW_W-1:0] timer_now,
    input wire                        s_timer_check_valid,

    // ---- Transmit sequencer ------------------------------------------------
    input wire       tx_frame,
    input wire [4:0] tx_active_count,
    input wire [5:0] tx_waiting_count,
    input wire [5:0] tx_started_count,

    // ---- Login commands ----------------------------------------------------
    output wire                          m_cmd_valid,
    input  wire                          m_cmd_ready,
    output wire [   `CFX_LOGIN_OP_W-1:0] m_cmd_op,
    output wire [       `CFX_SLOT_W-1:0] m_cmd_slot,
    output wire [                  23:0] m_cmd_s_id,
    output wire [`CFX_LOGIN_PARAM_W-1:0] m_cmd_param,
    input  wire                          s_cmd_done,
    input  wire [  `CFX_LOGIN_ERR_W-1:0] s_cmd_error,

    output wire irq,
    output wire busy
);

  // ---- Constants ---------------------------------------------------------------
  localparam COUNTER_W = 32;
  localparam DROPS = `CFX_DROP_COUNT;
  localparam SEQ_LOG2 = (EXCH_LOG2 - 2 < 6) ? 6 : EXCH_LOG2 - 2;
  localparam CMD_INDEX_W = 12;
  localparam CPL_INDEX_W = 15;
  localparam UNS_INDEX_W = 12;
  localparam CMD_ALIGN = 6;
  localparam CPL_ALIGN = 5;
  localparam UNS_ALIGN = `CFX_UNS_SLOT_SHIFT;
  localparam ADDR_W = `CFX_AXI_ADDR_W;
  localparam IRQ_W = `CFX_IRQ_W;

  localparam [31:0] BUILD_VALUE = {
    4'd0, MAX_PAYLOAD[11:0], 4'd0, SEQ_LOG2[3:0], LOGIN_LOG2[3:0], EXCH_LOG2[3:0]
  };
  localparam [7:0] FCP_TYPE_RESET = `CFX_TYPE_FCP_DEFAULT;
  localparam [23:0] TICK_PERIOD_RESET = 24'd320;
  localparam [`CFX_APB_ADDR_W-1:0] DROP_BASE = `CFX_REG_DROP_BASE;

  // ---- APB timing ----------------------------------------------------------------
  // Data and error are prepared in the setup phase and PREADY is raised for the
  // access phase. An access phase that finds PREADY low, such as one whose setup
  // phase fell into reset, waits one cycle.
  reg         pready_reg;
  reg         pready_next;
  reg  [31:0] prdata_reg;
  reg  [31:0] prdata_next;
  reg         pslverr_reg;
  reg         pslverr_next;

  wire        apb_setup;
  wire        apb_access;
  wire        apb_write;

  assign apb_setup     = s_apb_psel && !pready_reg;
  assign apb_access    = s_apb_psel && s_apb_penable && pready_reg;
  assign apb_write     = apb_access && s_apb_pwrite;

  assign s_apb_prdata  = prdata_reg;
  assign s_apb_pready  = pready_reg;
  assign s_apb_pslverr = pslverr_reg;

  // ---- Address decode ----------------------------------------------------------
  wire [`CFX_APB_ADDR_W-1:0] address;
  wire                       drop_window;
  wire [    `CFX_DROP_W-1:0] drop_index;
  reg                        mapped;

  assign address     = s_apb_paddr;
  assign drop_window = (address[11:6] == DROP_BASE[11:6]) && (address[1:0] == 2'b00);
  assign drop_index  = address[5:2];

  always @(*) begin
    case (address)
      `CFX_REG_ID, `CFX_REG_BUILD, `CFX_REG_CONTROL, `CFX_REG_STATUS, `CFX_REG_PORT_ID,
      `CFX_REG_FCP_TYPE, `CFX_REG_TICK_PERIOD, `CFX_REG_IRQ_STATUS, `CFX_REG_IRQ_MASK,
      `CFX_REG_CMD_BASE_LO, `CFX_REG_CMD_BASE_HI, `CFX_REG_CMD_SIZE, `CFX_REG_CMD_PRODUCER,
      `CFX_REG_CMD_CONSUMER, `CFX_REG_CPL_BASE_LO, `CFX_REG_CPL_BASE_HI, `CFX_REG_CPL_SIZE,
      `CFX_REG_CPL_PRODUCER, `CFX_REG_CPL_CONSUMER, `CFX_REG_UNS_BASE_LO, `CFX_REG_UNS_BASE_HI,
      `CFX_REG_UNS_SIZE, `CFX_REG_UNS_PRODUCER, `CFX_REG_UNS_CONSUMER, `CFX_REG_LOGIN_CMD,
      `CFX_REG_LOGIN_S_ID, `CFX_REG_LOGIN_PARAM_LO, `CFX_REG_LOGIN_PARAM_HI,
      `CFX_REG_LOGIN_STATUS, `CFX_REG_TIMER_NOW, `CFX_REG_TIMER_CHECKS, `CFX_REG_RX_FRAMES,
      `CFX_REG_TX_FRAMES, `CFX_REG_TX_STATUS:
      mapped = 1'b1;
      default: mapped = drop_window;
    endcase
  end

  // ---- Register file -------------------------------------------------------------
  reg  [               1:0] control_reg;
  reg  [               1:0] control_next;
  reg  [              23:0] port_id_reg;
  reg  [              23:0] port_id_next;
  reg  [               7:0] fcp_type_reg;
  reg  [               7:0] fcp_type_next;
  reg  [              23:0] tick_period_reg;
  reg  [              23:0] tick_period_next;
  reg  [         IRQ_W-1:0] irq_status_reg;
  reg  [         IRQ_W-1:0] irq_status_next;
  reg  [         IRQ_W-1:0] irq_mask_reg;
  reg  [         IRQ_W-1:0] irq_mask_next;
  reg                       irq_reg;
  reg  [ADDR_W-1:CMD_ALIGN] cmd_base_reg;
  reg  [ADDR_W-1:CMD_ALIGN] cmd_base_next;
  reg  [               3:0] cmd_size_reg;
  reg  [               3:0] cmd_size_next;
  reg  [   CMD_INDEX_W-1:0] cmd_producer_reg;
  reg  [   CMD_INDEX_W-1:0] cmd_producer_next;
  reg  [ADDR_W-1:CPL_ALIGN] cpl_base_reg;
  reg  [ADDR_W-1:CPL_ALIGN] cpl_base_next;
  reg  [               3:0] cpl_size_reg;
  reg  [               3:0] cpl_size_next;
  reg  [   CPL_INDEX_W-1:0] cpl_consumer_reg;
  reg  [   CPL_INDEX_W-1:0] cpl_consumer_next;
  reg  [ADDR_W-1:UNS_ALIGN] uns_base_reg;
  reg  [ADDR_W-1:UNS_ALIGN] uns_base_next;
  reg  [               3:0] uns_size_reg;
  reg  [               3:0] uns_size_next;
  reg  [   UNS_INDEX_W-1:0] uns_consumer_reg;
  reg  [   UNS_INDEX_W-1:0] uns_consumer_next;
  reg  [              23:0] login_s_id_reg;
  reg  [              23:0] login_s_id_next;
  reg  [              63:0] login_param_reg;
  reg  [              63:0] login_param_next;

  wire [         IRQ_W-1:0] irq_events;
  wire                      login_done_event;

  always @(*) begin
    control_next      = control_reg;
    port_id_next      = port_id_reg;
    fcp_type_next     = fcp_type_reg;
    tick_period_next  = tick_period_reg;
    irq_mask_next     = irq_mask_reg;
    cmd_base_next     = cmd_base_reg;
    cmd_size_next     = cmd_size_reg;
    cmd_producer_next = cmd_producer_reg;
    cpl_base_next     = cpl_base_reg;
    cpl_size_next     = cpl_size_reg;
    cpl_consumer_next = cpl_consumer_reg;
    uns_base_next     = uns_base_reg;
    uns_size_next     = uns_size_reg;
    uns_consumer_next = uns_consumer_reg;
    login_s_id_next   = login_s_id_reg;
    login_param_next  = login_param_reg;

    if (apb_write) begin
      case (address)
        `CFX_REG_CONTROL:        control_next = s_apb_pwdata[1:0];
        `CFX_REG_PORT_ID:        port_id_next = s_apb_pwdata[23:0];
        `CFX_REG_FCP_TYPE:       fcp_type_next = s_apb_pwdata[7:0];
        `CFX_REG_TICK_PERIOD:    tick_period_next = s_apb_pwdata[23:0];
        `CFX_REG_IRQ_MASK:       irq_mask_next = s_apb_pwdata[IRQ_W-1:0];
        `CFX_REG_CMD_BASE_LO:    cmd_base_next[31:CMD_ALIGN] = s_apb_pwdata[31:CMD_ALIGN];
        `CFX_REG_CMD_BASE_HI:    cmd_base_next[63:32] = s_apb_pwdata;
        `CFX_REG_CMD_SIZE:       cmd_size_next = s_apb_pwdata[3:0];
        `CFX_REG_CMD_PRODUCER:   cmd_producer_next = s_apb_pwdata[CMD_INDEX_W-1:0];
        `CFX_REG_CPL_BASE_LO:    cpl_base_next[31:CPL_ALIGN] = s_apb_pwdata[31:CPL_ALIGN];
        `CFX_REG_CPL_BASE_HI:    cpl_base_next[63:32] = s_apb_pwdata;
        `CFX_REG_CPL_SIZE:       cpl_size_next = s_apb_pwdata[3:0];
        `CFX_REG_CPL_CONSUMER:   cpl_consumer_next = s_apb_pwdata[CPL_INDEX_W-1:0];
        `CFX_REG_UNS_BASE_LO:    uns_base_next[31:UNS_ALIGN] = s_apb_pwdata[31:UNS_ALIGN];
        `CFX_REG_UNS_BASE_HI:    uns_base_next[63:32] = s_apb_pwdata;
        `CFX_REG_UNS_SIZE:       uns_size_next = s_apb_pwdata[3:0];
        `CFX_REG_UNS_CONSUMER:   uns_consumer_next = s_apb_pwdata[UNS_INDEX_W-1:0];
        `CFX_REG_LOGIN_S_ID:     login_s_id_next = s_apb_pwdata[23:0];
        `CFX_REG_LOGIN_PARAM_LO: login_param_next[31:0] = s_apb_pwdata;
        `CFX_REG_LOGIN_PARAM_HI: login_param_next[63:32] = s_apb_pwdata;
        default:                 ;
      endcase
    end
  end

  // ---- Interrupt -------------------------------------------------------------
  // An event in the cycle of a clearing write keeps its bit set.
  assign irq_events[`CFX_IRQ_COMPLETION]  = event_completion;
  assign irq_events[`CFX_IRQ_UNSOLICITED] = event_unsolicited;
  assign irq_events[`CFX_IRQ_LOGIN_DONE]  = login_done_event;
  assign irq_events[`CFX_IRQ_AXI_ERROR]   = event_axi_error;

  always @(*) begin
    irq_status_next = irq_status_reg | irq_events;
    if (apb_write && (address == `CFX_REG_IRQ_STATUS)) begin
      irq_status_next = (irq_status_reg & ~s_apb_pwdata[IRQ_W-1:0]) | irq_events;
    end
  end

  // ---- Login command -----------------------------------------------------------
  // The command fields are copied at GO, so register writes during a command
  // never disturb the request held to the login table.
  reg                         login_busy_reg;
  reg                         login_busy_next;
  reg                         login_done_reg;
  reg                         login_done_next;
  reg  [`CFX_LOGIN_ERR_W-1:0] login_error_reg;
  reg  [`CFX_LOGIN_ERR_W-1:0] login_error_next;
  reg                         cmd_valid_reg;
  reg                         cmd_valid_next;
  reg  [ `CFX_LOGIN_OP_W-1:0] cmd_op_reg;
  reg  [ `CFX_LOGIN_OP_W-1:0] cmd_op_next;
  reg  [     `CFX_SLOT_W-1:0] cmd_slot_reg;
  reg  [     `CFX_SLOT_W-1:0] cmd_slot_next;
  reg  [                23:0] cmd_s_id_reg;
  reg  [                23:0] cmd_s_id_next;
  reg  [                63:0] cmd_param_reg;
  reg  [                63:0] cmd_param_next;

  wire                        login_start;

  assign login_start = apb_write && (address == `CFX_REG_LOGIN_CMD) &&
      s_apb_pwdata[`CFX_LOGIN_CMD_GO] && !login_busy_reg;
  assign login_done_event = s_cmd_done && login_busy_reg;

  always @(*) begin
    login_busy_next  = login_busy_reg;
    login_done_next  = login_done_reg;
    login_error_next = login_error_reg;
    cmd_valid_next   = cmd_valid_reg;
    cmd_op_next      = cmd_op_reg;
    cmd_slot_next    = cmd_slot_reg;
    cmd_s_id_next    = cmd_s_id_reg;
    cmd_param_next   = cmd_param_reg;

    if (cmd_valid_reg && m_cmd_ready) begin
      cmd_valid_next = 1'b0;
    end

    if (login_done_event) begin
      login_busy_next  = 1'b0;
      login_done_next  = 1'b1;
      login_error_next = s_cmd_error;
    end

    if (login_start) begin
      login_busy_next  = 1'b1;
      login_done_next  = 1'b0;
      login_error_next = `CFX_LOGIN_ERR_NONE;
      cmd_valid_next   = 1'b1;
      cmd_op_next      = s_apb_pwdata[`CFX_LOGIN_CMD_OP];
      cmd_slot_next    = s_apb_pwdata[`CFX_LOGIN_CMD_SLOT];
      cmd_s_id_next    = login_s_id_reg;
      cmd_param_next   = login_param_reg;
    end
  end

  assign m_cmd_valid = cmd_valid_reg;
  assign m_cmd_op    = cmd_op_reg;
  assign m_cmd_slot  = cmd_slot_reg;
  assign m_cmd_s_id  = cmd_s_id_reg;
  assign m_cmd_param = cmd_param_reg;

  // ---- Drop and accept counters ------------------------------------------------
  // Events are registered once before counting. A write clears a counter, and
  // the events counted in the same cycle are kept.
  reg                   rx_drop_valid_reg;
  reg [`CFX_DROP_W-1:0] rx_drop_reason_reg;
  reg                   tracker_drop_valid_reg;
  reg [`CFX_DROP_W-1:0] tracker_drop_reason_reg;
  reg                   accept_valid_reg;
  reg                   timer_check_valid_reg;
  reg                   tx_frame_reg;
  reg [           31:0] tx_frames_reg;

  reg [  COUNTER_W-1:0] drop_count_reg          [0:DROPS-1];
  reg [  COUNTER_W-1:0] rx_frames_reg;
  reg [  COUNTER_W-1:0] rx_frames_next;
  reg [  COUNTER_W-1:0] timer_checks_reg;
  reg [  COUNTER_W-1:0] timer_checks_next;

  genvar g;

  generate
    for (g = 0; g < DROPS; g = g + 1) begin : g_drop
      wire                 rx_hit;
      wire                 tracker_hit;
      wire [          1:0] increment;
      wire [  COUNTER_W:0] sum;
      wire                 clear;
      reg  [COUNTER_W-1:0] count_next;

      assign rx_hit = rx_drop_valid_reg && (rx_drop_reason_reg == g);
      assign tracker_hit = tracker_drop_valid_reg && (tracker_drop_reason_reg == g);
      assign increment = {1'b0, rx_hit} + {1'b0, tracker_hit};
      assign sum = {1'b0, drop_count_reg[g]} + {{(COUNTER_W - 1) {1'b0}}, increment};
      assign clear = apb_write && drop_window && (drop_index == g);

      always @(*) begin
        if (clear) begin
          count_next = {{(COUNTER_W - 2) {1'b0}}, increment};
        end else if (sum[COUNTER_W]) begin
          count_next = {COUNTER_W{1'b1}};
        end else begin
          count_next = sum[COUNTER_W-1:0];
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          drop_count_reg[g] <= {COUNTER_W{1'b0}};
        end else begin
          drop_count_reg[g] <= count_next;
        end
      end
    end
  endgenerate

  always @(*) begin
    if (apb_write && (address == `CFX_REG_RX_FRAMES)) begin
      rx_frames_next = {{(COUNTER_W - 1) {1'b0}}, accept_valid_reg};
    end else if (accept_valid_reg && !(&rx_frames_reg)) begin
      rx_frames_next = rx_frames_reg + 1'b1;
    end else begin
      rx_frames_next = rx_frames_reg;
    end
  end

  always @(*) begin
    if (apb_write && (address == `CFX_REG_TIMER_CHECKS)) begin
      timer_checks_next = {{(COUNTER_W - 1) {1'b0}}, timer_check_valid_reg};
    end else if (timer_check_valid_reg && !(&timer_checks_reg)) begin
      timer_checks_next = timer_checks_reg + 1'b1;
    end else begin
      timer_checks_next = timer_checks_reg;
    end
  end

  // ---- Ring index masks --------------------------------------------------------
  // Index bits at or above a ring's size read as zero. Sizes outside their
  // range act as the nearest limit.
  reg     [CMD_INDEX_W-1:0] cmd_index_mask;
  reg     [CPL_INDEX_W-1:0] cpl_index_mask;
  reg     [UNS_INDEX_W-1:0] uns_index_mask;
  integer                   bit_index;

  always @(*) begin
    for (bit_index = 0; bit_index < CMD_INDEX_W; bit_index = bit_index + 1) begin
      cmd_index_mask[bit_index] = (bit_index == 0) || (bit_index < cmd_size_reg);
    end
    for (bit_index = 0; bit_index < CPL_INDEX_W; bit_index = bit_index + 1) begin
      cpl_index_mask[bit_index] = (bit_index == 0) || (bit_index < cpl_size_reg);
    end
    for (bit_index = 0; bit_index < UNS_INDEX_W; bit_index = bit_index + 1) begin
      uns_index_mask[bit_index] = (bit_index == 0) || (bit_index < uns_size_reg);
    end
  end

  // ---- Read data ---------------------------------------------------------------
  always @(*) begin
    prdata_next  = 32'd0;
    pslverr_next = 1'b0;
    pready_next  = s_apb_psel && !pready_reg;

    if (apb_setup) begin
      pslverr_next = !mapped;
      if (!s_apb_pwrite) begin
        case (address)
          `CFX_REG_ID:             prdata_next = `CFX_REG_ID_VALUE;
          `CFX_REG_BUILD:          prdata_next = BUILD_VALUE;
          `CFX_REG_CONTROL:        prdata_next[1:0] = control_reg;
          `CFX_REG_STATUS: begin
            prdata_next[`CFX_STATUS_INIT_DONE]  = init_done;
            prdata_next[`CFX_STATUS_IDLE]       = idle;
            prdata_next[`CFX_STATUS_LOGIN_BUSY] = login_busy_reg;
          end
          `CFX_REG_PORT_ID:        prdata_next[23:0] = port_id_reg;
          `CFX_REG_FCP_TYPE:       prdata_next[7:0] = fcp_type_reg;
          `CFX_REG_TICK_PERIOD:    prdata_next[23:0] = tick_period_reg;
          `CFX_REG_IRQ_STATUS:     prdata_next[IRQ_W-1:0] = irq_status_reg;
          `CFX_REG_IRQ_MASK:       prdata_next[IRQ_W-1:0] = irq_mask_reg;
          `CFX_REG_CMD_BASE_LO:    prdata_next[31:CMD_ALIGN] = cmd_base_reg[31:CMD_ALIGN];
          `CFX_REG_CMD_BASE_HI:    prdata_next = cmd_base_reg[63:32];
          `CFX_REG_CMD_SIZE:       prdata_next[3:0] = cmd_size_reg;
          `CFX_REG_CMD_PRODUCER:   prdata_next[CMD_INDEX_W-1:0] = cmd_producer_reg & cmd_index_mask;
          `CFX_REG_CMD_CONSUMER:   prdata_next[CMD_INDEX_W-1:0] = cmd_consumer & cmd_index_mask;
          `CFX_REG_CPL_BASE_LO:    prdata_next[31:CPL_ALIGN] = cpl_base_reg[31:CPL_ALIGN];
          `CFX_REG_CPL_BASE_HI:    prdata_next = cpl_base_reg[63:32];
          `CFX_REG_CPL_SIZE:       prdata_next[3:0] = cpl_size_reg;
          `CFX_REG_CPL_PRODUCER:   prdata_next[CPL_INDEX_W-1:0] = cpl_producer & cpl_index_mask;
          `CFX_REG_CPL_CONSUMER:   prdata_next[CPL_INDEX_W-1:0] = cpl_consumer_reg & cpl_index_mask;
          `CFX_REG_UNS_BASE_LO:    prdata_next[31:UNS_ALIGN] = uns_base_reg[31:UNS_ALIGN];
          `CFX_REG_UNS_BASE_HI:    prdata_next = uns_base_reg[63:32];
          `CFX_REG_UNS_SIZE:       prdata_next[3:0] = uns_size_reg;
          `CFX_REG_UNS_PRODUCER:   prdata_next[UNS_INDEX_W-1:0] = uns_producer & uns_index_mask;
          `CFX_REG_UNS_CONSUMER:   prdata_next[UNS_INDEX_W-1:0] = uns_consumer_reg & uns_index_mask;
          `CFX_REG_LOGIN_S_ID:     prdata_next[23:0] = login_s_id_reg;
          `CFX_REG_LOGIN_PARAM_LO: prdata_next = login_param_reg[31:0];
          `CFX_REG_LOGIN_PARAM_HI: prdata_next = login_param_reg[63:32];
          `CFX_REG_LOGIN_STATUS: begin
            prdata_next[`CFX_LOGIN_STATUS_BUSY]  = login_busy_reg;
            prdata_next[`CFX_LOGIN_STATUS_DONE]  = login_done_reg;
            prdata_next[`CFX_LOGIN_STATUS_ERROR] = login_error_reg;
          end
          `CFX_REG_TIMER_NOW:      prdata_next[`CFX_TIMER_NOW_W-1:0] = timer_now;
          `CFX_REG_TIMER_CHECKS:   prdata_next = timer_checks_reg;
          `CFX_REG_RX_FRAMES:      prdata_next = rx_frames_reg;
          `CFX_REG_TX_FRAMES:      prdata_next = tx_frames_reg;
          `CFX_REG_TX_STATUS: begin
            prdata_next[`CFX_TX_STATUS_ACTIVE]  = tx_active_count;
            prdata_next[`CFX_TX_STATUS_WAITING] = tx_waiting_count;
            prdata_next[`CFX_TX_STATUS_STARTED] = tx_started_count;
          end
          default: begin
            if (drop_window) begin
              prdata_next = drop_count_reg[drop_index];
            end
          end
        endcase
      end
    end
  end

  // ---- State -------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      pready_reg              <= 1'b0;
      prdata_reg              <= 32'd0;
      pslverr_reg             <= 1'b0;
      control_reg             <= 2'd0;
      port_id_reg             <= 24'd0;
      fcp_type_reg            <= FCP_TYPE_RESET;
      tick_period_reg         <= TICK_PERIOD_RESET;
      irq_status_reg          <= {IRQ_W{1'b0}};
      irq_mask_reg            <= {IRQ_W{1'b0}};
      irq_reg                 <= 1'b0;
      cmd_base_reg            <= {(ADDR_W - CMD_ALIGN) {1'b0}};
      cmd_size_reg            <= 4'd0;
      cmd_producer_reg        <= {CMD_INDEX_W{1'b0}};
      cpl_base_reg            <= {(ADDR_W - CPL_ALIGN) {1'b0}};
      cpl_size_reg            <= 4'd0;
      cpl_consumer_reg        <= {CPL_INDEX_W{1'b0}};
      uns_base_reg            <= {(ADDR_W - UNS_ALIGN) {1'b0}};
      uns_size_reg            <= 4'd0;
      uns_consumer_reg        <= {UNS_INDEX_W{1'b0}};
      login_s_id_reg          <= 24'd0;
      login_param_reg         <= 64'd0;
      login_busy_reg          <= 1'b0;
      login_done_reg          <= 1'b0;
      login_error_reg         <= `CFX_LOGIN_ERR_NONE;
      cmd_valid_reg           <= 1'b0;
      cmd_op_reg              <= `CFX_LOGIN_OP_INSTALL;
      cmd_slot_reg            <= {`CFX_SLOT_W{1'b0}};
      cmd_s_id_reg            <= 24'd0;
      cmd_param_reg           <= 64'd0;
      rx_drop_valid_reg       <= 1'b0;
      rx_drop_reason_reg      <= `CFX_DROP_NONE;
      tracker_drop_valid_reg  <= 1'b0;
      tracker_drop_reason_reg <= `CFX_DROP_NONE;
      accept_valid_reg        <= 1'b0;
      timer_check_valid_reg   <= 1'b0;
      rx_frames_reg           <= {COUNTER_W{1'b0}};
      timer_checks_reg        <= {COUNTER_W{1'b0}};
      tx_frame_reg            <= 1'b0;
      tx_frames_reg           <= 32'd0;
    end else begin
      pready_reg              <= pready_next;
      prdata_reg              <= prdata_next;
      pslverr_reg             <= pslverr_next;
      control_reg             <= control_next;
      port_id_reg             <= port_id_next;
      fcp_type_reg            <= fcp_type_next;
      tick_period_reg         <= tick_period_next;
      irq_status_reg          <= irq_status_next;
      irq_mask_reg            <= irq_mask_next;
      irq_reg                 <= |(irq_status_next & irq_mask_next);
      cmd_base_reg            <= cmd_base_next;
      cmd_size_reg            <= cmd_size_next;
      cmd_producer_reg        <= cmd_producer_next;
      cpl_base_reg            <= cpl_base_next;
      cpl_size_reg            <= cpl_size_next;
      cpl_consumer_reg        <= cpl_consumer_next;
      uns_base_reg            <= uns_base_next;
      uns_size_reg            <= uns_size_next;
      uns_consumer_reg        <= uns_consumer_next;
      login_s_id_reg          <= login_s_id_next;
      login_param_reg         <= login_param_next;
      login_busy_reg          <= login_busy_next;
      login_done_reg          <= login_done_next;
      login_error_reg         <= login_error_next;
      cmd_valid_reg           <= cmd_valid_next;
      cmd_op_reg              <= cmd_op_next;
      cmd_slot_reg            <= cmd_slot_next;
      cmd_s_id_reg            <= cmd_s_id_next;
      cmd_param_reg           <= cmd_param_next;
      rx_drop_valid_reg       <= s_rx_drop_valid;
      rx_drop_reason_reg      <= s_rx_drop_reason;
      tracker_drop_valid_reg  <= s_tracker_drop_valid;
      tracker_drop_reason_reg <= s_tracker_drop_reason;
      accept_valid_reg        <= s_tracker_accept_valid;
      timer_check_valid_reg   <= s_timer_check_valid;
      rx_frames_reg           <= rx_frames_next;
      timer_checks_reg        <= timer_checks_next;
      tx_frame_reg            <= tx_frame;
      tx_frames_reg           <= tx_frames_reg + {31'd0, tx_frame_reg};
    end
  end

  // ---- Outputs -----------------------------------------------------------------
  assign cfg_rx_enable = control_reg[`CFX_CONTROL_RX_ENABLE];
  assign cfg_cmd_enable = control_reg[`CFX_CONTROL_CMD_ENABLE];
  assign cfg_port_id = port_id_reg;
  assign cfg_fcp_type = fcp_type_reg;
  assign cfg_tick_period = tick_period_reg;
  assign cfg_cmd_base = {cmd_base_reg, {CMD_ALIGN{1'b0}}};
  assign cfg_cmd_size = cmd_size_reg;
  assign cfg_cmd_producer = cmd_producer_reg;
  assign cfg_cpl_base = {cpl_base_reg, {CPL_ALIGN{1'b0}}};
  assign cfg_cpl_size = cpl_size_reg;
  assign cfg_cpl_consumer = cpl_consumer_reg;
  assign cfg_uns_base = {uns_base_reg, {UNS_ALIGN{1'b0}}};
  assign cfg_uns_size = uns_size_reg;
  assign cfg_uns_consumer = uns_consumer_reg;

  assign irq = irq_reg;
  assign busy = pready_reg || cmd_valid_reg || rx_drop_valid_reg || tracker_drop_valid_reg ||
      accept_valid_reg || timer_check_valid_reg || tx_frame_reg;

endmodule
