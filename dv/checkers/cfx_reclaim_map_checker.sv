// ============================================================================
// cfx_reclaim_map_checker.sv : login map update and walk assertions
// ============================================================================
`include "cfx_defs.vh"

module cfx_reclaim_map_checker #(
    parameter int EXCH_LOG2  = 12,
    parameter int LOGIN_LOG2 = 9
) (
    input logic                                       clk,
    input logic                                       rst,
    input logic                                       s_map_valid,
    input logic                                       s_map_ready,
    input logic [                     `CFX_ESB_W-1:0] s_map_esb,
    input logic [                    `CFX_SLOT_W-1:0] s_map_slot,
    input logic                                       s_map_set,
    input logic                                       walk_request,
    input logic [  EXCH_LOG2-`CFX_MAP_ENTRY_LOG2-1:0] walk_row,
    input logic                                       walk_grant,
    input logic [`CFX_MAP_ENTRIES*(LOGIN_LOG2+1)-1:0] walk_data,
    input logic                                       init_done,
    input logic                                       queue_pop,
    input logic                                       write_pending_reg
);

  localparam int EXCHANGES = 1 << EXCH_LOG2;
  localparam int ENTRY_LOG2 = `CFX_MAP_ENTRY_LOG2;
  localparam int ENTRIES = `CFX_MAP_ENTRIES;
  localparam int ENTRY_W = LOGIN_LOG2 + 1;
  localparam int WALK_BOUND = 2;

  // ---- Map model ---------------------------------------------------------------
  // Every taken update is applied in order, so a walk read returns the row as
  // the updates taken before it left it, with an update offered in the cycle
  // of the read on top.
  logic [        ENTRY_W-1:0] map           [EXCHANGES];
  logic [ENTRIES*ENTRY_W-1:0] expected_row;
  logic                       read_reg;
  int                         walk_wait_reg;

  always @(posedge clk) begin
    if (rst) begin
      foreach (map[i]) map[i] <= '0;
      read_reg      <= 1'b0;
      walk_wait_reg <= 0;
    end else begin
      if (s_map_valid && s_map_ready) begin
        map[int'(s_map_esb[EXCH_LOG2-1:0])] <= s_map_set ? {1'b1, s_map_slot[LOGIN_LOG2-1:0]} : '0;
      end
      read_reg <= walk_grant;
      if (walk_grant) begin
        for (int entry = 0; entry < ENTRIES; entry++) begin
          int esb;
          esb = (int'(walk_row) << ENTRY_LOG2) + entry;
          if (s_map_valid && int'(s_map_esb[EXCH_LOG2-1:0]) == esb) begin
            expected_row[entry*ENTRY_W+:ENTRY_W] <= s_map_set ?
                {1'b1, s_map_slot[LOGIN_LOG2-1:0]} : '0;
          end else begin
            expected_row[entry*ENTRY_W+:ENTRY_W] <= map[esb];
          end
        end
      end
      walk_wait_reg <= (walk_request && !walk_grant && init_done) ? walk_wait_reg + 1 : 0;
    end
  end

  // ---- Requests ------------------------------------------------------------------
  a_update_held :
  assert property (@(posedge clk) disable iff (rst)
      s_map_valid && !s_map_ready |=> s_map_valid && $stable(
      s_map_esb
  ) && $stable(
      s_map_slot
  ) && $stable(
      s_map_set
  ));

  a_update_range :
  assert property (@(posedge clk) disable iff (rst)
      s_map_valid |-> int'(s_map_esb) < EXCHANGES && int'(s_map_slot) < (1 << LOGIN_LOG2));

  a_walk_held :
  assert property (@(posedge clk) disable iff (rst)
      walk_request && !walk_grant |=> walk_request && $stable(
      walk_row
  ));

  // ---- Walk ----------------------------------------------------------------------
  a_walk_sees_updates :
  assert property (@(posedge clk) disable iff (rst) read_reg |-> walk_data == expected_row);

  // Every cycle a walk read waits, the port reads or writes an update, so an
  // update holds the walk back by at most two cycles.
  a_walk_wait_charged :
  assert property (@(posedge clk) disable iff (rst)
      walk_request && !walk_grant && init_done |-> queue_pop || write_pending_reg);

  a_walk_bound :
  assert property (@(posedge clk) disable iff (rst) walk_wait_reg <= WALK_BOUND);

  a_no_walk_in_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !walk_grant);

endmodule
