// ============================================================================
// cfx_top_checker.sv : top-level port protocol assertions
// ============================================================================
`include "cfx_defs.vh"

// Ports are the full top-level port list; not every one has a rule. The
// WLAST bookkeeping is procedural.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */

module cfx_top_checker (
    input logic         clk,
    input logic         rst,
    // MAC receive
    input logic         s_rx_valid,
    input logic         s_rx_ready,
    input logic         s_rx_header,
    input logic [  7:0] s_rx_r_ctl,
    input logic [ 23:0] s_rx_d_id,
    input logic [  7:0] s_rx_cs_ctl,
    input logic [ 23:0] s_rx_s_id,
    input logic [  7:0] s_rx_type,
    input logic [ 23:0] s_rx_f_ctl,
    input logic [  7:0] s_rx_seq_id,
    input logic [  7:0] s_rx_df_ctl,
    input logic [ 15:0] s_rx_seq_cnt,
    input logic [ 15:0] s_rx_ox_id,
    input logic [ 15:0] s_rx_rx_id,
    input logic [ 31:0] s_rx_parameter,
    input logic [ 10:0] s_rx_flags,
    input logic         s_rx_sof_initiate,
    input logic [255:0] s_rx_data,
    input logic [  5:0] s_rx_bytes,
    input logic         s_rx_last,
    input logic         s_rx_crc_good,
    // MAC transmit
    input logic         m_tx_valid,
    input logic         m_tx_ready,
    input logic         m_tx_header,
    input logic [ 15:0] m_tx_ox_id,
    input logic [255:0] m_tx_data,
    input logic [  5:0] m_tx_bytes,
    input logic         m_tx_last,
    // AXI
    input logic [  3:0] m_axi_awid,
    input logic [ 63:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic [  3:0] m_axi_awcache,
    input logic [  2:0] m_axi_awprot,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [255:0] m_axi_wdata,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [  3:0] m_axi_bid,
    input logic [  1:0] m_axi_bresp,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  3:0] m_axi_arid,
    input logic [ 63:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic [  3:0] m_axi_arcache,
    input logic [  2:0] m_axi_arprot,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  3:0] m_axi_rid,
    input logic [255:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    // APB
    input logic [ 11:0] s_apb_paddr,
    input logic         s_apb_psel,
    input logic         s_apb_penable,
    input logic         s_apb_pwrite,
    input logic [ 31:0] s_apb_pwdata,
    input logic [ 31:0] s_apb_prdata,
    input logic         s_apb_pready,
    input logic         s_apb_pslverr,
    input logic         irq
);

  localparam int BEAT_BYTES = `CFX_AXI_DATA_W / 8;
  localparam int MAX_BEATS = `CFX_AXI_MAX_BEATS;
  localparam longint PAGE_4K = 4096;

  // ---- Fields held with their valid ------------------------------------------
  logic [468:0] rx_fields;
  assign rx_fields = {
    s_rx_header,
    s_rx_last,
    s_rx_data,
    s_rx_bytes,
    s_rx_r_ctl,
    s_rx_d_id,
    s_rx_cs_ctl,
    s_rx_s_id,
    s_rx_type,
    s_rx_f_ctl,
    s_rx_flags,
    s_rx_seq_id,
    s_rx_df_ctl,
    s_rx_seq_cnt,
    s_rx_ox_id,
    s_rx_rx_id,
    s_rx_parameter,
    s_rx_sof_initiate,
    s_rx_crc_good
  };
  logic [279:0] tx_fields;
  assign tx_fields = {m_tx_header, m_tx_data, m_tx_last, m_tx_bytes, m_tx_ox_id};
  logic [44:0] apb_fields;
  assign apb_fields = {s_apb_paddr, s_apb_pwrite, s_apb_pwdata};
  logic [87:0] aw_fields;
  assign aw_fields = {
    m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot
  };
  logic [288:0] w_fields;
  assign w_fields = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
  logic [87:0] ar_fields;
  assign ar_fields = {
    m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot
  };
  logic [5:0] b_fields;
  assign b_fields = {m_axi_bid, m_axi_bresp};
  logic [262:0] r_fields;
  assign r_fields = {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast};

  // ---- Reset ------------------------------------------------------------------
  // Every port is idle while rst is asserted. The reset is synchronous, so the
  // rule holds from the second cycle of a reset.
  logic rst_seen_reg;
  // Known at the first edge, before the reset has reached the flops
  initial rst_seen_reg = 1'b0;
  always @(posedge clk) rst_seen_reg <= rst;

  a_reset_idle :
  assert property (@(posedge clk) rst && rst_seen_reg |-> !s_rx_ready && !m_tx_valid && !m_axi_awvalid &&
                   !m_axi_wvalid && !m_axi_bready && !m_axi_arvalid && !m_axi_rready &&
                   !s_apb_pready && !irq)
  else $error("a port is not idle in reset");

  // ---- MAC receive (testbench side) -------------------------------------------
  a_rx_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_rx_valid && !s_rx_ready |=> s_rx_valid && $stable(
      rx_fields
  ))
  else $error("MAC receive inputs changed while s_rx_valid waited for s_rx_ready");

  a_rx_bytes :
  assert property (@(posedge clk) disable iff (rst)
      s_rx_valid && !s_rx_header |-> (s_rx_last ? (s_rx_bytes >= 1 && s_rx_bytes <= 32) :
                                                  s_rx_bytes == 32))
  else $error("s_rx_bytes out of range for a payload transfer");

  // ---- MAC transmit -----------------------------------------------------------
  a_tx_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_tx_valid && !m_tx_ready |=> m_tx_valid && $stable(
      tx_fields
  ))
  else $error("m_tx_valid fell or the transmit fields changed before the transfer");

  // ---- APB ------------------------------------------------------------------------
  a_apb_setup :
  assert property (@(posedge clk) disable iff (rst)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable && $stable(
      apb_fields
  ))
  else $error("APB setup phase not followed by a stable access phase");

  a_apb_two_cycles :
  assert property (@(posedge clk) disable iff (rst) s_apb_psel && s_apb_penable |-> s_apb_pready)
  else $error("APB access phase without PREADY; every access takes two cycles");

  a_apb_ready_phase :
  assert property (@(posedge clk) disable iff (rst) s_apb_pready |-> s_apb_psel && s_apb_penable)
  else $error("PREADY outside an APB access phase");

  a_apb_word_aligned :
  assert property (@(posedge clk) disable iff (rst)
      s_apb_psel && s_apb_penable && s_apb_pready && s_apb_paddr[1:0] != 2'b00 |-> s_apb_pslverr)
  else $error("APB access with paddr[1:0] other than zero completed without PSLVERR");

  // ---- AXI stability --------------------------------------------------------------
  a_aw_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      aw_fields
  ))
  else $error("AWVALID fell or AW fields changed before AWREADY");

  a_w_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      w_fields
  ))
  else $error("WVALID fell or W fields changed before WREADY");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      ar_fields
  ))
  else $error("ARVALID fell or AR fields changed before ARREADY");

  a_b_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      b_fields
  ))
  else $error("BVALID fell or B fields changed before BREADY");

  a_r_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(
      r_fields
  ))
  else $error("RVALID fell or R fields changed before RREADY");

  // ---- AXI burst shape --------------------------------------------------------------
  a_aw_shape :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid |-> m_axi_awsize == `CFX_AXI_SIZE_32B && m_axi_awburst == `CFX_AXI_BURST_INCR &&
      m_axi_awlen < MAX_BEATS && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000)
  else $error("AW size, burst, cache, prot or length outside the interface specification");

  a_ar_shape :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid |-> m_axi_arsize == `CFX_AXI_SIZE_32B && m_axi_arburst == `CFX_AXI_BURST_INCR &&
      m_axi_arlen < MAX_BEATS && m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b000)
  else $error("AR size, burst, cache, prot or length outside the interface specification");

  function automatic bit crosses_4k(logic [63:0] addr, logic [7:0] len);
    longint first = longint'(addr) & ~longint'(BEAT_BYTES - 1);
    longint last = first + BEAT_BYTES * (longint'(len) + 1) - 1;
    return (first / PAGE_4K) != (last / PAGE_4K);
  endfunction

  a_aw_4k :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |-> !crosses_4k(
      m_axi_awaddr, m_axi_awlen
  ))
  else $error("write burst crosses a 4 KB boundary");

  a_ar_4k :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |-> !crosses_4k(
      m_axi_araddr, m_axi_arlen
  ))
  else $error("read burst crosses a 4 KB boundary");

  // ---- WLAST count --------------------------------------------------------------------
  // Write data follows the order of the write addresses, so burst lengths are
  // matched in order; W may run ahead of its address.
  int aw_lengths[$];
  int w_lengths [$];
  int w_beats;

  always @(posedge clk) begin
    if (rst) begin
      aw_lengths.delete();
      w_lengths.delete();
      w_beats = 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) aw_lengths.push_back(int'(m_axi_awlen) + 1);
      if (m_axi_wvalid && m_axi_wready) begin
        w_beats++;
        if (m_axi_wlast) begin
          w_lengths.push_back(w_beats);
          w_beats = 0;
        end
        a_w_burst_bound :
        assert (w_beats <= MAX_BEATS)
        else $error("W burst runs past %0d beats without WLAST", MAX_BEATS);
      end
      while (aw_lengths.size() != 0 && w_lengths.size() != 0) begin
        a_wlast_count :
        assert (aw_lengths[0] == w_lengths[0])
        else $error("W burst of %0d beats for an AW of %0d beats", w_lengths[0], aw_lengths[0]);
        void'(aw_lengths.pop_front());
        void'(w_lengths.pop_front());
      end
    end
  end

  // ---- Coverage -----------------------------------------------------------------------
  // Header fields of the frame before the one now arriving, and the unit ports
  // that show requests meeting inside the block
  localparam int ABTS_WINDOW = 16;

  logic        rx_header_fire;
  logic        rx_last_fire;
  logic [39:0] rx_exchange;
  logic [39:0] frame_exchange_reg;
  logic [ 7:0] frame_seq_id_reg;
  logic [15:0] frame_seq_cnt_reg;
  logic [31:0] frame_parameter_reg;
  logic        frame_end_seq_reg;
  logic        frame_rel_off_reg;
  logic        frame_abts_reg;
  logic        last_beat_reg;
  int          since_data_reg;

  assign rx_header_fire = s_rx_valid && s_rx_ready && s_rx_header;
  assign rx_last_fire   = s_rx_valid && s_rx_ready && s_rx_last;
  assign rx_exchange    = {s_rx_s_id, s_rx_ox_id};

  always @(posedge clk) begin
    if (rst) begin
      frame_exchange_reg  <= '0;
      frame_seq_id_reg    <= '0;
      frame_seq_cnt_reg   <= '0;
      frame_parameter_reg <= '0;
      frame_end_seq_reg   <= 1'b1;
      frame_rel_off_reg   <= 1'b0;
      frame_abts_reg      <= 1'b1;
      last_beat_reg       <= 1'b0;
      since_data_reg      <= ABTS_WINDOW;
    end else begin
      if (rx_header_fire) begin
        frame_exchange_reg  <= rx_exchange;
        frame_seq_id_reg    <= s_rx_seq_id;
        frame_seq_cnt_reg   <= s_rx_seq_cnt;
        frame_parameter_reg <= s_rx_parameter;
        frame_end_seq_reg   <= s_rx_flags[`CFX_FLAG_END_SEQ];
        frame_rel_off_reg   <= s_rx_flags[`CFX_FLAG_REL_OFF];
        frame_abts_reg      <= s_rx_r_ctl == `CFX_RCTL_ABTS;
      end
      last_beat_reg <= rx_last_fire;
      if (rx_last_fire && !(rx_header_fire ? s_rx_r_ctl == `CFX_RCTL_ABTS : frame_abts_reg)) begin
        since_data_reg <= 0;
      end else if (since_data_reg < ABTS_WINDOW) begin
        since_data_reg <= since_data_reg + 1;
      end
    end
  end

  logic same_exchange;
  logic same_sequence;
  assign same_exchange = rx_exchange == frame_exchange_reg;
  assign same_sequence = same_exchange && s_rx_seq_id == frame_seq_id_reg;

  c_back_to_back_sequence :
  cover property (@(posedge clk) disable iff (rst) rx_header_fire && last_beat_reg && same_sequence);

  c_reverse_offset :
  cover property (@(posedge clk) disable iff (rst)
      rx_header_fire && same_sequence && s_rx_flags[`CFX_FLAG_REL_OFF] && frame_rel_off_reg &&
      s_rx_parameter < frame_parameter_reg);

  // A sequence left open whose next frame starts another sequence out of count
  c_loss_at_sequence_boundary :
  cover property (@(posedge clk) disable iff (rst)
      rx_header_fire && same_exchange && !frame_abts_reg && s_rx_r_ctl != `CFX_RCTL_ABTS &&
      s_rx_seq_id != frame_seq_id_reg && !frame_end_seq_reg &&
      s_rx_seq_cnt != frame_seq_cnt_reg + 16'd1);

  c_abts_in_pipeline :
  cover property (@(posedge clk) disable iff (rst)
      rx_header_fire && s_rx_r_ctl == `CFX_RCTL_ABTS && same_exchange && !frame_abts_reg &&
      since_data_reg < ABTS_WINDOW);

  c_crc_error :
  cover property (@(posedge clk) disable iff (rst) rx_last_fire && !s_rx_crc_good);

  c_axi_write_error :
  cover property (@(posedge clk) disable iff (rst) m_axi_bvalid && m_axi_bready && m_axi_bresp[1]);

  c_axi_read_error :
  cover property (@(posedge clk) disable iff (rst) m_axi_rvalid && m_axi_rready && m_axi_rresp[1]);

  c_apb_during_frame :
  cover property (@(posedge clk) disable iff (rst)
      s_apb_psel && s_apb_penable && s_apb_pwrite && s_rx_valid && s_rx_ready);

  // ---- Coverage inside the block ------------------------------------------------------
  // Unit ports reached by name from the bound instance. A frame is in its
  // window from its header pass to its end pass, which share its payload handle.
  logic                     op_fire;
  logic                     op_header;
  logic [   `CFX_ESB_W-1:0] op_esb;
  logic [ `CFX_FLAGS_W-1:0] op_flags;
  logic [`CFX_HANDLE_W-1:0] op_handle;
  logic [   `CFX_ESB_W-1:0] window_esb        [int];
  bit                       window_last       [int];
  bit                       check_meets_reg;
  bit                       reclaim_meets_reg;
  bit                       command_meets_reg;

  assign op_fire   = u_tracker.s_op_valid && u_tracker.s_op_ready;
  assign op_header = u_tracker.s_op_data[`CFX_RXOP_KIND] == `CFX_OP_HEADER;
  assign op_esb    = u_tracker.s_op_lookup[`CFX_XLU_ESB];
  assign op_flags  = u_tracker.s_op_data[`CFX_RXOP_FLAGS];
  assign op_handle = u_tracker.s_op_data[`CFX_RXOP_HANDLE];

  function automatic bit in_window(logic [`CFX_ESB_W-1:0] esb);
    if (u_tracker.s_op_valid && op_header && op_esb == esb) return 1'b1;
    foreach (window_esb[handle]) begin
      if (window_esb[handle] == esb) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit last_frame_in_window();
    foreach (window_last[handle]) begin
      if (window_last[handle]) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    check_meets_reg   <= 1'b0;
    reclaim_meets_reg <= 1'b0;
    command_meets_reg <= 1'b0;
    if (rst) begin
      window_esb.delete();
      window_last.delete();
    end else begin
      if (u_tracker.s_check_valid && u_tracker.s_check_ready) begin
        check_meets_reg <= last_frame_in_window();
      end
      if (u_tracker.s_term_valid && u_tracker.s_term_ready) begin
        reclaim_meets_reg <= in_window(u_tracker.s_term_esb);
      end
      if (u_tracker.s_host_valid && u_tracker.s_host_ready) begin
        command_meets_reg <= in_window(u_tracker.s_host_rx_id);
      end
      if (op_fire && op_header && u_tracker.s_op_data[`CFX_RXOP_CLASS] == `CFX_CLASS_CONTEXT) begin
        window_esb[int'(op_handle)]  = op_esb;
        window_last[int'(op_handle)] = op_flags[`CFX_FLAG_END_SEQ];
      end else if (op_fire && !op_header) begin
        window_esb.delete(int'(op_handle));
        window_last.delete(int'(op_handle));
      end
    end
  end

  c_timeout_with_last_frame :
  cover property (@(posedge clk) disable iff (rst) check_meets_reg);

  c_reclaim_meets_frame :
  cover property (@(posedge clk) disable iff (rst) reclaim_meets_reg);

  c_command_meets_frame :
  cover property (@(posedge clk) disable iff (rst) command_meets_reg);

  // The executor takes the next command entry as soon as the last one went on
  c_commands_back_to_back :
  cover property (@(posedge clk) disable iff (rst) u_host.exec.entry_take && $past(
      u_host.exec.host_take
  ));

  c_placement_stall :
  cover property (@(posedge clk) disable iff (rst) u_tracker.m_plop_valid && !u_tracker.m_plop_ready);

  c_completion_ring_stall :
  cover property (@(posedge clk) disable iff (rst) u_host.writer.s_event_valid && u_host.writer.ring_full);

  c_login_removed_with_exchanges :
  cover property (@(posedge clk) disable iff (rst) u_reclaim.m_term_valid && u_reclaim.m_term_ready);

  c_unsolicited_ring_full :
  cover property (@(posedge clk) disable iff (rst)
      u_host.alloc.s_uns_reserve_valid && !u_host.alloc.s_uns_reserve_ready);

endmodule
