// ============================================================================
// cfx_seq_tracker.v : context pipeline, ESB and SSB owner
// ============================================================================
`include "cfx_defs.vh"
`include "cfx_tracker_defs.vh"

// The record buses carry fields for other units, the operation record is
// read field by field, and the monitor lanes are observed only by testbench
// monitors.
/* verilator lint_off UNUSEDSIGNAL */
module cfx_seq_tracker #(
    parameter EXCH_LOG2   = 12,
    parameter LOGIN_LOG2  = 9,
    parameter MAX_PAYLOAD = 2112
) (
    input  wire                          clk,
    input  wire                          rst,
    // records from the exchange lookup
    input  wire                          s_op_valid,
    output wire                          s_op_ready,
    input  wire [       `CFX_RXOP_W-1:0] s_op_data,
    input  wire [        `CFX_LKL_W-1:0] s_op_login,
    input  wire [        `CFX_XLU_W-1:0] s_op_lookup,
    // login table
    input  wire [   (1<<LOGIN_LOG2)-1:0] live_valid,
    input  wire [ 4*(1<<LOGIN_LOG2)-1:0] live_gen,
    output wire                          m_param_rd_valid,
    output wire [       `CFX_SLOT_W-1:0] m_param_rd_slot,
    input  wire [`CFX_LOGIN_PARAM_W-1:0] s_param_rd_data,
    output wire                          m_seq_inc_valid,
    output wire [       `CFX_SLOT_W-1:0] m_seq_inc_slot,
    output wire [        `CFX_GEN_W-1:0] m_seq_inc_gen,
    output wire                          m_seq_dec_valid,
    output wire [       `CFX_SLOT_W-1:0] m_seq_dec_slot,
    output wire [        `CFX_GEN_W-1:0] m_seq_dec_gen,
    output wire                          m_seq_query_valid,
    output wire [       `CFX_SLOT_W-1:0] m_seq_query_slot,
    input  wire [                   7:0] s_seq_query_count,
    // exchange lookup
    output wire                          m_commit_valid,
    output wire                          m_commit_keep,
    output wire                          m_delete_valid,
    output wire [        `CFX_ESB_W-1:0] m_delete_esb,
    output wire [    `CFX_TAG_SET_W-1:0] m_delete_set,
    output wire [                   3:0] m_delete_way,
    output wire                          m_delete_in_cam,
    output wire                          m_free_valid,
    output wire [        `CFX_ESB_W-1:0] m_free_esb,
    output wire                          m_end_valid,
    output wire [                  15:0] m_end_frame,
    input  wire                          m_update_ready,
    output wire                          m_close_ahead,
    output wire [ `CFX_TX_END_SLOTS-1:0] m_tx_end_valid,
    output wire [ `CFX_TX_END_ESB_W-1:0] m_tx_end_esb,
    output wire [ `CFX_TX_END_SET_W-1:0] m_tx_end_set,
    input  wire                          s_meet_ahead,
    // host commands
    input  wire                          s_host_valid,
    output wire                          s_host_ready,
    input  wire [ `CFX_CMD_OPCODE_W-1:0] s_host_opcode,
    input  wire [        `CFX_ESB_W-1:0] s_host_rx_id,
    input  wire [                  31:0] s_host_tag,
    input  wire [       `CFX_BUFD_W-1:0] s_host_bufd,
    // unsolicited slots
    output wire                          m_uns_reserve_valid,
    input  wire                          s_uns_reserve_ready,
    input  wire [   `CFX_UNS_SLOT_W-1:0] s_uns_slot,
    // placement records
    output wire                          m_plop_valid,
    input  wire                          m_plop_ready,
    output wire [       `CFX_PLOP_W-1:0] m_plop_data,
    // frame outcomes
    output wire                          m_drop_valid,
    output wire [       `CFX_DROP_W-1:0] m_drop_reason,
    output wire                          m_accept_valid,
    // timer wheel
    input  wire [                  15:0] timer_now,
    input  wire                          s_check_valid,
    output wire                          s_check_ready,
    input  wire [        `CFX_SSB_W-1:0] s_check_ssb,
    input  wire [ `CFX_WHEEL_SLOT_W-1:0] s_check_slot,
    output wire                          m_arm_valid,
    input  wire                          m_arm_ready,
    output wire                          m_arm_set,
    output wire [        `CFX_SSB_W-1:0] m_arm_ssb,
    output wire [ `CFX_WHEEL_SLOT_W-1:0] m_arm_slot,
    output wire [                  15:0] m_arm_now,
    // login reclaim
    input  wire                          s_term_valid,
    output wire                          s_term_ready,
    input  wire [        `CFX_ESB_W-1:0] s_term_esb,
    output wire                          m_map_valid,
    input  wire                          m_map_ready,
    output wire [        `CFX_ESB_W-1:0] m_map_esb,
    output wire [       `CFX_SLOT_W-1:0] m_map_slot,
    output wire                          m_map_set,
    // transmit sequencer
    input  wire                          s_start_valid,
    output wire                          s_start_ready,
    input  wire [                   3:0] s_start_slot,
    input  wire [        `CFX_ESB_W-1:0] s_start_rx_id,
    input  wire [                  31:0] s_start_tag,
    output wire                          m_started_valid,
    output wire [                   3:0] m_started_slot,
    output wire                          m_started_ok,
    output wire [                   7:0] m_started_seq_id,
    output wire [                  15:0] m_started_seq_cnt,
    output wire [                  15:0] m_started_ox_id,
    output wire [                  23:0] m_started_d_id,
    output wire [                  11:0] m_started_frame_size,
    output wire [       `CFX_SLOT_W-1:0] m_started_login_slot,
    output wire [                   7:0] m_started_concurrent,
    output wire                          m_stop_valid,
    output wire [        `CFX_ESB_W-1:0] m_stop_rx_id,
    output wire [                   7:0] m_stop_seq_id,
    input  wire                          s_end_valid,
    output wire                          s_end_ready,
    input  wire                          s_end_frame_only,
    input  wire [                  15:0] s_end_rx_id,
    input  wire [                  31:0] s_end_tag,
    input  wire [                   7:0] s_end_opcode,
    input  wire [                   7:0] s_end_status,
    input  wire [                   3:0] s_end_flags,
    input  wire [                   7:0] s_end_seq_id,
    input  wire [                  15:0] s_end_first_seq_cnt,
    input  wire [                  15:0] s_end_last_seq_cnt,
    input  wire [                  31:0] s_end_bytes,
    input  wire [                  15:0] s_end_ox_id,
    input  wire [                  23:0] s_end_d_id,
    input  wire [       `CFX_SLOT_W-1:0] s_end_login_slot,
    output wire                          busy,
    output wire                          init_done
);

  localparam EXCHANGES = 1 << EXCH_LOG2;
  localparam SEQUENCES = (EXCHANGES / 4 < 64) ? 64 : EXCHANGES / 4;
  localparam SSB_LOG2 = $clog2(SEQUENCES);
  localparam ESB_ROW_W = `CFX_ESB_ROW_W;
  localparam SSB_ROW_W = `CFX_SSB_ROW_W;
  localparam OPR_W = `CFX_OPR_W;
  localparam REC_W = `CFX_REC_COUNT * `CFX_PLOP_W;

  // ---- Pipeline registers ---------------------------------------------------------------
  reg                           e_valid_reg;
  reg                           e_first_reg;
  reg  [             OPR_W-1:0] e_op_reg;
  reg  [         ESB_ROW_W-1:0] e_esb_reg;
  reg  [`CFX_LOGIN_PARAM_W-1:0] e_param_reg;

  reg                           s_valid_reg;
  reg                           s_first_reg;
  reg  [             OPR_W-1:0] s_op_reg;
  reg  [         ESB_ROW_W-1:0] s_esb_reg;
  reg  [`CFX_LOGIN_PARAM_W-1:0] s_param_reg;
  reg                           s_has_ssb_reg;
  reg  [        `CFX_SSB_W-1:0] s_ssb_index_reg;
  reg  [         SSB_ROW_W-1:0] s_ssb_reg;

  reg                           d_valid_reg;
  reg                           d_first_reg;
  reg  [             OPR_W-1:0] d_op_reg;
  reg  [         ESB_ROW_W-1:0] d_esb_reg;
  reg  [`CFX_LOGIN_PARAM_W-1:0] d_param_reg;
  reg                           d_has_ssb_reg;
  reg  [        `CFX_SSB_W-1:0] d_ssb_index_reg;
  reg  [         SSB_ROW_W-1:0] d_ssb_reg;
  reg                           d_live_reg;
  reg  [                   7:0] d_count_reg;

  // write buffers
  wire                          esb_wb_valid_reg;
  wire [        `CFX_ESB_W-1:0] esb_wb_index_reg;
  wire [         ESB_ROW_W-1:0] esb_wb_row_reg;
  wire [                  15:0] esb_wb_frame_reg;
  wire                          ssb_wb_valid_reg;
  wire [        `CFX_SSB_W-1:0] ssb_wb_index_reg;
  wire [         SSB_ROW_W-1:0] ssb_wb_row_reg;
  wire [                  15:0] ssb_wb_frame_reg;

  // held frame
  reg                           held_valid_reg;
  reg  [       `CFX_PLAN_W-1:0] held_plan_reg;
  reg  [        `CFX_HDR_W-1:0] held_hdr_reg;
  reg  [      `CFX_FLAGS_W-1:0] held_flags_reg;
  reg  [         ESB_ROW_W-1:0] held_esb_reg;
  reg                           held_has_ssb_reg;
  reg  [        `CFX_SSB_W-1:0] held_ssb_index_reg;
  reg  [         SSB_ROW_W-1:0] held_ssb_reg;
  reg  [       `CFX_SLOT_W-1:0] held_slot_reg;
  reg  [        `CFX_GEN_W-1:0] held_gen_reg;
  wire                          held_live;
  wire                          held_named;
  wire [        `CFX_ESB_W-1:0] held_esb_index;

  assign held_esb_index = held_plan_reg[`CFX_PLAN_ESB];

  // A frame dropped at its header pass for the state of its exchange or
  // sequence keeps a live copy too, so that a close, abort or login removal
  // in its window decides its drop reason at the end pass.
  assign held_named = held_plan_reg[`CFX_PLAN_KIND] == `CFX_PK_DROP &&
                      (held_plan_reg[`CFX_PLAN_DROP_REASON] == `CFX_DROP_ABORTING ||
                       held_plan_reg[`CFX_PLAN_DROP_REASON] == `CFX_DROP_DISCARD ||
                       held_plan_reg[`CFX_PLAN_DROP_REASON] == `CFX_DROP_STALE ||
                       held_plan_reg[`CFX_PLAN_DROP_REASON] == `CFX_DROP_DUPLICATE);
  assign held_live = held_valid_reg && !held_plan_reg[`CFX_PLAN_OPENS] &&
                     (held_plan_reg[`CFX_PLAN_KIND] == `CFX_PK_SEQ ||
                      (held_plan_reg[`CFX_PLAN_KIND] == `CFX_PK_ABTS &&
                       !held_plan_reg[`CFX_PLAN_OWN_LOGIN]) || held_named);

  // ---- RAMs -------------------------------------------------------------------------------
  wire                 init_running;
  wire                 esb_en;
  wire                 esb_ram_we;
  wire [ESB_ROW_W-1:0] esb_rdata;
  wire                 ssb_en;
  wire                 ssb_ram_we;
  wire [SSB_ROW_W-1:0] ssb_rdata;

  assign init_done = !init_running;


  // ---- SSB free list -------------------------------------------------------------------------
  wire                free_available;
  wire [SSB_LOG2-1:0] free_pop_index;
  wire                free_pop;
  wire [  SSB_LOG2:0] free_count;
  wire                free_push_valid;
  wire                free_push_ready;
  wire [SSB_LOG2-1:0] free_push_index;

  cfx_tracker_free_list #(
      .DEPTH(SEQUENCES)
  ) free_list (
      .clk       (clk),
      .rst       (rst),
      .available (free_available),
      .pop_index (free_pop_index),
      .pop       (free_pop),
      .free_count(free_count),
      .push_valid(free_push_valid),
      .push_ready(free_push_ready),
      .push_index(free_push_index)
  );

  wire [`CFX_ESB_W-1:0] bg_in_esb;

  // ---- Background operations ---------------------------------------------------------------
  wire                  bg_in_valid;
  wire                  bg_in_ready;
  wire                  bg_valid;
  wire                  bg_ready;
  wire [`CFX_ESB_W-1:0] bg_esb;
  wire [           1:0] bg_count;

  cfx_fifo #(
      .DEPTH(2),
      .WIDTH(`CFX_ESB_W)
  ) bg_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(bg_in_valid),
      .s_ready(bg_in_ready),
      .s_data (bg_in_esb),
      .m_valid(bg_valid),
      .m_ready(bg_ready),
      .m_data (bg_esb),
      .count  (bg_count)
  );

  // ---- Write stage -----------------------------------------------------------------------------
  wire                   w_valid;
  wire                   w_first;
  wire                   w_retire;
  wire                   w_esb_we;
  wire [ `CFX_ESB_W-1:0] w_esb_index;
  wire [  ESB_ROW_W-1:0] w_esb_row;
  wire                   w_ssb_we;
  wire [ `CFX_SSB_W-1:0] w_ssb_index;
  wire [  SSB_ROW_W-1:0] w_ssb_row;
  wire                   w_inc_valid;
  wire [`CFX_SLOT_W-1:0] w_login_slot;
  wire [ `CFX_GEN_W-1:0] w_login_gen;
  wire [            1:0] w_dec_count;
  wire [           15:0] w_frame;
  wire                   advance;
  wire                   d_stall;

  assign advance = (!w_valid || w_retire) && !d_stall;

  // ---- Close or abort ahead of W ----------------------------------------------------------------
  // Key header passes wait in the lookup while a close or abort command is
  // offered or has not left W. A frame looked up after the command reached
  // the pipeline then no longer finds the tag that the command deletes.
  reg  w_close_reg;
  wire e_close;
  wire s_close;
  wire d_close;

  function automatic close_op;
    input [OPR_W-1:0] op;
    begin
      close_op = op[`CFX_OPR_KIND] == `CFX_TOP_HOST &&
                 (op[`CFX_OPR_OPCODE] == `CFX_CMD_CLOSE_EXCHANGE ||
                  op[`CFX_OPR_OPCODE] == `CFX_CMD_ABORT_EXCHANGE);
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      w_close_reg <= 1'b0;
    end else if (advance) begin
      w_close_reg <= d_close;
    end
  end

  assign e_close = e_valid_reg && close_op(e_op_reg);
  assign s_close = s_valid_reg && close_op(s_op_reg);
  assign d_close = d_valid_reg && close_op(d_op_reg);
  assign m_close_ahead = (s_host_valid && (s_host_opcode == `CFX_CMD_CLOSE_EXCHANGE ||
                                           s_host_opcode == `CFX_CMD_ABORT_EXCHANGE)) ||
                         e_close || s_close || d_close || (w_valid && w_close_reg);

  // ---- Transmit end of a last sequence ahead ---------------------------------------------------
  // Such an end deletes the tag at W. It is listed to the lookup with its ESB
  // index and tag set from the cycle after it is first offered until it leaves
  // W, and header passes that could meet it wait in the lookup meanwhile. The
  // end waits at issue until no pass that could meet it is still in the
  // lookup (s_meet_ahead) and no frame of its exchange is between its passes.
  // A frame is then handled whole before the end, or looked up after the
  // delete. Ends are listed, issued and retired in order, and the one at the
  // port is the only listed end not yet issued.
  localparam TX_ENDS = `CFX_TX_END_SLOTS;
  localparam TX_END_W = $clog2(TX_ENDS);

  reg  [               TX_ENDS-1:0] tx_end_valid_reg;
  reg  [    TX_ENDS*`CFX_ESB_W-1:0] tx_end_esb_reg;
  reg  [TX_ENDS*`CFX_TAG_SET_W-1:0] tx_end_set_reg;
  reg  [              TX_END_W-1:0] tx_end_list_reg;
  reg  [              TX_END_W-1:0] tx_end_retire_reg;
  reg                               tx_wait_valid_reg;
  reg                               tx_wait_fresh_reg;
  reg  [            `CFX_ESB_W-1:0] tx_wait_esb_reg;
  reg                               w_tx_last_reg;
  wire                              d_tx_last;
  wire                              tx_last_offered;
  wire                              tx_last_list;
  wire                              tx_last_taken;
  wire                              tx_last_retire;
  wire [        `CFX_TAG_SET_W-1:0] tx_last_set;
  wire [      `CFX_LOGIN_SET_W-1:0] tx_last_login_set;
  wire                              e_frame_of_tx_last;
  wire                              s_frame_of_tx_last;
  wire                              d_frame_of_tx_last;
  wire                              tx_last_frame_open;
  wire                              tx_last_hold;
  wire                              gated_start_valid;
  wire                              gated_end_valid;

  function automatic tx_last_op;
    input [OPR_W-1:0] op;
    reg [3:0] flags;
    begin
      flags = op[`CFX_OPR_TX_FLAGS];
      tx_last_op = op[`CFX_OPR_KIND] == `CFX_TOP_TX_END && !op[`CFX_OPR_TX_FRAME_ONLY] &&
                   flags[`CFX_TX_FLAG_LAST_SEQ] && op[`CFX_OPR_TX_STATUS] == 8'd0;
    end
  endfunction

  function automatic header_pass_of;
    input [OPR_W-1:0] op;
    input [`CFX_ESB_W-1:0] index;
    begin
      header_pass_of = op[`CFX_OPR_KIND] == `CFX_TOP_RX_HEADER && op[`CFX_OPR_ESB] == index;
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      w_tx_last_reg <= 1'b0;
    end else if (advance) begin
      w_tx_last_reg <= d_tx_last;
    end
  end

  assign d_tx_last = d_valid_reg && tx_last_op(d_op_reg);
  assign tx_last_offered = s_end_valid && !s_end_frame_only &&
                           s_end_flags[`CFX_TX_FLAG_LAST_SEQ] && s_end_status == 8'd0;

  // The end's D_ID and OX_ID are the exchange's S_ID and OX_ID, whose hash
  // is the set the tag was opened in.
  cfx_rx_hash #(
      .EXCH_LOG2 (EXCH_LOG2),
      .LOGIN_LOG2(LOGIN_LOG2)
  ) tx_last_hash (
      .s_id     (s_end_d_id),
      .ox_id    (s_end_ox_id),
      .tag_set  (tx_last_set),
      .login_set(tx_last_login_set)
  );

  // list, issue and retire; the slot count is a power of two, so the ring
  // pointers wrap by themselves
  assign tx_last_list = tx_last_offered && !tx_wait_valid_reg && !tx_end_valid_reg[tx_end_list_reg];
  assign tx_last_taken = tx_last_offered && s_end_ready;
  assign tx_last_retire = w_valid && w_tx_last_reg && w_retire;

  always @(posedge clk) begin
    if (rst) begin
      tx_end_valid_reg  <= {TX_ENDS{1'b0}};
      tx_end_list_reg   <= {TX_END_W{1'b0}};
      tx_end_retire_reg <= {TX_END_W{1'b0}};
      tx_wait_valid_reg <= 1'b0;
      tx_wait_fresh_reg <= 1'b0;
    end else begin
      tx_wait_fresh_reg <= tx_last_list;
      if (tx_last_retire) begin
        tx_end_valid_reg[tx_end_retire_reg] <= 1'b0;
        tx_end_retire_reg <= tx_end_retire_reg + 1'b1;
      end
      if (tx_last_list) begin
        tx_end_valid_reg[tx_end_list_reg] <= 1'b1;
        tx_end_list_reg <= tx_end_list_reg + 1'b1;
        tx_wait_valid_reg <= 1'b1;
      end else if (tx_last_taken) begin
        tx_wait_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (tx_last_list) begin
      tx_end_esb_reg[tx_end_list_reg*`CFX_ESB_W+:`CFX_ESB_W] <= s_end_rx_id[`CFX_ESB_W-1:0];
      tx_end_set_reg[tx_end_list_reg*`CFX_TAG_SET_W+:`CFX_TAG_SET_W] <= tx_last_set;
      tx_wait_esb_reg <= s_end_rx_id[`CFX_ESB_W-1:0];
    end
  end

  assign m_tx_end_valid = tx_end_valid_reg;
  assign m_tx_end_esb = tx_end_esb_reg;
  assign m_tx_end_set = tx_end_set_reg;

  // The lookup's report is registered, so it is not read in the cycle after
  // the listing.
  assign e_frame_of_tx_last = e_valid_reg && header_pass_of(e_op_reg, tx_wait_esb_reg);
  assign s_frame_of_tx_last = s_valid_reg && header_pass_of(s_op_reg, tx_wait_esb_reg);
  assign d_frame_of_tx_last = d_valid_reg && header_pass_of(d_op_reg, tx_wait_esb_reg);
  assign tx_last_frame_open = e_frame_of_tx_last || s_frame_of_tx_last || d_frame_of_tx_last ||
                              (held_valid_reg && held_esb_index == tx_wait_esb_reg);
  assign tx_last_hold = tx_last_offered && (!tx_wait_valid_reg || tx_wait_fresh_reg ||
                                            s_meet_ahead || tx_last_frame_open);

  // A start waits with the end, which goes first.
  assign gated_start_valid = s_start_valid && !tx_last_hold;
  assign gated_end_valid = s_end_valid && !tx_last_hold;

  // ---- Issue ----------------------------------------------------------------------------------------
  wire                  issue;
  wire [     OPR_W-1:0] issue_op;
  wire                  issue_reads_esb;
  wire                  issue_reads_login;
  wire [`CFX_ESB_W-1:0] issue_esb;
  wire                  esb_port_read;

  // A header pass waits while the end pass of the frame before it, which
  // moves the sequence pointers of the same exchange, has not reached W, so
  // that its SSB read at E follows the pointers it will find at D.
  wire                  end_ahead;
  wire                  held_moves;

  assign end_ahead = (e_valid_reg && e_op_reg[`CFX_OPR_KIND] == `CFX_TOP_RX_END) ||
                     (s_valid_reg && s_op_reg[`CFX_OPR_KIND] == `CFX_TOP_RX_END) ||
                     (d_valid_reg && d_op_reg[`CFX_OPR_KIND] == `CFX_TOP_RX_END);
  assign held_moves = held_valid_reg && held_plan_reg[`CFX_PLAN_KIND] == `CFX_PK_SEQ &&
                      (held_plan_reg[`CFX_PLAN_NEW_SEQ] || held_plan_reg[`CFX_PLAN_CHARGE] ||
                       held_plan_reg[`CFX_PLAN_PARKED] || held_flags_reg[`CFX_FLAG_END_SEQ]);
  assign esb_port_read = issue_reads_esb;

  // second passes of checks in E, S and D, by exchange
  wire rx_timer_ahead;
  wire host_timer_ahead;

  assign rx_timer_ahead   = timer_ahead(s_op_lookup[`CFX_XLU_ESB]);
  assign host_timer_ahead = timer_ahead(s_host_rx_id);

  // A header pass of the same exchange still in E, S or D has not yet loaded
  // the held register, so held_moves cannot tell whether its end pass, which
  // follows it closely for a frame without payload, moves the sequence
  // pointers. The next header pass of that exchange waits until it has.
  wire rx_header_ahead;

  assign rx_header_ahead =
      (e_valid_reg && e_op_reg[`CFX_OPR_KIND] == `CFX_TOP_RX_HEADER &&
       e_op_reg[`CFX_OPR_ESB] == s_op_lookup[`CFX_XLU_ESB]) ||
      (s_valid_reg && s_op_reg[`CFX_OPR_KIND] == `CFX_TOP_RX_HEADER &&
       s_op_reg[`CFX_OPR_ESB] == s_op_lookup[`CFX_XLU_ESB]) ||
      (d_valid_reg && d_op_reg[`CFX_OPR_KIND] == `CFX_TOP_RX_HEADER &&
       d_op_reg[`CFX_OPR_ESB] == s_op_lookup[`CFX_XLU_ESB]);

  function automatic timer_ahead;
    input [`CFX_ESB_W-1:0] index;
    begin
      timer_ahead = (e_valid_reg && e_op_reg[`CFX_OPR_KIND] == `CFX_TOP_TIMER &&
                     e_op_reg[`CFX_OPR_SECOND_PASS] && e_op_reg[`CFX_OPR_ESB] == index) ||
                    (s_valid_reg && s_op_reg[`CFX_OPR_KIND] == `CFX_TOP_TIMER &&
                     s_op_reg[`CFX_OPR_SECOND_PASS] && s_op_reg[`CFX_OPR_ESB] == index) ||
                    (d_valid_reg && d_op_reg[`CFX_OPR_KIND] == `CFX_TOP_TIMER &&
                     d_op_reg[`CFX_OPR_SECOND_PASS] && d_op_reg[`CFX_OPR_ESB] == index);
    end
  endfunction

  // the first pass of a check leaves D with the owner of its SSB
  wire                  check_first_done;
  wire                  check_busy;
  wire                  dec_check_second_valid;
  wire [`CFX_ESB_W-1:0] dec_check_second_esb;

  assign check_first_done = d_valid_reg && advance && d_op_reg[`CFX_OPR_KIND] == `CFX_TOP_TIMER &&
                            !d_op_reg[`CFX_OPR_SECOND_PASS];
  cfx_tracker_issue #(
      .EXCH_LOG2(EXCH_LOG2)
  ) issue_arbiter (
      .clk               (clk),
      .rst               (rst),
      .init_done         (init_done),
      .advance           (advance),
      .s_op_valid        (s_op_valid),
      .s_op_ready        (s_op_ready),
      .s_op_data         (s_op_data),
      .s_op_login        (s_op_login),
      .s_op_lookup       (s_op_lookup),
      .s_host_valid      (s_host_valid),
      .s_host_ready      (s_host_ready),
      .s_host_opcode     (s_host_opcode),
      .s_host_rx_id      (s_host_rx_id),
      .s_host_tag        (s_host_tag),
      .s_host_bufd       (s_host_bufd),
      .bg_valid          (bg_valid),
      .bg_ready          (bg_ready),
      .bg_esb            (bg_esb),
      .s_check_valid     (s_check_valid),
      .s_check_ready     (s_check_ready),
      .s_check_ssb       (s_check_ssb),
      .s_check_slot      (s_check_slot),
      .check_second_valid(dec_check_second_valid),
      .check_first_done  (check_first_done),
      .check_second_esb  (dec_check_second_esb),
      .s_term_valid      (s_term_valid),
      .s_term_ready      (s_term_ready),
      .s_term_esb        (s_term_esb),
      .check_busy        (check_busy),
      .s_start_valid     (gated_start_valid),
      .s_start_ready     (s_start_ready),
      .s_start_slot      (s_start_slot),
      .s_start_rx_id     (s_start_rx_id),
      .s_start_tag       (s_start_tag),
      .s_end_valid       (gated_end_valid),
      .s_end_ready       (s_end_ready),
      .s_end_frame_only  (s_end_frame_only),
      .s_end_rx_id       (s_end_rx_id),
      .s_end_tag         (s_end_tag),
      .s_end_opcode      (s_end_opcode),
      .s_end_status      (s_end_status),
      .s_end_flags       (s_end_flags),
      .s_end_seq_id      (s_end_seq_id),
      .s_end_first       (s_end_first_seq_cnt),
      .s_end_last        (s_end_last_seq_cnt),
      .s_end_bytes       (s_end_bytes),
      .s_end_ox_id       (s_end_ox_id),
      .s_end_d_id        (s_end_d_id),
      .s_end_login_slot  (s_end_login_slot),
      .end_ahead         (end_ahead),
      .rx_timer_ahead    (rx_timer_ahead),
      .rx_header_ahead   (rx_header_ahead),
      .host_timer_ahead  (host_timer_ahead),
      .held_moves        (held_moves),
      .held_esb_index    (held_esb_index),
      .m_param_rd_valid  (m_param_rd_valid),
      .m_param_rd_slot   (m_param_rd_slot),
      .issue             (issue),
      .issue_op          (issue_op),
      .issue_reads_esb   (issue_reads_esb),
      .issue_reads_login (issue_reads_login),
      .issue_esb         (issue_esb)
  );

  // ---- Operands -------------------------------------------------------------------------------------
  wire [         ESB_ROW_W-1:0] e_esb;
  wire [`CFX_LOGIN_PARAM_W-1:0] e_param;
  wire [          `CFX_SSB_W:0] e_select;
  wire                          e_reads_ssb;
  wire [         ESB_ROW_W-1:0] s_esb;
  wire                          s_has_ssb;
  wire [        `CFX_SSB_W-1:0] s_ssb_index;
  wire [         SSB_ROW_W-1:0] s_ssb;
  wire                          s_live;
  wire [         ESB_ROW_W-1:0] d_esb;
  wire                          d_has_ssb;
  wire [        `CFX_SSB_W-1:0] d_ssb_index;
  wire [         SSB_ROW_W-1:0] d_ssb;
  wire [                   7:0] d_count;
  wire                          d_is_end;
  wire                          held_live_ok;
  wire [        `CFX_LKL_W-1:0] d_login;

  assign d_login = d_op_reg[`CFX_OPR_LOGIN];

  cfx_tracker_operands #(
      .LOGIN_LOG2(LOGIN_LOG2)
  ) operands (
      .advance           (advance),
      .e_valid_reg       (e_valid_reg),
      .e_first_reg       (e_first_reg),
      .e_op_reg          (e_op_reg),
      .e_esb_reg         (e_esb_reg),
      .e_param_reg       (e_param_reg),
      .esb_rdata         (esb_rdata),
      .s_param_rd_data   (s_param_rd_data),
      .e_esb             (e_esb),
      .e_param           (e_param),
      .e_select          (e_select),
      .e_reads_ssb       (e_reads_ssb),
      .s_first_reg       (s_first_reg),
      .s_op_reg          (s_op_reg),
      .s_esb_reg         (s_esb_reg),
      .s_has_ssb_reg     (s_has_ssb_reg),
      .s_ssb_index_reg   (s_ssb_index_reg),
      .s_ssb_reg         (s_ssb_reg),
      .ssb_rdata         (ssb_rdata),
      .s_esb             (s_esb),
      .s_has_ssb         (s_has_ssb),
      .s_ssb_index       (s_ssb_index),
      .s_ssb             (s_ssb),
      .s_live            (s_live),
      .d_first_reg       (d_first_reg),
      .d_op_reg          (d_op_reg),
      .d_esb_reg         (d_esb_reg),
      .d_has_ssb_reg     (d_has_ssb_reg),
      .d_ssb_index_reg   (d_ssb_index_reg),
      .d_ssb_reg         (d_ssb_reg),
      .d_count_reg       (d_count_reg),
      .d_esb             (d_esb),
      .d_has_ssb         (d_has_ssb),
      .d_ssb_index       (d_ssb_index),
      .d_ssb             (d_ssb),
      .d_count           (d_count),
      .d_is_end          (d_is_end),
      .held_live         (held_live),
      .held_esb_index    (held_esb_index),
      .held_esb_reg      (held_esb_reg),
      .held_has_ssb_reg  (held_has_ssb_reg),
      .held_ssb_index_reg(held_ssb_index_reg),
      .held_ssb_reg      (held_ssb_reg),
      .held_slot_reg     (held_slot_reg),
      .held_gen_reg      (held_gen_reg),
      .held_live_ok      (held_live_ok),
      .w_valid           (w_valid),
      .w_first           (w_first),
      .w_esb_we          (w_esb_we),
      .w_esb_index       (w_esb_index),
      .w_esb_row         (w_esb_row),
      .w_ssb_we          (w_ssb_we),
      .w_ssb_index       (w_ssb_index),
      .w_ssb_row         (w_ssb_row),
      .w_inc_valid       (w_inc_valid),
      .w_login_slot      (w_login_slot),
      .w_login_gen       (w_login_gen),
      .w_dec_count       (w_dec_count),
      .esb_wb_valid_reg  (esb_wb_valid_reg),
      .esb_wb_index_reg  (esb_wb_index_reg),
      .esb_wb_row_reg    (esb_wb_row_reg),
      .ssb_wb_valid_reg  (ssb_wb_valid_reg),
      .ssb_wb_index_reg  (ssb_wb_index_reg),
      .ssb_wb_row_reg    (ssb_wb_row_reg),
      .live_valid        (live_valid),
      .live_gen          (live_gen),
      .m_seq_query_slot  (m_seq_query_slot),
      .s_seq_query_count (s_seq_query_count)
  );

  // ---- Context RAMs -------------------------------------------------------------------------------
  cfx_tracker_store #(
      .EXCH_LOG2(EXCH_LOG2),
      .SSB_LOG2 (SSB_LOG2)
  ) store (
      .clk             (clk),
      .rst             (rst),
      .init_running    (init_running),
      .esb_read        (esb_port_read),
      .esb_read_index  (issue_esb),
      .esb_rdata       (esb_rdata),
      .ssb_read        (e_reads_ssb),
      .ssb_read_index  (e_select[`CFX_SSB_W-1:0]),
      .ssb_rdata       (ssb_rdata),
      .w_retire        (w_retire),
      .w_esb_we        (w_esb_we),
      .w_esb_index     (w_esb_index),
      .w_esb_row       (w_esb_row),
      .w_ssb_we        (w_ssb_we),
      .w_ssb_index     (w_ssb_index),
      .w_ssb_row       (w_ssb_row),
      .w_frame         (w_frame),
      .esb_wb_valid_reg(esb_wb_valid_reg),
      .esb_wb_index_reg(esb_wb_index_reg),
      .esb_wb_row_reg  (esb_wb_row_reg),
      .esb_wb_frame_reg(esb_wb_frame_reg),
      .ssb_wb_valid_reg(ssb_wb_valid_reg),
      .ssb_wb_index_reg(ssb_wb_index_reg),
      .ssb_wb_row_reg  (ssb_wb_row_reg),
      .ssb_wb_frame_reg(ssb_wb_frame_reg),
      .esb_en          (esb_en),
      .esb_ram_we      (esb_ram_we),
      .ssb_en          (ssb_en),
      .ssb_ram_we      (ssb_ram_we)
  );

  // ---- Decision -------------------------------------------------------------------------------------
  // decision
  wire [                `CFX_PLAN_W-1:0] dec_plan;
  wire                                   dec_ssb_pop;
  wire                                   dec_uns_probe;
  wire                                   dec_esb_we;
  wire [                 `CFX_ESB_W-1:0] dec_esb_index;
  wire [                  ESB_ROW_W-1:0] dec_esb_row;
  wire                                   dec_ssb_we;
  wire [                 `CFX_SSB_W-1:0] dec_ssb_index;
  wire [                  SSB_ROW_W-1:0] dec_ssb_row;
  wire [             `CFX_REC_COUNT-1:0] dec_rec_valid;
  wire [                      REC_W-1:0] dec_rec_data;
  wire                                   dec_commit_valid;
  wire                                   dec_commit_keep;
  wire                                   dec_delete_valid;
  wire                                   dec_free_valid;
  wire                                   dec_inc_valid;
  wire [                            1:0] dec_dec_count;
  wire [                `CFX_SLOT_W-1:0] dec_login_slot;
  wire [                 `CFX_GEN_W-1:0] dec_login_gen;
  wire [                            1:0] dec_push_count;
  wire [                 `CFX_SSB_W-1:0] dec_push_index0;
  wire [                 `CFX_SSB_W-1:0] dec_push_index1;
  wire                                   dec_drop_valid;
  wire [                `CFX_DROP_W-1:0] dec_drop_reason;
  wire                                   dec_accept_valid;
  wire                                   dec_terminate_valid;
  wire [                 `CFX_ESB_W-1:0] dec_terminate_esb;
  wire [                 `CFX_SSB_W-1:0] pop_index_wide;
  wire [            `CFX_WREQ_COUNT-1:0] dec_wheel_valid;
  wire [`CFX_WREQ_COUNT*`CFX_WREQ_W-1:0] dec_wheel_data;
  wire                                   dec_map_valid;
  wire                                   dec_map_set;
  wire                                   decide_esb_we;
  wire [                  ESB_ROW_W-1:0] decide_esb_row;
  wire [             `CFX_REC_COUNT-1:0] decide_rec_valid;
  wire [                      REC_W-1:0] decide_rec_data;
  wire                                   decide_delete_valid;

  // A check of the sequence whose frame is between its passes finds the
  // frame's activity, so it never times that sequence out.
  wire                                   held_activity;
  assign held_activity = held_live && !held_named && held_has_ssb_reg &&
                         held_ssb_index_reg == d_op_reg[`CFX_OPR_CHECK_SSB];
  assign pop_index_wide = {{(`CFX_SSB_W - SSB_LOG2) {1'b0}}, free_pop_index};

  cfx_tracker_decide #(
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) decide (
      .op_kind           (d_op_reg[`CFX_OPR_KIND]),
      .op_class          (d_op_reg[`CFX_OPR_CLASS]),
      .op_flags          (d_op_reg[`CFX_OPR_FLAGS]),
      .op_hdr            (d_op_reg[`CFX_OPR_HDR]),
      .op_login          (d_op_reg[`CFX_OPR_LOGIN]),
      .op_lookup         (d_op_reg[`CFX_OPR_LOOKUP]),
      .op_length         (d_op_reg[`CFX_OPR_LENGTH]),
      .op_crc_good       (d_op_reg[`CFX_OPR_CRC_GOOD]),
      .op_oversize       (d_op_reg[`CFX_OPR_OVERSIZE]),
      .op_opcode         (d_op_reg[`CFX_OPR_OPCODE]),
      .op_tag            (d_op_reg[`CFX_OPR_TAG]),
      .op_bufd           (d_op_reg[`CFX_OPR_BUFD]),
      .op_index_ok       (d_op_reg[`CFX_OPR_INDEX_OK]),
      .op_esb_index      (d_op_reg[`CFX_OPR_ESB]),
      .op_close_first    (d_op_reg[`CFX_OPR_CLOSE_FIRST]),
      .op_second_pass    (d_op_reg[`CFX_OPR_SECOND_PASS]),
      .op_check_slot     (d_op_reg[`CFX_OPR_CHECK_SLOT]),
      .op_stale_only     (d_op_reg[`CFX_OPR_STALE_ONLY]),
      .op_handle         (d_op_reg[`CFX_OPR_HANDLE]),
      .op_frame          (d_op_reg[`CFX_OPR_FRAME]),
      .esb_row           (d_esb),
      .param             (d_param_reg),
      .has_ssb           (d_has_ssb),
      .ssb_index         (d_ssb_index),
      .ssb_row           (d_ssb),
      .live_ok           (d_is_end ? held_live_ok : d_live_reg),
      .login_count       (d_count),
      .ssb_available     (free_count != {(SSB_LOG2 + 1) {1'b0}}),
      .ssb_pop_index     (pop_index_wide),
      .uns_ok            (s_uns_reserve_ready),
      .uns_slot          (s_uns_slot),
      .timer_now         (timer_now),
      .held_activity     (held_activity),
      .held_plan         (held_plan_reg),
      .held_hdr          (held_hdr_reg),
      .held_flags        (held_flags_reg),
      .held_esb          (held_esb_reg),
      .held_ssb          (held_ssb_reg),
      .plan              (dec_plan),
      .ssb_pop           (dec_ssb_pop),
      .uns_probe         (dec_uns_probe),
      .esb_we            (decide_esb_we),
      .esb_write_index   (dec_esb_index),
      .esb_write_row     (decide_esb_row),
      .ssb_we            (dec_ssb_we),
      .ssb_write_index   (dec_ssb_index),
      .ssb_write_row     (dec_ssb_row),
      .rec_valid         (decide_rec_valid),
      .rec_data          (decide_rec_data),
      .commit_valid      (dec_commit_valid),
      .commit_keep       (dec_commit_keep),
      .delete_valid      (decide_delete_valid),
      .free_valid        (dec_free_valid),
      .inc_valid         (dec_inc_valid),
      .dec_count         (dec_dec_count),
      .login_slot        (dec_login_slot),
      .login_gen         (dec_login_gen),
      .push_count        (dec_push_count),
      .push_index0       (dec_push_index0),
      .push_index1       (dec_push_index1),
      .drop_valid        (dec_drop_valid),
      .drop_reason       (dec_drop_reason),
      .accept_valid      (dec_accept_valid),
      .terminate_valid   (dec_terminate_valid),
      .terminate_esb     (dec_terminate_esb),
      .check_second_valid(dec_check_second_valid),
      .check_second_esb  (dec_check_second_esb),
      .wheel_valid       (dec_wheel_valid),
      .wheel_data        (dec_wheel_data),
      .map_valid         (dec_map_valid),
      .map_set           (dec_map_set)
  );

  // ---- Transmit operations -------------------------------------------------------------------------
  // Start and end decide here; the stop follows the decision of the other
  // operations. Other operations leave these outputs idle, and the decision
  // stage leaves its own idle for a start or an end.
  wire                      tx_esb_we;
  wire [     ESB_ROW_W-1:0] tx_esb_row;
  wire [`CFX_REC_COUNT-1:0] tx_rec_valid;
  wire [         REC_W-1:0] tx_rec_data;
  wire                      tx_delete_valid;
  wire                      tx_busy;
  wire                      d_transmit;

  cfx_tracker_transmit transmit (
      .clk                 (clk),
      .rst                 (rst),
      .load                (d_valid_reg && advance),
      .op_kind             (d_op_reg[`CFX_OPR_KIND]),
      .op_record           (d_op_reg),
      .op_opcode           (d_op_reg[`CFX_OPR_OPCODE]),
      .op_tag              (d_op_reg[`CFX_OPR_TAG]),
      .op_index_ok         (d_op_reg[`CFX_OPR_INDEX_OK]),
      .op_esb_index        (d_op_reg[`CFX_OPR_ESB]),
      .op_close_first      (d_op_reg[`CFX_OPR_CLOSE_FIRST]),
      .esb_row             (d_esb),
      .held_esb            (held_esb_reg),
      .decided_esb_index   (dec_esb_index),
      .decided_esb_row     (decide_esb_row),
      .esb_we              (tx_esb_we),
      .esb_write_row       (tx_esb_row),
      .rec_valid           (tx_rec_valid),
      .rec_data            (tx_rec_data),
      .delete_valid        (tx_delete_valid),
      .m_started_valid     (m_started_valid),
      .m_started_slot      (m_started_slot),
      .m_started_ok        (m_started_ok),
      .m_started_seq_id    (m_started_seq_id),
      .m_started_seq_cnt   (m_started_seq_cnt),
      .m_started_ox_id     (m_started_ox_id),
      .m_started_d_id      (m_started_d_id),
      .m_started_frame_size(m_started_frame_size),
      .m_started_login_slot(m_started_login_slot),
      .m_started_concurrent(m_started_concurrent),
      .m_stop_valid        (m_stop_valid),
      .m_stop_rx_id        (m_stop_rx_id),
      .m_stop_seq_id       (m_stop_seq_id),
      .busy                (tx_busy)
  );

  assign d_transmit = d_op_reg[`CFX_OPR_KIND] == `CFX_TOP_TX_START ||
                      d_op_reg[`CFX_OPR_KIND] == `CFX_TOP_TX_END;
  assign dec_esb_we = decide_esb_we || tx_esb_we;
  assign dec_esb_row = d_transmit ? tx_esb_row : decide_esb_row;
  assign dec_rec_valid = decide_rec_valid | tx_rec_valid;
  assign dec_rec_data = decide_rec_data | tx_rec_data;
  assign dec_delete_valid = decide_delete_valid || tx_delete_valid;

  cfx_tracker_events #(
      .SSB_LOG2(SSB_LOG2)
  ) events (
      .clk            (clk),
      .rst            (rst),
      .load           (advance),
      .load_valid     (d_valid_reg),
      .rec_valid      (dec_rec_valid),
      .rec_data       (dec_rec_data),
      .esb_we         (dec_esb_we),
      .esb_index      (dec_esb_index),
      .esb_row        (dec_esb_row),
      .ssb_we         (dec_ssb_we),
      .ssb_index      (dec_ssb_index),
      .ssb_row        (dec_ssb_row),
      .commit_valid   (dec_commit_valid),
      .commit_keep    (dec_commit_keep),
      .delete_valid   (dec_delete_valid),
      .free_valid     (dec_free_valid),
      .end_pass       (d_is_end),
      .inc_valid      (dec_inc_valid),
      .dec_count      (dec_dec_count),
      .login_slot     (dec_login_slot),
      .login_gen      (dec_login_gen),
      .push_count     (dec_push_count),
      .push_index0    (dec_push_index0),
      .push_index1    (dec_push_index1),
      .drop_valid     (dec_drop_valid),
      .drop_reason    (dec_drop_reason),
      .accept_valid   (dec_accept_valid),
      .terminate_valid(dec_terminate_valid),
      .terminate_esb  (dec_terminate_esb),
      .frame          (d_op_reg[`CFX_OPR_FRAME]),
      .wheel_valid    (dec_wheel_valid),
      .wheel_data     (dec_wheel_data),
      .map_valid      (dec_map_valid),
      .map_set        (dec_map_set),
      .esb_buffer_full(esb_wb_valid_reg),
      .ssb_buffer_full(ssb_wb_valid_reg),
      .w_valid        (w_valid),
      .w_first        (w_first),
      .w_retire       (w_retire),
      .w_esb_we       (w_esb_we),
      .w_esb_index    (w_esb_index),
      .w_esb_row      (w_esb_row),
      .w_ssb_we       (w_ssb_we),
      .w_ssb_index    (w_ssb_index),
      .w_ssb_row      (w_ssb_row),
      .w_inc_valid    (w_inc_valid),
      .w_login_slot   (w_login_slot),
      .w_login_gen    (w_login_gen),
      .w_dec_count    (w_dec_count),
      .w_frame        (w_frame),
      .free_push_valid(free_push_valid),
      .free_push_ready(free_push_ready),
      .free_push_index(free_push_index),
      .bg_valid       (bg_in_valid),
      .bg_ready       (bg_in_ready),
      .bg_esb         (bg_in_esb),
      .m_plop_valid   (m_plop_valid),
      .m_plop_ready   (m_plop_ready),
      .m_plop_data    (m_plop_data),
      .m_commit_valid (m_commit_valid),
      .m_commit_keep  (m_commit_keep),
      .m_delete_valid (m_delete_valid),
      .m_delete_esb   (m_delete_esb),
      .m_delete_set   (m_delete_set),
      .m_delete_way   (m_delete_way),
      .m_delete_in_cam(m_delete_in_cam),
      .m_free_valid   (m_free_valid),
      .m_free_esb     (m_free_esb),
      .m_end_valid    (m_end_valid),
      .m_end_frame    (m_end_frame),
      .m_update_ready (m_update_ready),
      .m_seq_inc_valid(m_seq_inc_valid),
      .m_seq_inc_slot (m_seq_inc_slot),
      .m_seq_inc_gen  (m_seq_inc_gen),
      .m_seq_dec_valid(m_seq_dec_valid),
      .m_seq_dec_slot (m_seq_dec_slot),
      .m_seq_dec_gen  (m_seq_dec_gen),
      .m_drop_valid   (m_drop_valid),
      .m_drop_reason  (m_drop_reason),
      .m_accept_valid (m_accept_valid),
      .m_arm_valid    (m_arm_valid),
      .m_arm_ready    (m_arm_ready),
      .m_arm_set      (m_arm_set),
      .m_arm_ssb      (m_arm_ssb),
      .m_arm_slot     (m_arm_slot),
      .m_arm_now      (m_arm_now),
      .m_map_valid    (m_map_valid),
      .m_map_ready    (m_map_ready),
      .m_map_esb      (m_map_esb),
      .m_map_slot     (m_map_slot),
      .m_map_set      (m_map_set)
  );

  // A header pass waits while a returned SSB is still on its way into the
  // list. The wait does not ask whether the pass opens a sequence, because the
  // stall drives every stage enable and RAM port and must not hang off the
  // decision.
  assign d_stall = d_valid_reg && d_op_reg[`CFX_OPR_KIND] == `CFX_TOP_RX_HEADER &&
                   !free_available && (free_count != 0);
  assign free_pop = d_valid_reg && advance && dec_ssb_pop && free_available;

  // Only a header pass uses the login's count, and the login table is
  // clocked for the query only then.
  assign m_seq_query_valid = s_valid_reg && s_op_reg[`CFX_OPR_KIND] == `CFX_TOP_RX_HEADER;
  assign m_uns_reserve_valid = d_valid_reg && advance && dec_uns_probe;

  // ---- Monitor ------------------------------------------------------------------------------------------
  // One lane per RAM (0 ESB, 1 SSB, 2 login), because the three RAMs can be
  // accessed in one cycle.
  wire [ 2:0] monitor_valid;
  wire [ 5:0] monitor_ram;
  wire [ 2:0] monitor_write;
  wire [47:0] monitor_frame;

  assign monitor_valid = {issue_reads_login, ssb_en, esb_en};
  assign monitor_ram = {`CFX_MON_LOGIN, `CFX_MON_SSB, `CFX_MON_ESB};
  assign monitor_write = {1'b0, ssb_ram_we, esb_ram_we};
  assign monitor_frame = {
    issue_op[`CFX_OPR_FRAME],
    ssb_ram_we ? ssb_wb_frame_reg : e_op_reg[`CFX_OPR_FRAME],
    init_running ? `CFX_MON_NO_FRAME : esb_ram_we ? esb_wb_frame_reg : issue_op[`CFX_OPR_FRAME]
  };

  // ---- Sequential state ------------------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst) begin
      e_valid_reg    <= 1'b0;
      s_valid_reg    <= 1'b0;
      d_valid_reg    <= 1'b0;
      held_valid_reg <= 1'b0;
      e_first_reg    <= 1'b0;
      s_first_reg    <= 1'b0;
      d_first_reg    <= 1'b0;
    end else begin
      if (advance) begin
        // held register
        if (d_valid_reg) begin
          if (d_op_reg[`CFX_OPR_KIND] == `CFX_TOP_RX_HEADER) begin
            held_valid_reg     <= 1'b1;
            held_plan_reg      <= dec_plan;
            held_hdr_reg       <= d_op_reg[`CFX_OPR_HDR];
            held_flags_reg     <= d_op_reg[`CFX_OPR_FLAGS];
            held_esb_reg       <= dec_esb_row;
            held_has_ssb_reg   <= d_has_ssb;
            held_ssb_index_reg <= d_ssb_index;
            held_ssb_reg       <= d_ssb;
            // The end pass checks the login of the exchange, or the frame's
            // own login for an ABTS that names no exchange.
            if (dec_plan[`CFX_PLAN_OWN_LOGIN]) begin
              held_slot_reg <= d_login[`CFX_LKL_SLOT];
              held_gen_reg  <= d_login[`CFX_LKL_GEN];
            end else begin
              held_slot_reg <= dec_esb_row[`CFX_ESB_SLOT];
              held_gen_reg  <= dec_esb_row[`CFX_ESB_GEN];
            end
          end else if (d_is_end) begin
            held_valid_reg <= 1'b0;
          end else begin
            if (held_live && dec_esb_we && dec_esb_index == held_esb_index) begin
              held_esb_reg  <= dec_esb_row;
              held_slot_reg <= dec_esb_row[`CFX_ESB_SLOT];
              held_gen_reg  <= dec_esb_row[`CFX_ESB_GEN];
            end
            if (held_live && held_has_ssb_reg && dec_ssb_we && dec_ssb_index == held_ssb_index_reg)
              held_ssb_reg <= dec_ssb_row;
          end
        end

        // S to D
        d_valid_reg     <= s_valid_reg;
        d_first_reg     <= s_valid_reg;
        d_op_reg        <= s_op_reg;
        d_esb_reg       <= s_esb;
        d_param_reg     <= s_param_reg;
        d_has_ssb_reg   <= s_has_ssb;
        d_ssb_index_reg <= s_ssb_index;
        d_ssb_reg       <= s_ssb;
        d_live_reg      <= s_live;

        // E to S
        s_valid_reg     <= e_valid_reg;
        s_first_reg     <= e_reads_ssb;
        s_op_reg        <= e_op_reg;
        s_esb_reg       <= e_esb;
        s_param_reg     <= e_param;
        s_has_ssb_reg   <= e_reads_ssb;
        s_ssb_index_reg <= e_select[`CFX_SSB_W-1:0];
        s_ssb_reg       <= {SSB_ROW_W{1'b0}};

        // issue to E
        e_valid_reg     <= issue;
        e_first_reg     <= issue;
        e_op_reg        <= issue_op;
      end else begin
        if (e_valid_reg) begin
          e_first_reg <= 1'b0;
          e_esb_reg   <= e_esb;
          e_param_reg <= e_param;
        end
        if (s_valid_reg) begin
          s_first_reg     <= 1'b0;
          s_esb_reg       <= s_esb;
          s_has_ssb_reg   <= s_has_ssb;
          s_ssb_index_reg <= s_ssb_index;
          s_ssb_reg       <= s_ssb;
        end
        if (d_valid_reg) begin
          d_first_reg     <= 1'b0;
          d_esb_reg       <= d_esb;
          d_has_ssb_reg   <= d_has_ssb;
          d_ssb_index_reg <= d_ssb_index;
          d_ssb_reg       <= d_ssb;
        end
      end
      if (d_first_reg) d_count_reg <= d_count;
    end
  end

  assign busy = init_running || e_valid_reg || s_valid_reg || d_valid_reg || w_valid ||
                esb_wb_valid_reg || ssb_wb_valid_reg || held_valid_reg || bg_valid || check_busy ||
                tx_busy;

endmodule
/* verilator lint_on UNUSEDSIGNAL */
