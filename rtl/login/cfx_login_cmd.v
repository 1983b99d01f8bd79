// ============================================================================
// cfx_login_cmd.v : login command sequencer
// ============================================================================
`include "cfx_defs.vh"

module cfx_login_cmd #(
    parameter LOGIN_LOG2 = 9
) (
    input wire clk,
    input wire rst,
    input wire init_done,

    // ---- Command port -------------------------------------------------------
    input  wire                          s_cmd_valid,
    output reg                           s_cmd_ready,
    input  wire [   `CFX_LOGIN_OP_W-1:0] s_cmd_op,
    input  wire [       `CFX_SLOT_W-1:0] s_cmd_slot,
    input  wire [                  23:0] s_cmd_s_id,
    input  wire [`CFX_LOGIN_PARAM_W-1:0] s_cmd_param,
    output wire                          m_cmd_done,
    output wire [  `CFX_LOGIN_ERR_W-1:0] m_cmd_error,
    output wire                          m_stale_valid,
    output wire [       `CFX_SLOT_W-1:0] m_stale_slot,
    input  wire                          s_pass_done,

    // ---- Lookup pipeline ----------------------------------------------------
    input  wire lookup_in_index,
    input  wire lookup_in_compare,
    output wire hold,

    // ---- Login index and CAM ------------------------------------------------
    output reg                               index_read,
    output reg                               index_write,
    output wire [            LOGIN_LOG2-2:0] index_set,
    output wire [     4*(25+LOGIN_LOG2)-1:0] index_wdata,
    input  wire [     4*(25+LOGIN_LOG2)-1:0] index_rdata,
    output wire [                      23:0] cam_s_id,
    input  wire [`CFX_LOGIN_CAM_ENTRIES-1:0] cam_match,
    input  wire [`CFX_LOGIN_CAM_ENTRIES-1:0] cam_valid,
    output reg                               cam_write,
    output wire [`CFX_LOGIN_CAM_ENTRIES-1:0] cam_write_entry,
    output wire                              cam_write_live,

    // ---- Login RAM ----------------------------------------------------------
    input  wire                             param_read,
    output reg                              login_read,
    output reg                              login_write,
    output reg  [2*`CFX_LOGIN_PARAM_W+24:0] login_wdata,
    input  wire [2*`CFX_LOGIN_PARAM_W+24:0] login_rdata,

    // ---- Liveness -----------------------------------------------------------
    input  wire [(1<<LOGIN_LOG2)-1:0] live_valid,
    output reg                        live_update,
    output wire                       live_value,
    output wire                       busy
);

  // ---- Row layouts ----------------------------------------------------------
  localparam LOGINS = 1 << LOGIN_LOG2;
  localparam WAYS = `CFX_LOGIN_WAYS;
  localparam CAM_ENTRIES = `CFX_LOGIN_CAM_ENTRIES;
  localparam WAY_W = 25 + LOGIN_LOG2;
  localparam WAY_VALID = WAY_W - 1;
  localparam WAY_S_ID_LSB = LOGIN_LOG2;
  localparam ROW_W = WAYS * WAY_W;
  localparam PARAM_W = `CFX_LOGIN_PARAM_W;
  localparam LOGIN_W = 2 * PARAM_W + 25;
  localparam LOGIN_S_ID_LSB = 0;
  localparam LOGIN_ACTIVE_LSB = 24;
  localparam LOGIN_STAGED_LSB = 24 + PARAM_W;
  localparam LOGIN_STAGED_VALID = LOGIN_W - 1;
  localparam [`CFX_SLOT_W:0] SLOT_LIMIT = LOGINS;

  // A phase held off by lookups for WAIT_LIMIT cycles stops new records.
  localparam WAIT_LIMIT = 16;
  localparam WAIT_W = $clog2(WAIT_LIMIT + 1);
  localparam [WAIT_W-1:0] WAIT_LAST = WAIT_LIMIT - 1;

  // ---- States ---------------------------------------------------------------
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_CHECK = 4'd1;
  localparam [STATE_W-1:0] ST_LOGIN_READ = 4'd2;
  localparam [STATE_W-1:0] ST_LOGIN_DATA = 4'd3;
  localparam [STATE_W-1:0] ST_INDEX_READ = 4'd4;
  localparam [STATE_W-1:0] ST_INDEX_DATA = 4'd5;
  localparam [STATE_W-1:0] ST_COMMIT = 4'd6;
  localparam [STATE_W-1:0] ST_REPORT = 4'd7;
  localparam [STATE_W-1:0] ST_PASS = 4'd8;

  reg  [         STATE_W-1:0] state_reg;
  reg  [         STATE_W-1:0] state_next;
  reg  [`CFX_LOGIN_ERR_W-1:0] error_reg;
  reg  [`CFX_LOGIN_ERR_W-1:0] error_next;
  reg  [                23:0] key_reg;
  reg  [                23:0] key_next;
  reg  [         LOGIN_W-1:0] login_row_reg;
  reg  [           ROW_W-1:0] index_row_reg;
  reg  [           ROW_W-1:0] index_row_next;
  reg                         in_cam_reg;
  reg                         in_cam_next;
  reg                         found_reg;
  reg                         found_next;
  reg  [     CAM_ENTRIES-1:0] cam_entry_reg;
  reg  [     CAM_ENTRIES-1:0] cam_entry_next;
  reg  [          WAIT_W-1:0] wait_reg;
  reg  [          WAIT_W-1:0] wait_next;
  reg                         hold_reg;
  reg                         hold_next;
  reg                         done_next;
  reg                         done_reg;
  reg  [`CFX_LOGIN_ERR_W-1:0] done_error_reg;
  reg                         stale_next;
  reg                         stale_reg;
  reg  [     `CFX_SLOT_W-1:0] stale_slot_reg;

  wire [      LOGIN_LOG2-1:0] slot;
  wire                        slot_in_range;
  wire                        slot_live;
  wire                        op_install;
  wire                        op_stage;
  wire                        op_relogin;
  wire                        op_remove;
  wire                        needs_drain;
  wire                        needs_login_port;
  wire                        pipe_clear;
  wire                        commit;
  wire                        blocked;
  wire                        phase_done;

  assign slot          = s_cmd_slot[LOGIN_LOG2-1:0];
  assign slot_in_range = ({1'b0, s_cmd_slot} < SLOT_LIMIT);
  assign slot_live     = slot_in_range && live_valid[slot];

  assign op_install    = (s_cmd_op == `CFX_LOGIN_OP_INSTALL);
  assign op_stage      = (s_cmd_op == `CFX_LOGIN_OP_STAGE);
  assign op_relogin    = (s_cmd_op == `CFX_LOGIN_OP_RELOGIN);
  assign op_remove     = (s_cmd_op == `CFX_LOGIN_OP_REMOVE);

  // ---- Index row search -----------------------------------------------------
  reg [WAYS-1:0] way_valid;
  reg [WAYS-1:0] way_key_match;
  reg [WAYS-1:0] way_slot_match;
  reg [WAYS-1:0] way_free_first;
  reg [CAM_ENTRIES-1:0] cam_free_first;
  reg way_free_seen;
  reg cam_free_seen;

  integer way;
  integer entry;
  integer new_way;

  always @(*) begin
    way_free_seen = 1'b0;
    for (way = 0; way < WAYS; way = way + 1) begin
      way_valid[way] = index_rdata[way*WAY_W+WAY_VALID];
      way_key_match[way] = way_valid[way] && (index_rdata[way*WAY_W+WAY_S_ID_LSB+:24] == key_reg);
      way_slot_match[way] = way_key_match[way] && (index_rdata[way*WAY_W+:LOGIN_LOG2] == slot);
      way_free_first[way] = !way_valid[way] && !way_free_seen;
      way_free_seen = way_free_seen || !way_valid[way];
    end
  end

  always @(*) begin
    cam_free_seen = 1'b0;
    for (entry = 0; entry < CAM_ENTRIES; entry = entry + 1) begin
      cam_free_first[entry] = !cam_valid[entry] && !cam_free_seen;
      cam_free_seen = cam_free_seen || !cam_valid[entry];
    end
  end

  // ---- Commit conditions ----------------------------------------------------
  // State that header passes read changes only when no header pass sits in
  // the index or compare stage, so every pass sees one command state.
  assign needs_drain = !op_stage;
  assign needs_login_port = !op_remove;
  assign pipe_clear = !lookup_in_index && !lookup_in_compare;

  // Nothing is accepted or written while the block is in reset.
  assign commit = !rst && (state_reg == ST_COMMIT) && (!needs_drain || pipe_clear) &&
      (!needs_login_port || !param_read);

  assign blocked = ((state_reg == ST_INDEX_READ) && lookup_in_index) ||
      ((state_reg == ST_COMMIT) && needs_drain && !pipe_clear);

  // ---- Sequencer ------------------------------------------------------------
  always @(*) begin
    state_next     = state_reg;
    error_next     = error_reg;
    key_next       = key_reg;
    index_row_next = index_row_reg;
    in_cam_next    = in_cam_reg;
    found_next     = found_reg;
    cam_entry_next = cam_entry_reg;
    s_cmd_ready    = 1'b0;
    index_read     = 1'b0;
    index_write    = 1'b0;
    cam_write      = 1'b0;
    login_read     = 1'b0;
    login_write    = 1'b0;
    live_update    = 1'b0;
    done_next      = 1'b0;
    stale_next     = 1'b0;

    case (state_reg)
      ST_IDLE: begin
        if (s_cmd_valid && init_done) begin
          state_next = ST_CHECK;
        end
      end

      ST_CHECK: begin
        error_next = `CFX_LOGIN_ERR_NONE;
        key_next   = s_cmd_s_id;
        if (op_install) begin
          if (slot_live || !slot_in_range) begin
            error_next = `CFX_LOGIN_ERR_SLOT;
            state_next = ST_REPORT;
          end else begin
            state_next = ST_INDEX_READ;
          end
        end else if (!slot_live) begin
          error_next = `CFX_LOGIN_ERR_NOT_VALID;
          state_next = ST_REPORT;
        end else begin
          state_next = ST_LOGIN_READ;
        end
      end

      ST_LOGIN_READ: begin
        if (!param_read) begin
          login_read = 1'b1;
          state_next = ST_LOGIN_DATA;
        end
      end

      ST_LOGIN_DATA: begin
        key_next   = login_rdata[LOGIN_S_ID_LSB+:24];
        state_next = op_remove ? ST_INDEX_READ : ST_COMMIT;
      end

      ST_INDEX_READ: begin
        if (!lookup_in_index) begin
          index_read = 1'b1;
          state_next = ST_INDEX_DATA;
        end
      end

      ST_INDEX_DATA: begin
        index_row_next = index_rdata;
        in_cam_next    = 1'b0;
        found_next     = 1'b0;
        cam_entry_next = {CAM_ENTRIES{1'b0}};
        state_next     = ST_COMMIT;
        if (op_install) begin
          if ((|way_key_match) || (|cam_match)) begin
            error_next = `CFX_LOGIN_ERR_DUPLICATE;
            state_next = ST_REPORT;
          end else if (way_free_seen) begin
            found_next = 1'b1;
            for (new_way = 0; new_way < WAYS; new_way = new_way + 1) begin
              if (way_free_first[new_way]) begin
                index_row_next[new_way*WAY_W+:WAY_W] = {1'b1, key_reg, slot};
              end
            end
          end else if (cam_free_seen) begin
            found_next     = 1'b1;
            in_cam_next    = 1'b1;
            cam_entry_next = cam_free_first;
          end else begin
            error_next = `CFX_LOGIN_ERR_FULL;
            state_next = ST_REPORT;
          end
        end else begin
          // The CAM compared the key in ST_INDEX_READ. S_IDs are unique, so a
          // CAM match is the entry of the removed login.
          if (|way_slot_match) begin
            found_next = 1'b1;
            for (new_way = 0; new_way < WAYS; new_way = new_way + 1) begin
              if (way_slot_match[new_way]) begin
                index_row_next[new_way*WAY_W+WAY_VALID] = 1'b0;
              end
            end
          end else if (|cam_match) begin
            found_next     = 1'b1;
            in_cam_next    = 1'b1;
            cam_entry_next = cam_match;
          end
        end
      end

      // A re-login or remove starts the reclaim pass of its slot and reports
      // done when the pass has finished.
      ST_COMMIT: begin
        if (commit) begin
          s_cmd_ready = 1'b1;
          live_update = !op_stage;
          login_write = needs_login_port;
          index_write = found_reg && !in_cam_reg && (op_install || op_remove);
          cam_write   = found_reg && in_cam_reg && (op_install || op_remove);
          stale_next  = op_relogin || op_remove;
          done_next   = !stale_next;
          state_next  = stale_next ? ST_PASS : ST_IDLE;
        end
      end

      ST_PASS: begin
        if (s_pass_done) begin
          done_next  = 1'b1;
          state_next = ST_IDLE;
        end
      end

      default: begin
        s_cmd_ready = !rst;
        done_next   = !rst;
        state_next  = ST_IDLE;
      end
    endcase
  end

  // ---- Starvation guard -----------------------------------------------------
  assign phase_done = (state_next != state_reg);

  always @(*) begin
    wait_next = wait_reg;
    hold_next = hold_reg;
    if (phase_done) begin
      wait_next = {WAIT_W{1'b0}};
      hold_next = 1'b0;
    end else if (blocked) begin
      if (wait_reg == WAIT_LAST) begin
        hold_next = 1'b1;
      end else begin
        wait_next = wait_reg + 1'b1;
      end
    end
  end

  // ---- Writes ---------------------------------------------------------------
  always @(*) begin
    login_wdata = login_row_reg;
    if (op_install) begin
      login_wdata = {1'b0, {PARAM_W{1'b0}}, s_cmd_param, s_cmd_s_id};
    end else if (op_stage) begin
      login_wdata[LOGIN_STAGED_LSB+:PARAM_W] = s_cmd_param;
      login_wdata[LOGIN_STAGED_VALID]        = 1'b1;
    end else if (login_row_reg[LOGIN_STAGED_VALID]) begin
      login_wdata[LOGIN_ACTIVE_LSB+:PARAM_W] = login_row_reg[LOGIN_STAGED_LSB+:PARAM_W];
      login_wdata[LOGIN_STAGED_VALID]        = 1'b0;
    end
  end

  cfx_login_hash #(
      .LOGIN_LOG2(LOGIN_LOG2)
  ) key_hash (
      .s_id(key_reg),
      .set (index_set)
  );

  assign index_wdata     = index_row_reg;
  assign cam_s_id        = key_reg;
  assign cam_write_entry = cam_entry_reg;
  assign cam_write_live  = op_install;
  assign live_value      = !op_remove;

  // ---- Registers ------------------------------------------------------------
  always @(posedge clk) begin
    if (state_reg == ST_LOGIN_DATA) begin
      login_row_reg <= login_rdata;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg      <= ST_IDLE;
      error_reg      <= `CFX_LOGIN_ERR_NONE;
      key_reg        <= 24'd0;
      index_row_reg  <= {ROW_W{1'b0}};
      in_cam_reg     <= 1'b0;
      found_reg      <= 1'b0;
      cam_entry_reg  <= {CAM_ENTRIES{1'b0}};
      wait_reg       <= {WAIT_W{1'b0}};
      hold_reg       <= 1'b0;
      done_reg       <= 1'b0;
      done_error_reg <= `CFX_LOGIN_ERR_NONE;
      stale_reg      <= 1'b0;
      stale_slot_reg <= {`CFX_SLOT_W{1'b0}};
    end else begin
      state_reg      <= state_next;
      error_reg      <= error_next;
      key_reg        <= key_next;
      index_row_reg  <= index_row_next;
      in_cam_reg     <= in_cam_next;
      found_reg      <= found_next;
      cam_entry_reg  <= cam_entry_next;
      wait_reg       <= wait_next;
      hold_reg       <= hold_next;
      done_reg       <= done_next;
      done_error_reg <= error_reg;
      stale_reg      <= stale_next;
      if (stale_next) begin
        stale_slot_reg <= s_cmd_slot;
      end
    end
  end

  assign m_cmd_done    = done_reg;
  assign m_cmd_error   = done_error_reg;
  assign m_stale_valid = stale_reg;
  assign m_stale_slot  = stale_slot_reg;
  assign hold          = hold_reg;

  assign busy          = (state_reg != ST_IDLE) || done_reg || stale_reg;

endmodule
