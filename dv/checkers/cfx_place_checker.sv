// ============================================================================
// cfx_place_checker.sv : placement requester and buffer release assertions
// ============================================================================

module cfx_place_checker #(
    parameter int MAX_OUTSTANDING = 32,
    parameter int RING_OUTSTANDING = 32,
    parameter int MAX_BEATS = 16,
    parameter int PAGE_BYTES = 4096,
    parameter int BEAT_BYTES = 32,
    parameter int BUFFER_ROWS = 1024,
    parameter int INDEX_W = 10
) (
    input logic clk,
    input logic rst,

    input logic s_plop_valid,
    input logic s_plop_ready,
    input logic s_load_valid,
    input logic s_load_ready,
    input logic m_load_done,
    input logic m_load_error,

    input logic        m_pbuf_rd_valid,
    input logic        m_pbuf_rd_ready,
    input logic [ 9:0] m_pbuf_rd_row,
    input logic [10:0] pbuf_write_row,
    input logic [10:0] m_pbuf_release_row,

    input logic         m_dw_aw_valid,
    input logic         m_dw_aw_ready,
    input logic [ 63:0] m_dw_aw_addr,
    input logic [  7:0] m_dw_aw_len,
    input logic         m_dw_w_valid,
    input logic         m_dw_w_ready,
    input logic [255:0] m_dw_w_data,
    input logic [ 31:0] m_dw_w_strb,
    input logic         m_dw_w_last,
    input logic         m_dw_b_valid,
    input logic         m_dw_b_ready,

    input logic         m_rw_aw_valid,
    input logic         m_rw_aw_ready,
    input logic [ 63:0] m_rw_aw_addr,
    input logic [  7:0] m_rw_aw_len,
    input logic         m_rw_w_valid,
    input logic         m_rw_w_ready,
    input logic [255:0] m_rw_w_data,
    input logic [ 31:0] m_rw_w_strb,
    input logic         m_rw_w_last,
    input logic         m_rw_b_valid,
    input logic         m_rw_b_ready,

    input logic        m_sr_ar_valid,
    input logic        m_sr_ar_ready,
    input logic [63:0] m_sr_ar_addr,
    input logic [ 7:0] m_sr_ar_len,
    input logic        m_sr_r_ready,

    input logic         m_event_valid,
    input logic         m_event_ready,
    input logic [255:0] m_event_data,
    input logic         m_uns_filled_valid,

    // internal points
    input logic       context_push,
    input logic       context_room,
    input logic       row_push,
    input logic       row_room,
    input logic       window_active,
    input logic [7:0] window_low_beat,
    input logic [7:0] window_need_low,
    input logic [7:0] window_popped,

    input logic [INDEX_W-1:0] next_index,
    input logic [INDEX_W-1:0] frames_completed,
    input logic               owner_push,
    input logic [INDEX_W-1:0] owner_frame,
    input logic               owner_apply,
    input logic [INDEX_W-1:0] owner_apply_frame,
    input logic               event_push,
    input logic [INDEX_W-1:0] event_tag,
    input logic               event_pop,
    input logic               slot_pending,
    input logic [INDEX_W-1:0] slot_frame,

    input logic plan_write_burst,
    input logic plan_held_lane,
    input logic plan_throttle,
    input logic plan_settle_only,
    input logic writer_burst_done,

    input logic               plan_held_valid,
    input logic [INDEX_W-1:0] plan_held_index,
    input logic               plan_queued_valid,
    input logic [INDEX_W-1:0] plan_queued_index
);

  // ---- Previous cycle --------------------------------------------------------
  logic stepped_reg;
  logic reset_held_reg;

  initial reset_held_reg = 1'b0;
  logic         dw_aw_held_reg;
  logic [ 71:0] dw_aw_last_reg;
  logic         rw_aw_held_reg;
  logic [ 71:0] rw_aw_last_reg;
  logic         sr_ar_held_reg;
  logic [ 71:0] sr_ar_last_reg;
  logic         dw_w_held_reg;
  logic [288:0] dw_w_last_reg;
  logic         rw_w_held_reg;
  logic [288:0] rw_w_last_reg;
  logic         event_held_reg;
  logic [255:0] event_last_reg;
  logic         rd_held_reg;
  logic [  9:0] rd_row_last_reg;
  logic [ 10:0] release_last_reg;

  always @(posedge clk) begin
    stepped_reg      <= !rst;
    reset_held_reg   <= rst;
    dw_aw_held_reg   <= m_dw_aw_valid && !m_dw_aw_ready;
    dw_aw_last_reg   <= {m_dw_aw_addr, m_dw_aw_len};
    rw_aw_held_reg   <= m_rw_aw_valid && !m_rw_aw_ready;
    rw_aw_last_reg   <= {m_rw_aw_addr, m_rw_aw_len};
    sr_ar_held_reg   <= m_sr_ar_valid && !m_sr_ar_ready;
    sr_ar_last_reg   <= {m_sr_ar_addr, m_sr_ar_len};
    dw_w_held_reg    <= m_dw_w_valid && !m_dw_w_ready;
    dw_w_last_reg    <= {m_dw_w_data, m_dw_w_strb, m_dw_w_last};
    rw_w_held_reg    <= m_rw_w_valid && !m_rw_w_ready;
    rw_w_last_reg    <= {m_rw_w_data, m_rw_w_strb, m_rw_w_last};
    event_held_reg   <= m_event_valid && !m_event_ready;
    event_last_reg   <= m_event_data;
    rd_held_reg      <= m_pbuf_rd_valid && !m_pbuf_rd_ready;
    rd_row_last_reg  <= m_pbuf_rd_row;
    release_last_reg <= m_pbuf_release_row;
  end

  // ---- Reset -----------------------------------------------------------------
  // registers take their reset values at the first edge of a reset
  a_idle_in_reset :
  assert property (@(posedge clk) rst && reset_held_reg |-> !s_plop_ready && !s_load_ready && !m_dw_b_ready && !m_rw_b_ready &&
                   !m_sr_r_ready && !m_dw_aw_valid && !m_rw_aw_valid && !m_sr_ar_valid && !m_dw_w_valid &&
                   !m_rw_w_valid && !m_event_valid && !m_pbuf_rd_valid && !m_uns_filled_valid && !m_load_done)
  else $error("cfx_place port active in reset");

  // ---- Valid held until the transfer -----------------------------------------
  a_dw_aw_hold :
  assert property (@(posedge clk) disable iff (rst)
      stepped_reg && dw_aw_held_reg |-> m_dw_aw_valid && {m_dw_aw_addr, m_dw_aw_len} == dw_aw_last_reg);
  a_rw_aw_hold :
  assert property (@(posedge clk) disable iff (rst)
      stepped_reg && rw_aw_held_reg |-> m_rw_aw_valid && {m_rw_aw_addr, m_rw_aw_len} == rw_aw_last_reg);
  a_sr_ar_hold :
  assert property (@(posedge clk) disable iff (rst)
      stepped_reg && sr_ar_held_reg |-> m_sr_ar_valid && {m_sr_ar_addr, m_sr_ar_len} == sr_ar_last_reg);
  a_dw_w_hold :
  assert property (@(posedge clk) disable iff (rst)
      stepped_reg && dw_w_held_reg |-> m_dw_w_valid && {m_dw_w_data, m_dw_w_strb, m_dw_w_last} == dw_w_last_reg);
  a_rw_w_hold :
  assert property (@(posedge clk) disable iff (rst)
      stepped_reg && rw_w_held_reg |-> m_rw_w_valid && {m_rw_w_data, m_rw_w_strb, m_rw_w_last} == rw_w_last_reg);
  a_event_hold :
  assert property (@(posedge clk) disable iff (rst)
      stepped_reg && event_held_reg |-> m_event_valid && m_event_data == event_last_reg);
  a_read_hold :
  assert property (@(posedge clk) disable iff (rst)
      stepped_reg && rd_held_reg |-> m_pbuf_rd_valid && m_pbuf_rd_row == rd_row_last_reg);

  // ---- Burst shape -----------------------------------------------------------
  function automatic bit burst_ok(logic [11:0] offset, logic [7:0] len);
    return (offset[4:0] == 5'd0) && (int'(len) < MAX_BEATS) &&
           (int'(offset) + (int'(len) + 1) * BEAT_BYTES <= PAGE_BYTES);
  endfunction

  a_dw_aw_shape :
  assert property (@(posedge clk) disable iff (rst) m_dw_aw_valid |-> burst_ok(
      m_dw_aw_addr[11:0], m_dw_aw_len
  ))
  else $error("dw burst %h len %0d breaks 16 beats, alignment or 4 KB", m_dw_aw_addr, m_dw_aw_len);
  a_rw_aw_shape :
  assert property (@(posedge clk) disable iff (rst) m_rw_aw_valid |-> burst_ok(
      m_rw_aw_addr[11:0], m_rw_aw_len
  ))
  else $error("rw burst %h len %0d breaks 16 beats, alignment or 4 KB", m_rw_aw_addr, m_rw_aw_len);
  a_sr_ar_shape :
  assert property (@(posedge clk) disable iff (rst) m_sr_ar_valid |-> burst_ok(
      m_sr_ar_addr[11:0], m_sr_ar_len
  ))
  else $error("sr burst %h len %0d breaks 16 beats, alignment or 4 KB", m_sr_ar_addr, m_sr_ar_len);

  // ---- Write order, last beat and bursts in flight ---------------------------
  // W follows its own address: a beat is sent only for an accepted address,
  // and WLAST marks exactly the last beat of that address.
  int dw_lengths     [$];
  int rw_lengths     [$];
  int dw_beat;
  int rw_beat;
  int dw_outstanding;
  int rw_outstanding;

  always @(posedge clk) begin
    if (rst) begin
      dw_lengths.delete();
      rw_lengths.delete();
      dw_beat        = 0;
      rw_beat        = 0;
      dw_outstanding = 0;
      rw_outstanding = 0;
    end else begin
      if (m_dw_aw_valid && m_dw_aw_ready) begin
        dw_lengths.push_back(int'(m_dw_aw_len));
        dw_outstanding++;
      end
      if (m_rw_aw_valid && m_rw_aw_ready) begin
        rw_lengths.push_back(int'(m_rw_aw_len));
        rw_outstanding++;
      end
      if (m_dw_w_valid && m_dw_w_ready) begin
        a_dw_w_after_aw :
        assert (dw_lengths.size() != 0)
        else $error("dw W beat without an accepted address");
        if (dw_lengths.size() != 0) begin
          a_dw_wlast :
          assert (m_dw_w_last == (dw_beat == dw_lengths[0]))
          else $error("dw WLAST %0b on beat %0d of len %0d", m_dw_w_last, dw_beat, dw_lengths[0]);
          if (m_dw_w_last) begin
            void'(dw_lengths.pop_front());
            dw_beat = 0;
          end else begin
            dw_beat++;
          end
        end
      end
      if (m_rw_w_valid && m_rw_w_ready) begin
        a_rw_w_after_aw :
        assert (rw_lengths.size() != 0)
        else $error("rw W beat without an accepted address");
        if (rw_lengths.size() != 0) begin
          a_rw_wlast :
          assert (m_rw_w_last == (rw_beat == rw_lengths[0]))
          else $error("rw WLAST %0b on beat %0d of len %0d", m_rw_w_last, rw_beat, rw_lengths[0]);
          if (m_rw_w_last) begin
            void'(rw_lengths.pop_front());
            rw_beat = 0;
          end else begin
            rw_beat++;
          end
        end
      end
      if (m_dw_b_valid && m_dw_b_ready) begin
        dw_outstanding--;
      end
      a_dw_outstanding :
      assert (dw_outstanding >= 0 && dw_outstanding <= MAX_OUTSTANDING)
      else $error("%0d data bursts in flight", dw_outstanding);
      if (m_rw_b_valid && m_rw_b_ready) begin
        rw_outstanding--;
      end
      a_rw_outstanding :
      assert (rw_outstanding >= 0 && rw_outstanding <= RING_OUTSTANDING)
      else $error("%0d ring bursts in flight", rw_outstanding);
    end
  end


  // ---- Payload buffer rows ---------------------------------------------------
  function automatic int distance(logic [10:0] to, logic [10:0] from);
    return int'(11'(to - from));
  endfunction

  a_release_order :
  assert property (@(posedge clk) disable iff (rst) stepped_reg |-> distance(
      m_pbuf_release_row, release_last_reg
  ) <= BUFFER_ROWS)
  else $error("release row moved back from %0d to %0d", release_last_reg, m_pbuf_release_row);

  a_release_written :
  assert property (@(posedge clk) disable iff (rst) distance(
      pbuf_write_row, m_pbuf_release_row
  ) <= BUFFER_ROWS)
  else $error("release row %0d past write row %0d", m_pbuf_release_row, pbuf_write_row);

  a_read_in_use :
  assert property (@(posedge clk) disable iff (rst)
      m_pbuf_rd_valid |-> int'(10'(m_pbuf_rd_row - m_pbuf_release_row[9:0])) <
                          distance(
      pbuf_write_row, m_pbuf_release_row
  ))
  else
    $error(
        "read of row %0d outside release %0d and write %0d",
        m_pbuf_rd_row,
        m_pbuf_release_row,
        pbuf_write_row
    );

  // ---- Requests into the engine ---------------------------------------------
  // A valid request is held until its transfer, as the source promises.
  logic plop_held_reg;
  logic load_held_reg;

  always @(posedge clk) begin
    plop_held_reg <= s_plop_valid && !s_plop_ready;
    load_held_reg <= s_load_valid && !s_load_ready;
  end

  a_plop_source_holds :
  assert property (@(posedge clk) disable iff (rst) stepped_reg && plop_held_reg |-> s_plop_valid)
  else $error("record withdrawn before the engine took it");
  a_load_source_holds :
  assert property (@(posedge clk) disable iff (rst) stepped_reg && load_held_reg |-> s_load_valid)
  else $error("scatter load withdrawn before the engine took it");

  a_load_error_with_done :
  assert property (@(posedge clk) disable iff (rst) m_load_error |-> m_load_done)
  else $error("load error without load done");

  // ---- Internal queues -------------------------------------------------------
  a_context_room :
  assert property (@(posedge clk) disable iff (rst) context_push |-> context_room)
  else $error("frame context pushed into a full queue");

  a_row_room :
  assert property (@(posedge clk) disable iff (rst) row_push |-> row_room)
  else $error("payload row returned into a full queue");

  // the lowest source beat with data of a produced output beat is still in
  // the two-row window
  function automatic int lowest_beat(logic [7:0] beat, logic [7:0] need_low);
    return ($signed(beat) > $signed(need_low)) ? int'($signed(beat)) : int'(need_low);
  endfunction

  a_window :
  assert property (@(posedge clk) disable iff (rst) window_active |-> lowest_beat(
      window_low_beat, window_need_low
  ) >= 2 * (int'(window_popped) - 2))
  else $error("source beat %0d left the window (%0d rows taken)", window_low_beat, window_popped);

  // ---- Frame indexes ---------------------------------------------------------
  // Every index still in use lies less than half the index range behind the
  // next index to be given, so wrapped differences order every pair. The
  // checker keeps its own copy of the burst owner and event queues. Burst
  // owners of cut-through frames can be applied ahead of those of an older
  // held frame, so an applied owner is removed wherever it stands.
  localparam int HALF_RANGE = 1 << (INDEX_W - 1);

  logic [INDEX_W-1:0] owner_frames[$];
  logic [INDEX_W-1:0] event_tags  [$];

  always @(posedge clk) begin
    if (rst) begin
      owner_frames.delete();
      event_tags.delete();
    end else begin
      if (owner_apply) begin
        int found[$];
        found = owner_frames.find_first_index(x) with (x == owner_apply_frame);
        a_owner_known :
        assert (found.size() != 0)
        else $error("burst owner of frame %0d applied but never planned", owner_apply_frame);
        if (found.size() != 0) owner_frames.delete(found[0]);
      end
      if (owner_push) owner_frames.push_back(owner_frame);
      if (event_pop && event_tags.size() != 0) void'(event_tags.pop_front());
      if (event_push) event_tags.push_back(event_tag);
    end
  end

  function automatic int behind(logic [INDEX_W-1:0] index);
    return int'(INDEX_W'(next_index - index));
  endfunction

  function automatic int oldest_owner();
    int oldest;
    oldest = -1;
    foreach (owner_frames[i])
    if (behind(owner_frames[i]) > oldest) oldest = behind(owner_frames[i]);
    return oldest;
  endfunction

  function automatic bit span_ok();
    if (behind(frames_completed) >= HALF_RANGE) return 1'b0;
    if (slot_pending && behind(slot_frame) >= HALF_RANGE) return 1'b0;
    if (oldest_owner() >= HALF_RANGE) return 1'b0;
    if (event_tags.size() != 0 && behind(event_tags[0]) >= HALF_RANGE) return 1'b0;
    return 1'b1;
  endfunction

  a_index_span :
  assert property (@(posedge clk) disable iff (rst) span_ok())
  else
    $error(
        "index in use %0d or more behind next index %0d (planned %0d, oldest burst %0d behind, event %0d)",
        HALF_RANGE,
        next_index,
        frames_completed,
        oldest_owner(),
        (event_tags.size() != 0) ? int'(event_tags[0]) : -1
    );

  // ---- Throttled held bursts -------------------------------------------------
  // A held burst planned while the held slot is throttled enters an empty
  // write path: every write burst planned before it has sent its last beat.
  // While only the settle cycles throttle it, with the cut slot empty and no
  // cut-through frame on its way, the path may hold up to three bursts. The
  // planner's own count of these bursts is five bits wide.
  localparam int PATH_LIMIT = 31;
  localparam int SETTLE_PATH = 3;

  int path_bursts;

  always @(posedge clk) begin
    if (rst) begin
      path_bursts <= 0;
    end else begin
      a_path_count :
      assert (path_bursts + int'(plan_write_burst) - int'(writer_burst_done) >= 0 &&
              path_bursts + int'(plan_write_burst) - int'(writer_burst_done) <= PATH_LIMIT)
      else $error("%0d write bursts between the planner and their last beat", path_bursts);
      path_bursts <= path_bursts + int'(plan_write_burst) - int'(writer_burst_done);
    end
  end

  a_throttled_alone :
  assert property (@(posedge clk) disable iff (rst)
      plan_write_burst && plan_held_lane && plan_throttle |->
      path_bursts == 0 || (plan_settle_only && path_bursts <= SETTLE_PATH))
  else $error("throttled held burst planned behind %0d write bursts", path_bursts);

  c_throttled_held_burst :
  cover property (@(posedge clk) disable iff (rst)
      plan_write_burst && plan_held_lane && plan_throttle);

  // ---- Queued held frame -----------------------------------------------------
  logic [INDEX_W-1:0] queued_distance;

  assign queued_distance = plan_queued_index - plan_held_index;

  a_queued_behind_held :
  assert property (@(posedge clk) disable iff (rst)
      plan_queued_valid |-> plan_held_valid && queued_distance != '0 &&
                            !queued_distance[INDEX_W-1])
  else $error("queued frame %0d is not younger than held frame %0d", plan_queued_index,
              plan_held_index);

  c_queued_frame :
  cover property (@(posedge clk) disable iff (rst) plan_queued_valid);

  // ---- Coverage --------------------------------------------------------------
  c_write_bursts_in_flight :
  cover property (@(posedge clk) disable iff (rst) dw_outstanding == MAX_OUTSTANDING);

endmodule
