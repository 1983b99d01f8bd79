// ============================================================================
// cfx_reclaim_checker.sv : reclaim pass handshake and map assertions
// ============================================================================
`include "cfx_defs.vh"

module cfx_reclaim_checker #(
    parameter int EXCH_LOG2  = 12,
    parameter int LOGIN_LOG2 = 9
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   s_stale_valid,
    input logic [`CFX_SLOT_W-1:0] s_stale_slot,
    input logic                   m_pass_done,
    input logic                   s_map_valid,
    input logic                   s_map_ready,
    input logic [ `CFX_ESB_W-1:0] s_map_esb,
    input logic [`CFX_SLOT_W-1:0] s_map_slot,
    input logic                   s_map_set,
    input logic                   m_term_valid,
    input logic                   m_term_ready,
    input logic [ `CFX_ESB_W-1:0] m_term_esb,
    input logic                   busy,
    input logic                   event_ready,
    input logic                   match_push,
    input logic                   match_ready,
    input logic                   pass_active,
    input logic                   walking,
    input logic                   init_active,
    input logic                   write_pending,
    input logic                   queue_pop,
    input logic                   queue_valid,
    input logic                   queue_push,
    input logic [ `CFX_ESB_W-1:0] queue_head_esb,
    input logic                   walk_grant,
    input logic [ `CFX_ESB_W-1:0] walk_row
);

  localparam int EXCHANGES = 1 << EXCH_LOG2;
  localparam int LOGINS = 1 << LOGIN_LOG2;

  // ---- Reset ----------------------------------------------------------------
  a_ready_in_reset :
  assert property (@(posedge clk) rst |-> !s_map_ready);

  a_empty_after_reset :
  assert property (@(posedge clk) rst |=> !m_term_valid && !m_pass_done && !pass_active);

  // ---- Inputs, as their sources must drive them -----------------------------
  a_map_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_map_valid && !s_map_ready |=> s_map_valid && $stable(
      {s_map_esb, s_map_slot, s_map_set}
  ));

  a_map_range :
  assert property (@(posedge clk) disable iff (rst)
      s_map_valid |-> int'(s_map_esb) < EXCHANGES && (!s_map_set || int'(s_map_slot) < LOGINS));

  a_stale_range :
  assert property (@(posedge clk) disable iff (rst) s_stale_valid |-> int'(s_stale_slot) < LOGINS);

  // The stale event has no ready: its source starts at most two passes ahead.
  a_stale_room :
  assert property (@(posedge clk) disable iff (rst) s_stale_valid |-> event_ready);

  // ---- Terminate requests ---------------------------------------------------
  a_term_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_term_valid && !m_term_ready |=> m_term_valid && $stable(
      m_term_esb
  ));

  a_term_range :
  assert property (@(posedge clk) disable iff (rst) m_term_valid |-> int'(m_term_esb) < EXCHANGES);

  a_term_in_pass :
  assert property (@(posedge clk) disable iff (rst) m_term_valid |-> pass_active);

  a_done_clear :
  assert property (@(posedge clk) disable iff (rst) m_pass_done |-> !m_term_valid && !pass_active);

  // Requests of one pass leave in increasing ESB order.
  logic                  sent_any_reg;
  logic [`CFX_ESB_W-1:0] sent_last_reg;

  always @(posedge clk) begin
    if (rst || m_pass_done) begin
      sent_any_reg <= 1'b0;
    end else if (m_term_valid && m_term_ready) begin
      sent_any_reg  <= 1'b1;
      sent_last_reg <= m_term_esb;
    end
  end

  a_term_order :
  assert property (@(posedge clk) disable iff (rst)
      m_term_valid && sent_any_reg |-> m_term_esb > sent_last_reg);

  // ---- Map port -------------------------------------------------------------
  a_map_port :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {init_active, write_pending, queue_pop, walk_grant}
  ));

  a_write_follows_read :
  assert property (@(posedge clk) disable iff (rst) queue_pop |=> write_pending);

  a_walk_in_pass :
  assert property (@(posedge clk) disable iff (rst) walk_grant |-> walking);

  // ---- Update queue ---------------------------------------------------------
  // Updates leave in arrival order.
  localparam int QUEUE_DEPTH = 8;

  int pending_esb [$];
  int written_esb;
  always @(posedge clk) begin
    if (rst) begin
      pending_esb.delete();
    end else begin
      if (queue_pop) begin
        a_pop_order : assert (pending_esb.size() != 0 && pending_esb[0] == int'(queue_head_esb));
        if (pending_esb.size() != 0) void'(pending_esb.pop_front());
      end
      if (queue_push) begin
        pending_esb.push_back(int'(s_map_esb));
      end
    end
  end

  a_queue_bound :
  assert property (@(posedge clk) disable iff (rst) pending_esb.size() <= QUEUE_DEPTH);

  a_queue_valid :
  assert property (@(posedge clk) disable iff (rst) queue_valid == (pending_esb.size() != 0));

  a_match_room :
  assert property (@(posedge clk) disable iff (rst) match_push |-> match_ready);

  a_busy :
  assert property (@(posedge clk) disable iff (rst)
      (pass_active || m_term_valid || queue_valid || write_pending) |-> busy);

  // ---- Coverage --------------------------------------------------------------
  c_update_during_walk :
  cover property (@(posedge clk) disable iff (rst) s_map_valid && walking);

  c_walk_row_updated :
  cover property (@(posedge clk) disable iff (rst)
      walk_grant && s_map_valid && int'(s_map_esb) / `CFX_MAP_ENTRIES == int'(walk_row));

  c_terminate_stall :
  cover property (@(posedge clk) disable iff (rst) m_term_valid && !m_term_ready);

endmodule
