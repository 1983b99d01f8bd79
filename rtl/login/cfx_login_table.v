// ============================================================================
// cfx_login_table.v : login slots, index and liveness
// ============================================================================
`include "cfx_defs.vh"

module cfx_login_table #(
    parameter LOGIN_LOG2 = 9
) (
    input wire clk,
    input wire rst,

    // ---- Records from RX ingress --------------------------------------------
    input  wire                   s_op_valid,
    output wire                   s_op_ready,
    input  wire [`CFX_RXOP_W-1:0] s_op_data,

    // ---- Records to the exchange lookup -------------------------------------
    output wire                   m_op_valid,
    input  wire                   m_op_ready,
    output wire [`CFX_RXOP_W-1:0] m_op_data,
    output wire [ `CFX_LKL_W-1:0] m_op_login,

    // ---- Login commands -----------------------------------------------------
    input  wire                          s_cmd_valid,
    output wire                          s_cmd_ready,
    input  wire [   `CFX_LOGIN_OP_W-1:0] s_cmd_op,
    input  wire [       `CFX_SLOT_W-1:0] s_cmd_slot,
    input  wire [                  23:0] s_cmd_s_id,
    input  wire [`CFX_LOGIN_PARAM_W-1:0] s_cmd_param,
    output wire                          m_cmd_done,
    output wire [  `CFX_LOGIN_ERR_W-1:0] m_cmd_error,

    // ---- Liveness -----------------------------------------------------------
    output wire [           (1<<LOGIN_LOG2)-1:0] live_valid,
    output wire [`CFX_GEN_W*(1<<LOGIN_LOG2)-1:0] live_gen,

    // ---- Sequence tracker ---------------------------------------------------
    input  wire                          s_param_rd_valid,
    input  wire [       `CFX_SLOT_W-1:0] s_param_rd_slot,
    output wire [`CFX_LOGIN_PARAM_W-1:0] m_param_rd_data,
    input  wire                          s_seq_inc_valid,
    input  wire [       `CFX_SLOT_W-1:0] s_seq_inc_slot,
    input  wire [        `CFX_GEN_W-1:0] s_seq_inc_gen,
    input  wire                          s_seq_dec_valid,
    input  wire [       `CFX_SLOT_W-1:0] s_seq_dec_slot,
    input  wire [        `CFX_GEN_W-1:0] s_seq_dec_gen,
    input  wire                          s_seq_query_valid,
    input  wire [       `CFX_SLOT_W-1:0] s_seq_query_slot,
    output wire [                   7:0] m_seq_query_count,
    output wire                          m_stale_valid,
    output wire [       `CFX_SLOT_W-1:0] m_stale_slot,

    // ---- Reclaim pass -------------------------------------------------------
    input wire s_pass_done,

    output wire init_done,
    output wire busy
);

  // ---- Sizes ----------------------------------------------------------------
  localparam LOGINS = 1 << LOGIN_LOG2;
  localparam SETS = LOGINS / 2;
  localparam SET_W = LOGIN_LOG2 - 1;
  localparam WAYS = `CFX_LOGIN_WAYS;
  localparam WAY_W = 25 + LOGIN_LOG2;
  localparam WAY_VALID = WAY_W - 1;
  localparam WAY_S_ID_LSB = LOGIN_LOG2;
  localparam ROW_W = WAYS * WAY_W;
  localparam PARAM_W = `CFX_LOGIN_PARAM_W;
  localparam LOGIN_W = 2 * PARAM_W + 25;
  localparam LOGIN_ACTIVE_LSB = 24;
  localparam FIFO_DEPTH = 8;
  localparam FIFO_COUNT_W = $clog2(FIFO_DEPTH) + 1;
  localparam OUT_W = `CFX_RXOP_W + `CFX_LKL_W;

  localparam [31:0] LAST_SET_INDEX = SETS - 1;
  localparam [31:0] FIFO_DEPTH_COUNT = FIFO_DEPTH;
  localparam [SET_W-1:0] LAST_SET = LAST_SET_INDEX[SET_W-1:0];
  localparam [FIFO_COUNT_W-1:0] FIFO_FULL = FIFO_DEPTH_COUNT[FIFO_COUNT_W-1:0];

  // ---- Index initialisation -------------------------------------------------
  reg             init_active_reg;
  reg             init_active_next;
  reg             init_done_reg;
  reg             init_done_next;
  reg [SET_W-1:0] init_set_reg;
  reg [SET_W-1:0] init_set_next;

  always @(*) begin
    init_active_next = init_active_reg;
    init_done_next   = init_done_reg;
    init_set_next    = init_set_reg;
    if (init_active_reg) begin
      init_set_next = init_set_reg + 1'b1;
      if (init_set_reg == LAST_SET) begin
        init_active_next = 1'b0;
        init_done_next   = 1'b1;
      end
    end
  end

  // ---- Lookup pipeline ------------------------------------------------------
  // S1 reads the index row and compares the CAM, S2 compares the four ways,
  // S3 reads the slot's liveness. Entry is limited by the FIFO places left, so
  // the stages never stall.
  reg                         s1_valid_reg;
  reg                         s1_lookup_reg;
  reg  [     `CFX_RXOP_W-1:0] s1_data_reg;
  reg                         s2_valid_reg;
  reg                         s2_lookup_reg;
  reg  [     `CFX_RXOP_W-1:0] s2_data_reg;
  reg                         s3_valid_reg;
  reg                         s3_lookup_reg;
  reg                         s3_hit_reg;
  reg  [      LOGIN_LOG2-1:0] s3_slot_reg;
  reg  [     `CFX_RXOP_W-1:0] s3_data_reg;

  wire                        op_accept;
  wire                        op_lookup;
  // Only the S_ID of a record header is looked at here, and only the low
  // LOGIN_LOG2-1 bits of its login set.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      `CFX_HDR_W-1:0] s1_header;
  wire [      `CFX_HDR_W-1:0] s2_header;
  wire [`CFX_LOGIN_SET_W-1:0] s1_login_set;
  wire [     `CFX_SLOT_W-1:0] param_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    FIFO_COUNT_W-1:0] fifo_count;
  wire [    FIFO_COUNT_W-1:0] in_flight;
  wire                        hold;

  assign op_lookup = (s_op_data[`CFX_RXOP_KIND] == `CFX_OP_HEADER) &&
      ((s_op_data[`CFX_RXOP_CLASS] == `CFX_CLASS_CONTEXT) ||
       (s_op_data[`CFX_RXOP_CLASS] == `CFX_CLASS_ABTS));

  assign in_flight = fifo_count + {{(FIFO_COUNT_W - 1) {1'b0}}, s1_valid_reg} +
      {{(FIFO_COUNT_W - 1) {1'b0}}, s2_valid_reg} + {{(FIFO_COUNT_W - 1) {1'b0}}, s3_valid_reg};

  assign s_op_ready = !rst && init_done_reg && !hold && (in_flight < FIFO_FULL);
  assign op_accept = s_op_valid && s_op_ready;

  assign s1_header = s1_data_reg[`CFX_RXOP_HDR];
  assign s2_header = s2_data_reg[`CFX_RXOP_HDR];
  assign s1_login_set = s1_data_reg[`CFX_RXOP_LOGIN_SET];

  // ---- Login index RAM ------------------------------------------------------
  // One port for initialisation, lookups and commands. Commands use it only in
  // cycles when S1 holds no lookup.
  wire             index_lookup;
  wire             cmd_index_read;
  wire             cmd_index_write;
  wire [SET_W-1:0] cmd_index_set;
  wire [ROW_W-1:0] cmd_index_wdata;
  wire [ROW_W-1:0] index_rdata;
  reg  [SET_W-1:0] index_addr;

  assign index_lookup = s1_valid_reg && s1_lookup_reg;

  always @(*) begin
    if (init_active_reg) begin
      index_addr = init_set_reg;
    end else if (index_lookup) begin
      index_addr = s1_login_set[SET_W-1:0];
    end else begin
      index_addr = cmd_index_set;
    end
  end

  cfx_ram_sp #(
      .DEPTH(SETS),
      .WIDTH(ROW_W)
  ) index_ram (
      .clk  (clk),
      .en   (init_active_reg || index_lookup || cmd_index_read || cmd_index_write),
      .we   (init_active_reg || cmd_index_write),
      .addr (index_addr),
      .wdata(init_active_reg ? {ROW_W{1'b0}} : cmd_index_wdata),
      .rdata(index_rdata)
  );

  // ---- CAM ------------------------------------------------------------------
  wire [`CFX_LOGIN_CAM_ENTRIES-1:0] cam_match;
  wire                              cam_hit;
  wire [            LOGIN_LOG2-1:0] cam_hit_slot;
  wire [`CFX_LOGIN_CAM_ENTRIES-1:0] cam_valid;
  wire [                      23:0] cmd_cam_s_id;
  wire                              cam_write;
  wire [`CFX_LOGIN_CAM_ENTRIES-1:0] cam_write_entry;
  wire                              cam_write_live;

  cfx_login_cam #(
      .LOGIN_LOG2(LOGIN_LOG2)
  ) cam (
      .clk          (clk),
      .rst          (rst),
      .compare_s_id (index_lookup ? s1_header[`CFX_HDR_S_ID] : cmd_cam_s_id),
      .match        (cam_match),
      .hit          (cam_hit),
      .hit_slot     (cam_hit_slot),
      .entry_valid  (cam_valid),
      .s_write_valid(cam_write),
      .s_write_entry(cam_write_entry),
      .s_write_live (cam_write_live),
      .s_write_s_id (cmd_cam_s_id),
      .s_write_slot (s_cmd_slot[LOGIN_LOG2-1:0])
  );

  // ---- Way compare ----------------------------------------------------------
  reg     [LOGIN_LOG2-1:0] way_slot;
  reg                      way_hit;

  integer                  way;

  always @(*) begin
    way_hit  = 1'b0;
    way_slot = {LOGIN_LOG2{1'b0}};
    for (way = 0; way < WAYS; way = way + 1) begin
      if (index_rdata[way*WAY_W+WAY_VALID] &&
          (index_rdata[way*WAY_W+WAY_S_ID_LSB+:24] == s2_header[`CFX_HDR_S_ID])) begin
        way_hit  = 1'b1;
        way_slot = way_slot | index_rdata[way*WAY_W+:LOGIN_LOG2];
      end
    end
  end

  // ---- Liveness -------------------------------------------------------------
  wire live_update;
  wire live_value;

  cfx_login_live #(
      .LOGIN_LOG2(LOGIN_LOG2)
  ) live (
      .clk           (clk),
      .rst           (rst),
      .s_update_valid(live_update),
      .s_update_slot (s_cmd_slot[LOGIN_LOG2-1:0]),
      .s_update_live (live_value),
      .live_valid    (live_valid),
      .live_gen      (live_gen)
  );

  // ---- Login result ---------------------------------------------------------
  reg [ `CFX_LKL_W-1:0] login_result;
  reg [`CFX_SLOT_W-1:0] result_slot;

  always @(*) begin
    result_slot                 = {`CFX_SLOT_W{1'b0}};
    result_slot[LOGIN_LOG2-1:0] = s3_slot_reg;
    login_result                = {`CFX_LKL_W{1'b0}};
    if (s3_lookup_reg) begin
      if (s3_hit_reg) begin
        login_result[`CFX_LKL_HIT]  = 1'b1;
        login_result[`CFX_LKL_SLOT] = result_slot;
        login_result[`CFX_LKL_GEN]  = live_gen[s3_slot_reg*`CFX_GEN_W+:`CFX_GEN_W];
      end else begin
        login_result[`CFX_LKL_DROP] = `CFX_DROP_NO_LOGIN;
      end
    end
  end

  // ---- Output FIFO ----------------------------------------------------------
  wire [OUT_W-1:0] fifo_out;

  // Room is reserved at entry, so a push never meets a full FIFO; the bound
  // checker asserts it on this ready.
  /* verilator lint_off UNUSEDSIGNAL */
  wire             fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  cfx_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(OUT_W)
  ) out_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s3_valid_reg),
      .s_ready(fifo_ready),
      .s_data ({s3_data_reg, login_result}),
      .m_valid(m_op_valid),
      .m_ready(m_op_ready),
      .m_data (fifo_out),
      .count  (fifo_count)
  );

  assign m_op_data  = fifo_out[OUT_W-1:`CFX_LKL_W];
  assign m_op_login = fifo_out[`CFX_LKL_W-1:0];

  // ---- Login RAM ------------------------------------------------------------
  // Parameter reads of the sequence tracker always win the port. A slot
  // number above the build's count is never read, so its upper bits are
  // not decoded.
  wire               cmd_login_read;
  wire               cmd_login_write;
  wire [LOGIN_W-1:0] cmd_login_wdata;
  wire [LOGIN_W-1:0] login_rdata;

  cfx_ram_sp #(
      .DEPTH(LOGINS),
      .WIDTH(LOGIN_W)
  ) login_ram (
      .clk  (clk),
      .en   (s_param_rd_valid || cmd_login_read || cmd_login_write),
      .we   (!s_param_rd_valid && cmd_login_write),
      .addr (s_param_rd_valid ? param_slot[LOGIN_LOG2-1:0] : s_cmd_slot[LOGIN_LOG2-1:0]),
      .wdata(cmd_login_wdata),
      .rdata(login_rdata)
  );

  assign param_slot = s_param_rd_slot;
  assign m_param_rd_data = login_rdata[LOGIN_ACTIVE_LSB+:PARAM_W];

  // ---- Commands -------------------------------------------------------------
  wire cmd_busy;

  cfx_login_cmd #(
      .LOGIN_LOG2(LOGIN_LOG2)
  ) cmd (
      .clk              (clk),
      .rst              (rst),
      .init_done        (init_done_reg),
      .s_cmd_valid      (s_cmd_valid),
      .s_cmd_ready      (s_cmd_ready),
      .s_cmd_op         (s_cmd_op),
      .s_cmd_slot       (s_cmd_slot),
      .s_cmd_s_id       (s_cmd_s_id),
      .s_cmd_param      (s_cmd_param),
      .m_cmd_done       (m_cmd_done),
      .m_cmd_error      (m_cmd_error),
      .m_stale_valid    (m_stale_valid),
      .m_stale_slot     (m_stale_slot),
      .s_pass_done      (s_pass_done),
      .lookup_in_index  (index_lookup),
      .lookup_in_compare(s2_valid_reg && s2_lookup_reg),
      .hold             (hold),
      .index_read       (cmd_index_read),
      .index_write      (cmd_index_write),
      .index_set        (cmd_index_set),
      .index_wdata      (cmd_index_wdata),
      .index_rdata      (index_rdata),
      .cam_s_id         (cmd_cam_s_id),
      .cam_match        (cam_match),
      .cam_valid        (cam_valid),
      .cam_write        (cam_write),
      .cam_write_entry  (cam_write_entry),
      .cam_write_live   (cam_write_live),
      .param_read       (s_param_rd_valid),
      .login_read       (cmd_login_read),
      .login_write      (cmd_login_write),
      .login_wdata      (cmd_login_wdata),
      .login_rdata      (login_rdata),
      .live_valid       (live_valid),
      .live_update      (live_update),
      .live_value       (live_value),
      .busy             (cmd_busy)
  );

  // ---- Sequence counters ----------------------------------------------------
  cfx_login_seq_count #(
      .LOGIN_LOG2(LOGIN_LOG2)
  ) seq_count (
      .clk              (clk),
      .rst              (rst),
      .s_seq_inc_valid  (s_seq_inc_valid),
      .s_seq_inc_slot   (s_seq_inc_slot),
      .s_seq_inc_gen    (s_seq_inc_gen),
      .s_seq_dec_valid  (s_seq_dec_valid),
      .s_seq_dec_slot   (s_seq_dec_slot),
      .s_seq_dec_gen    (s_seq_dec_gen),
      .s_seq_query_valid(s_seq_query_valid),
      .s_seq_query_slot (s_seq_query_slot),
      .m_seq_query_count(m_seq_query_count),
      .s_clear_valid    (live_update),
      .s_clear_slot     (s_cmd_slot[LOGIN_LOG2-1:0]),
      .live_gen         (live_gen)
  );

  // ---- Registers ------------------------------------------------------------
  always @(posedge clk) begin
    if (op_accept) begin
      s1_data_reg <= s_op_data;
    end
    s2_data_reg <= s1_data_reg;
    s3_data_reg <= s2_data_reg;
    s3_slot_reg <= cam_hit ? cam_hit_slot : way_slot;
  end

  always @(posedge clk) begin
    if (rst) begin
      init_active_reg <= 1'b1;
      init_done_reg   <= 1'b0;
      init_set_reg    <= {SET_W{1'b0}};
      s1_valid_reg    <= 1'b0;
      s1_lookup_reg   <= 1'b0;
      s2_valid_reg    <= 1'b0;
      s2_lookup_reg   <= 1'b0;
      s3_valid_reg    <= 1'b0;
      s3_lookup_reg   <= 1'b0;
      s3_hit_reg      <= 1'b0;
    end else begin
      init_active_reg <= init_active_next;
      init_done_reg   <= init_done_next;
      init_set_reg    <= init_set_next;
      s1_valid_reg    <= op_accept;
      s1_lookup_reg   <= op_accept && op_lookup;
      s2_valid_reg    <= s1_valid_reg;
      s2_lookup_reg   <= s1_valid_reg && s1_lookup_reg;
      s3_valid_reg    <= s2_valid_reg;
      s3_lookup_reg   <= s2_valid_reg && s2_lookup_reg;
      s3_hit_reg      <= cam_hit || way_hit;
    end
  end

  assign init_done = init_done_reg;

  assign busy = init_active_reg || s1_valid_reg || s2_valid_reg || s3_valid_reg ||
      m_op_valid || cmd_busy;

endmodule
