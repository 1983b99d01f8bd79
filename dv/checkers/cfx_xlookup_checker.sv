// ============================================================================
// cfx_xlookup_checker.sv : exchange lookup handshake and ownership assertions
// ============================================================================
`include "cfx_defs.vh"

module cfx_xlookup_checker #(
    parameter int EXCH_LOG2   = 12,
    parameter int LOGIN_LOG2  = 9,
    parameter int WB_ENTRIES  = 8,
    parameter int DRAIN_BOUND = 48
) (
    input logic clk,
    input logic rst,

    // ---- Ports ---------------------------------------------------------------
    input logic                         s_op_valid,
    input logic                         s_op_ready,
    input logic [      `CFX_RXOP_W-1:0] s_op_data,
    input logic [       `CFX_LKL_W-1:0] s_op_login,
    input logic                         m_op_valid,
    input logic                         m_op_ready,
    input logic [      `CFX_RXOP_W-1:0] m_op_data,
    input logic [       `CFX_LKL_W-1:0] m_op_login,
    input logic [       `CFX_XLU_W-1:0] m_op_lookup,
    input logic                         s_update_ready,
    input logic                         s_commit_valid,
    input logic                         s_commit_keep,
    input logic                         s_delete_valid,
    input logic [       `CFX_ESB_W-1:0] s_delete_esb,
    input logic                         s_free_valid,
    input logic [       `CFX_ESB_W-1:0] s_free_esb,
    input logic                         s_end_valid,
    input logic [                 15:0] s_end_frame,
    input logic                         s_close_ahead,
    input logic [`CFX_TX_END_SLOTS-1:0] s_tx_end_valid,
    input logic [`CFX_TX_END_ESB_W-1:0] s_tx_end_esb,
    input logic [`CFX_TX_END_SET_W-1:0] s_tx_end_set,
    input logic                         meet_ahead,
    input logic                         init_done,
    input logic                         busy,

    // ---- Observation points --------------------------------------------------
    input logic                            wait_resolution,
    input logic                            out_push,
    input logic                            out_ready,
    input logic                            wb_alloc_overflow,
    input logic                            wb_cond_overflow,
    input logic                            esb_stage_overflow,
    input logic [             EXCH_LOG2:0] esb_free_count,
    input logic                            esb_take,
    input logic                            esb_ready_valid,
    input logic                            pending_push,
    input logic [ `CFX_FRAME_NUMBER_W-1:0] pending_frame,
    input logic                            commit,
    input logic [          `CFX_ESB_W-1:0] head_esb,
    input logic                            compare_valid,
    input logic                            compare_header,
    input logic [         `CFX_RXOP_W-1:0] compare_op,
    input logic [       `CFX_TAG_WAYS-1:0] way_hit,
    input logic [`CFX_TAG_CAM_ENTRIES-1:0] cam_hit,
    input logic [          WB_ENTRIES-1:0] wb_valid,
    input logic                            drain_grant,
    input logic                            drain_valid,
    input logic                            drain_priority,
    input logic                            wb_update,
    input logic                            wb_room,
    input logic                            drain_write,
    input logic [  $clog2(WB_ENTRIES)-1:0] drain_chosen
);

  localparam int EXCHANGES = 1 << EXCH_LOG2;

  logic                         s_op_fire;
  logic                         m_op_fire;
  logic                         update_valid;
  logic                         commit_fire;
  logic                         free_fire;
  logic [`CFX_XLU_RESULT_W-1:0] m_result;
  logic [       `CFX_ESB_W-1:0] m_esb;
  logic                         m_allocates;

  assign s_op_fire    = s_op_valid && s_op_ready;
  assign m_op_fire    = m_op_valid && m_op_ready;
  assign update_valid = s_commit_valid || s_delete_valid || s_free_valid || s_end_valid;
  assign commit_fire  = s_commit_valid && s_update_ready;
  assign free_fire    = s_free_valid && s_update_ready;
  assign m_result     = m_op_lookup[`CFX_XLU_RESULT];
  assign m_esb        = m_op_lookup[`CFX_XLU_ESB];
  assign m_allocates  = m_result == `CFX_XLU_OPEN || m_result == `CFX_XLU_REPLACE;

  // ---- Build parameters ------------------------------------------------------
  initial begin
    assert (EXCH_LOG2 >= 8 && EXCH_LOG2 <= `CFX_EXCH_LOG2_MAX)
    else $fatal(1, "cfx_xlookup EXCH_LOG2 %0d outside 8 to 12", EXCH_LOG2);
    assert (LOGIN_LOG2 >= 4 && LOGIN_LOG2 <= `CFX_LOGIN_LOG2_MAX)
    else $fatal(1, "cfx_xlookup LOGIN_LOG2 %0d outside 4 to 9", LOGIN_LOG2);
  end

  // ---- Reset and initialisation ----------------------------------------------
  a_no_accept_in_init :
  assert property (@(posedge clk) !init_done |-> !s_op_ready);

  a_empty_after_reset :
  assert property (@(posedge clk) rst |=> !m_op_valid && !init_done);

  a_no_update_in_init :
  assert property (@(posedge clk) !init_done |-> !s_update_ready);

  // ---- Handshakes ------------------------------------------------------------
  a_input_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_op_valid && !s_op_ready |=> s_op_valid && $stable(
      s_op_data
  ) && $stable(
      s_op_login
  ));

  a_output_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_op_valid && !m_op_ready |=>
      m_op_valid && $stable(
      m_op_data
  ) && $stable(
      m_op_login
  ) && $stable(
      m_op_lookup
  ));

  // Updates offered while the lookup is not ready are held unchanged.
  a_update_hold :
  assert property (@(posedge clk) disable iff (rst) update_valid && !s_update_ready |=> $stable(
      {s_commit_valid, s_commit_keep, s_delete_valid, s_delete_esb}
  ) && $stable(
      {s_free_valid, s_free_esb, s_end_valid, s_end_frame}
  ));

  a_output_room :
  assert property (@(posedge clk) disable iff (rst) out_push |-> out_ready);

  a_busy :
  assert property (@(posedge clk) disable iff (rst) m_op_valid || !init_done |-> busy);

  // A key lookup is never issued while a close or abort is ahead of it.
  a_key_after_close :
  assert property (@(posedge clk) disable iff (rst) compare_valid |-> !$past(s_close_ahead));

  // ---- Transmit ends ahead ------------------------------------------------------
  // A header pass meets a listed transmit end when it looks up the end's tag
  // set by key or names the end's ESB index by RX_ID. No such pass is issued
  // while the end is listed, and meet_ahead is high one cycle after a cycle
  // in which such a pass was between its issue and the tracker. The queue
  // holds the passes that have left the compare stage, so the one in it is
  // added.
  localparam int SET_W = EXCH_LOG2 - 1;

  function automatic logic meets_listed(
      logic [`CFX_RXOP_W-1:0] op, logic [`CFX_TX_END_SLOTS-1:0] valid,
      logic [`CFX_TX_END_ESB_W-1:0] esb, logic [`CFX_TX_END_SET_W-1:0] set);
    logic [`CFX_HDR_W-1:0] header;
    logic [15:0] rx_id;
    logic [`CFX_TAG_SET_W-1:0] op_set;
    header = op[`CFX_RXOP_HDR];
    rx_id  = header[`CFX_HDR_RX_ID];
    op_set = op[`CFX_RXOP_TAG_SET];
    for (int slot = 0; slot < `CFX_TX_END_SLOTS; slot++) begin
      if (!valid[slot]) continue;
      if (rx_id == `CFX_RX_ID_NONE) begin
        if (op_set[SET_W-1:0] == set[slot*`CFX_TAG_SET_W+:SET_W]) return 1'b1;
      end else if (rx_id[EXCH_LOG2-1:0] == esb[slot*`CFX_ESB_W+:EXCH_LOG2]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  logic [`CFX_RXOP_W-1:0] header_queue  [$];
  logic                   header_out;
  logic                   meet_expected;

  assign header_out = m_op_fire && m_op_data[`CFX_RXOP_KIND] == `CFX_OP_HEADER;

  always_comb begin
    meet_expected = compare_header &&
        meets_listed(compare_op, s_tx_end_valid, s_tx_end_esb, s_tx_end_set);
    foreach (header_queue[i])
    if (meets_listed(header_queue[i], s_tx_end_valid, s_tx_end_esb, s_tx_end_set))
      meet_expected = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      header_queue.delete();
    end else begin
      if (header_out) void'(header_queue.pop_front());
      if (compare_header) header_queue.push_back(compare_op);
    end
  end

  a_header_after_tx_end :
  assert property (@(posedge clk) disable iff (rst) compare_header |-> !meets_listed(
      compare_op, $past(s_tx_end_valid), $past(s_tx_end_esb), $past(s_tx_end_set)
  ));

  a_meet_ahead :
  assert property (@(posedge clk) disable iff (rst) $past(
      !rst
  ) |-> meet_ahead == $past(
      meet_expected
  ));

  a_header_count :
  assert property (@(posedge clk) disable iff (rst) header_out |-> header_queue.size() != 0);

  // ---- Record order at the input ---------------------------------------------
  // A header pass is followed by the end pass of its frame before any other
  // header pass. This is what lets a waiting header pass never block the
  // resolution it waits for.
  typedef struct {
    logic [`CFX_FRAME_NUMBER_W-1:0] frame;
    logic                           ended;
  } unresolved_frame_t;

  logic                                        header_open;
  logic              [`CFX_FRAME_NUMBER_W-1:0] header_frame;
  unresolved_frame_t                           pending_frames[$];

  always @(posedge clk) begin
    if (rst) begin
      header_open = 1'b0;
      pending_frames.delete();
    end else begin
      // a waiting header pass never waits on an open whose end pass is behind it
      if (wait_resolution) begin
        foreach (pending_frames[i]) begin
          a_wait_has_end :
          assert (pending_frames[i].ended)
          else
            $error(
                "cfx_xlookup: a header pass waits on frame %0d, whose end pass has not arrived",
                pending_frames[i].frame
            );
        end
      end

      if (commit && pending_frames.size() != 0) begin
        void'(pending_frames.pop_front());
      end
      if (pending_push) begin
        unresolved_frame_t entry;
        entry.frame = pending_frame;
        entry.ended = !(header_open && header_frame == pending_frame);
        pending_frames.push_back(entry);
      end

      if (s_op_fire) begin
        if (s_op_data[`CFX_RXOP_KIND] == `CFX_OP_HEADER) begin
          a_header_after_end :
          assert (!header_open)
          else
            $error(
                "cfx_xlookup: header pass of frame %0d before the end pass of frame %0d",
                s_op_data[`CFX_RXOP_FRAME],
                header_frame
            );
          header_open  = 1'b1;
          header_frame = s_op_data[`CFX_RXOP_FRAME];
        end else begin
          a_end_after_header :
          assert (header_open && s_op_data[`CFX_RXOP_FRAME] == header_frame)
          else
            $error(
                "cfx_xlookup: end pass of frame %0d without its header pass",
                s_op_data[`CFX_RXOP_FRAME]
            );
          header_open = 1'b0;
          foreach (pending_frames[i]) begin
            if (pending_frames[i].frame == s_op_data[`CFX_RXOP_FRAME])
              pending_frames[i].ended = 1'b1;
          end
        end
      end
    end
  end

  // ---- ESB ownership and resolution order ------------------------------------
  logic                  in_use        [EXCHANGES];
  int                    in_use_count;
  int                    taken_not_out;
  logic [`CFX_ESB_W-1:0] unresolved    [        $];

  always @(posedge clk) begin
    if (rst) begin
      foreach (in_use[i]) in_use[i] = 1'b0;
      in_use_count  = 0;
      taken_not_out = 0;
      unresolved.delete();
    end else begin
      // handed out
      if (esb_take) begin
        a_take_ready :
        assert (esb_ready_valid)
        else $error("cfx_xlookup: ESB index taken from an empty free list");
        taken_not_out++;
      end
      if (m_op_fire && m_allocates) begin
        a_esb_range :
        assert (int'(m_esb) < EXCHANGES)
        else $error("cfx_xlookup: ESB index %0d out of range", m_esb);
        a_esb_unique :
        assert (!in_use[int'(m_esb)])
        else $error("cfx_xlookup: ESB index %0d handed out while in use", m_esb);
        if (int'(m_esb) < EXCHANGES) begin
          in_use[int'(m_esb)] = 1'b1;
        end
        in_use_count++;
        taken_not_out--;
        unresolved.push_back(m_esb);
      end

      // resolved in order
      if (commit_fire) begin
        a_commit_pending :
        assert (unresolved.size() != 0)
        else $error("cfx_xlookup: commit with no open or replace handed out");
        if (unresolved.size() != 0) begin
          a_commit_order :
          assert (commit && head_esb == unresolved[0])
          else
            $error("cfx_xlookup: commit resolves ESB %0d, expected %0d", head_esb, unresolved[0]);
          if (!s_commit_keep) begin
            in_use[int'(unresolved[0])] = 1'b0;
            in_use_count--;
          end
          void'(unresolved.pop_front());
        end
      end

      // returned
      if (free_fire) begin
        a_free_in_use :
        assert (int'(s_free_esb) < EXCHANGES && in_use[int'(s_free_esb)])
        else $error("cfx_xlookup: ESB index %0d freed while not in use", s_free_esb);
        foreach (unresolved[i]) begin
          a_free_resolved :
          assert (unresolved[i] != s_free_esb)
          else $error("cfx_xlookup: ESB index %0d freed before its open was resolved", s_free_esb);
        end
        if (int'(s_free_esb) < EXCHANGES && in_use[int'(s_free_esb)]) begin
          in_use[int'(s_free_esb)] = 1'b0;
          in_use_count--;
        end
      end
    end
  end

  // Every index is free, handed out on the way to the output, or in use.
  a_free_count :
  assert property (@(posedge clk) disable iff (rst)
      int'(esb_free_count) + in_use_count + taken_not_out == EXCHANGES);

  a_free_stage :
  assert property (@(posedge clk) disable iff (rst) !esb_stage_overflow);

  // ---- Tag compare -----------------------------------------------------------
  a_one_hit :
  assert property (@(posedge clk) disable iff (rst) compare_valid |-> $onehot0({way_hit, cam_hit}));

  // ---- Results ---------------------------------------------------------------
  // Records that are not a context or ABTS header pass found by its login
  // carry only the drop they came with.
  logic                  m_pass;
  logic [`CFX_HDR_W-1:0] m_hdr;
  logic [          15:0] m_rx_id;

  assign m_hdr = m_op_data[`CFX_RXOP_HDR];
  assign m_rx_id = m_hdr[`CFX_HDR_RX_ID];
  assign m_pass  = m_op_data[`CFX_RXOP_KIND] != `CFX_OP_HEADER ||
      m_op_data[`CFX_RXOP_CLASS] == `CFX_CLASS_FIRMWARE ||
      m_op_login[`CFX_LKL_DROP] != `CFX_DROP_NONE;

  a_pass_result :
  assert property (@(posedge clk) disable iff (rst)
      m_op_valid && m_pass |->
      m_op_lookup == {m_op_login[`CFX_LKL_DROP], {(`CFX_XLU_W - `CFX_DROP_W) {1'b0}}});

  a_by_rx_id :
  assert property (@(posedge clk) disable iff (rst)
      m_op_valid && !m_pass && m_rx_id != `CFX_RX_ID_NONE |->
      m_result == `CFX_XLU_BY_RX_ID && m_esb == m_rx_id[`CFX_ESB_W-1:0] &&
      m_op_lookup[`CFX_XLU_DROP] == ((int'(m_rx_id) >= EXCHANGES) ? `CFX_DROP_RX_ID : `CFX_DROP_NONE));

  a_result_code :
  assert property (@(posedge clk) disable iff (rst) m_op_valid |-> m_result <= `CFX_XLU_BY_RX_ID);

  a_none_has_drop :
  assert property (@(posedge clk) disable iff (rst)
      m_op_valid && !m_pass && m_result == `CFX_XLU_NONE |-> m_op_lookup[`CFX_XLU_DROP] != `CFX_DROP_NONE);

  a_way_range :
  assert property (@(posedge clk) disable iff (rst)
      m_op_valid && (m_result == `CFX_XLU_HIT || m_allocates) && !m_op_lookup[`CFX_XLU_IN_CAM] |->
      m_op_lookup[`CFX_XLU_WAY] < `CFX_TAG_WAYS);

  // ---- Write buffer ----------------------------------------------------------
  // An update reaches the RAM within DRAIN_BOUND cycles of entering the buffer
  // or of the previous write of its row.
  int unwritten[WB_ENTRIES];
  int unwritten_max;
  int occupancy_max;

  always @(posedge clk) begin
    if (rst) begin
      foreach (unwritten[i]) unwritten[i] = 0;
    end else begin
      if ($countones(wb_valid) > occupancy_max) occupancy_max = $countones(wb_valid);
      for (int i = 0; i < WB_ENTRIES; i++) begin
        if (!wb_valid[i] || (drain_grant && drain_write && int'(drain_chosen) == i)) begin
          unwritten[i] = 0;
        end else begin
          unwritten[i]++;
          if (unwritten[i] > unwritten_max) unwritten_max = unwritten[i];
          a_drain_bound :
          assert (unwritten[i] <= DRAIN_BOUND)
          else
            $error("cfx_xlookup: write buffer entry %0d unwritten for %0d cycles", i, unwritten[i]);
        end
      end
    end
  end

  initial begin
    unwritten_max = 0;
    occupancy_max = 0;
  end

  final begin
    $display("cfx_xlookup_checker: write buffer held up to %0d rows, a row waited up to %0d cycles",
             occupancy_max, unwritten_max);
  end

  a_wb_alloc :
  assert property (@(posedge clk) disable iff (rst) !wb_alloc_overflow);

  // The rules under which the write buffer bounds are proved
  a_wb_room :
  assert property (@(posedge clk) disable iff (rst) wb_update |-> wb_room);

  a_wb_drain_first :
  assert property (@(posedge clk) disable iff (rst)
      init_done && drain_priority && drain_valid |-> drain_grant);

  a_wb_grant_request :
  assert property (@(posedge clk) disable iff (rst) drain_grant |-> drain_valid);

  a_wb_cond :
  assert property (@(posedge clk) disable iff (rst) !wb_cond_overflow);

  // ---- Flow control ------------------------------------------------------------
  // The ready falls only while the write buffer or the free list staging is
  // nearly full, and the tracker then waits with its updates.
  c_update_wait :
  cover property (@(posedge clk) disable iff (rst) init_done && update_valid && !s_update_ready);

  // ---- Coverage --------------------------------------------------------------
  // Bit 0 of the spare field tells a refusal for want of an ESB index from one
  // for want of a way and a CAM entry.
  c_bucket_and_cam_full :
  cover property (@(posedge clk) disable iff (rst)
      m_op_valid && m_op_ready && m_op_lookup[`CFX_XLU_DROP] == `CFX_DROP_REFUSED &&
      !m_op_lookup[0]);

  c_exchanges_exhausted :
  cover property (@(posedge clk) disable iff (rst)
      m_op_valid && m_op_ready && m_op_lookup[`CFX_XLU_DROP] == `CFX_DROP_REFUSED &&
      m_op_lookup[0]);

endmodule
