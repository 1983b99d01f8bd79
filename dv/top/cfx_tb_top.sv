// ============================================================================
// cfx_tb_top.sv : top-level testbench
// ============================================================================

// Monitors update class statics from clocked blocks; transmit fields that
// are not checked are left unread.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
`include "cfx_defs.vh"

// Hierarchy of the sequence tracker, for its context access monitor
`ifndef CFX_TB_TRACKER
`define CFX_TB_TRACKER dut.u_tracker
`endif

module cfx_tb_top #(
    parameter int EXCH_LOG2   = 12,
    parameter int LOGIN_LOG2  = 9,
    parameter int MAX_PAYLOAD = 2112
);
  import cfx_tb_pkg::*;

  localparam longint WATCHDOG_DEFAULT = 2_000_000;

  logic   clk;
  logic   rst;
  longint cycle;
  string  test_name;

  // ---- Clock, cycle count and watchdog ------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    TbStats::cycle = cycle + 1;
    tb_sb_set_cycle(cycle + 1);
    if (cycle + 1 > TbStats::watchdog) begin
      $display("FAIL top %s: watchdog at cycle %0d (%0d errors so far)", test_name, cycle + 1,
               tb_sb_errors());
      $finish;
    end
  end

  // ---- Interfaces ---------------------------------------------------------------
  cfx_tb_ctrl_if ctrl (.clk(clk));
  assign rst = ctrl.rst;

  cfx_tb_mac_rx_if rx (
      .clk(clk),
      .rst(rst)
  );
  cfx_tb_mac_tx_if tx (
      .clk(clk),
      .rst(rst)
  );
  cfx_tb_axi_if axi (
      .clk(clk),
      .rst(rst)
  );
  cfx_tb_apb_if apb (
      .clk(clk),
      .rst(rst)
  );

  // ---- Design -------------------------------------------------------------------
  cfx_top #(
      .EXCH_LOG2  (EXCH_LOG2),
      .LOGIN_LOG2 (LOGIN_LOG2),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .s_rx_valid       (rx.valid),
      .s_rx_ready       (rx.ready),
      .s_rx_header      (rx.header),
      .s_rx_r_ctl       (rx.r_ctl),
      .s_rx_d_id        (rx.d_id),
      .s_rx_cs_ctl      (rx.cs_ctl),
      .s_rx_s_id        (rx.s_id),
      .s_rx_type        (rx.type_),
      .s_rx_f_ctl       (rx.f_ctl),
      .s_rx_seq_id      (rx.seq_id),
      .s_rx_df_ctl      (rx.df_ctl),
      .s_rx_seq_cnt     (rx.seq_cnt),
      .s_rx_ox_id       (rx.ox_id),
      .s_rx_rx_id       (rx.rx_id),
      .s_rx_parameter   (rx.parameter_),
      .s_rx_flags       (rx.flags),
      .s_rx_sof_initiate(rx.sof_initiate),
      .s_rx_data        (rx.data),
      .s_rx_bytes       (rx.bytes),
      .s_rx_last        (rx.last),
      .s_rx_crc_good    (rx.crc_good),
      .m_tx_valid       (tx.valid),
      .m_tx_ready       (tx.ready),
      .m_tx_header      (tx.header),
      .m_tx_r_ctl       (tx.r_ctl),
      .m_tx_d_id        (tx.d_id),
      .m_tx_cs_ctl      (tx.cs_ctl),
      .m_tx_s_id        (tx.s_id),
      .m_tx_type        (tx.type_),
      .m_tx_f_ctl       (tx.f_ctl),
      .m_tx_seq_id      (tx.seq_id),
      .m_tx_df_ctl      (tx.df_ctl),
      .m_tx_seq_cnt     (tx.seq_cnt),
      .m_tx_ox_id       (tx.ox_id),
      .m_tx_rx_id       (tx.rx_id),
      .m_tx_parameter   (tx.parameter_),
      .m_tx_flags       (tx.flags),
      .m_tx_sof_initiate(tx.sof_initiate),
      .m_tx_data        (tx.data),
      .m_tx_bytes       (tx.bytes),
      .m_tx_last        (tx.last),
      .m_axi_awid       (axi.awid),
      .m_axi_awaddr     (axi.awaddr),
      .m_axi_awlen      (axi.awlen),
      .m_axi_awsize     (axi.awsize),
      .m_axi_awburst    (axi.awburst),
      .m_axi_awcache    (axi.awcache),
      .m_axi_awprot     (axi.awprot),
      .m_axi_awvalid    (axi.awvalid),
      .m_axi_awready    (axi.awready),
      .m_axi_wdata      (axi.wdata),
      .m_axi_wstrb      (axi.wstrb),
      .m_axi_wlast      (axi.wlast),
      .m_axi_wvalid     (axi.wvalid),
      .m_axi_wready     (axi.wready),
      .m_axi_bid        (axi.bid),
      .m_axi_bresp      (axi.bresp),
      .m_axi_bvalid     (axi.bvalid),
      .m_axi_bready     (axi.bready),
      .m_axi_arid       (axi.arid),
      .m_axi_araddr     (axi.araddr),
      .m_axi_arlen      (axi.arlen),
      .m_axi_arsize     (axi.arsize),
      .m_axi_arburst    (axi.arburst),
      .m_axi_arcache    (axi.arcache),
      .m_axi_arprot     (axi.arprot),
      .m_axi_arvalid    (axi.arvalid),
      .m_axi_arready    (axi.arready),
      .m_axi_rid        (axi.rid),
      .m_axi_rdata      (axi.rdata),
      .m_axi_rresp      (axi.rresp),
      .m_axi_rlast      (axi.rlast),
      .m_axi_rvalid     (axi.rvalid),
      .m_axi_rready     (axi.rready),
      .s_apb_paddr      (apb.paddr),
      .s_apb_psel       (apb.psel),
      .s_apb_penable    (apb.penable),
      .s_apb_pwrite     (apb.pwrite),
      .s_apb_pwdata     (apb.pwdata),
      .s_apb_prdata     (apb.prdata),
      .s_apb_pready     (apb.pready),
      .s_apb_pslverr    (apb.pslverr),
      .irq              (apb.irq)
  );

  // ---- Transmit sink ------------------------------------------------------------
  always @(negedge clk) tx.ready <= $urandom_range(99) < TxSink::ready_percent;

  always @(posedge clk) begin
    TxSink::sample (rst, tx.valid, tx.ready, tx.header, tx.r_ctl, tx.d_id, tx.cs_ctl, tx.s_id,
                    tx.type_, tx.f_ctl, tx.seq_id, tx.df_ctl, tx.seq_cnt, tx.ox_id, tx.rx_id,
                    tx.parameter_, tx.flags, tx.sof_initiate, tx.data, tx.bytes, tx.last);
  end

  // ---- Port activity and receive rate -------------------------------------------
  always @(posedge clk) begin
    if (!rst) begin
      if ((rx.valid && rx.ready) || (axi.awvalid && axi.awready) || (axi.wvalid && axi.wready) ||
          (axi.bvalid && axi.bready) || (axi.arvalid && axi.arready) ||
          (axi.rvalid && axi.rready) || (apb.psel && apb.penable && apb.pready) ||
          (tx.valid && tx.ready))
        TbStats::last_activity = cycle + 1;
      if (TbStats::rx_window && rx.valid) begin
        TbStats::rx_offered++;
        if (rx.ready) TbStats::rx_taken++;
      end
    end
  end

  // ---- Unit clock enables ----------------------------------------------------------
`ifdef CFX_TB_OBSERVE_ENABLES
  initial TbStats::enables_observed = 1'b1;
  always @(posedge clk) TbStats::enables = UNIT_ENABLES'(dut.unit_clock_enable);
`else
  initial TbStats::enables_observed = 1'b0;
`endif

  // ---- Context accesses ----------------------------------------------------------------
`ifdef CFX_TB_OBSERVE_TRACKER
  initial TbStats::tracker_observed = 1'b1;
  // One lane per context RAM: lane 0 ESB, 1 SSB, 2 login.
  always @(posedge clk) begin
    if (!rst) begin
      for (int lane = 0; lane < 3; lane++) begin
        if (`CFX_TB_TRACKER.monitor_valid[lane] === 1'b1) begin
          int frame;
          int ram;
          int write;
          frame = int'(`CFX_TB_TRACKER.monitor_frame[lane*16+:16]);
          ram   = int'(`CFX_TB_TRACKER.monitor_ram[lane*2+:2]);
          write = int'(`CFX_TB_TRACKER.monitor_write[lane]);
          if (ram != lane) begin
            tb_sb_fail($sformatf("tracker monitor lane %0d reports RAM %0d", lane, ram));
          end else if (frame == 16'hFFFF) begin
            TbStats::context_host[ram][write]++;
          end else begin
            frame = TbStats::frame_of(frame);
            if (!TbStats::context_total.exists(frame)) begin
              TbStats::context_total[frame] = 0;
              for (int r = 0; r < 3; r++)
              for (int w = 0; w < 2; w++) TbStats::context_access[frame][r][w] = 0;
            end
            TbStats::context_access[frame][ram][write]++;
            TbStats::context_total[frame]++;
            if (TbStats::context_total[frame] > TbStats::context_max)
              TbStats::context_max = TbStats::context_total[frame];
          end
        end
      end
    end
  end

  // Frame number of the latest end pass the sequence tracker has taken
  always @(posedge clk) begin
    if (rst) TbStats::end_tag = -1;
    else if (`CFX_TB_TRACKER.s_op_valid === 1'b1 && `CFX_TB_TRACKER.s_op_ready === 1'b1 &&
             `CFX_TB_TRACKER.s_op_data[`CFX_RXOP_KIND] === `CFX_OP_END)
      TbStats::end_tag = int'(`CFX_TB_TRACKER.s_op_data[`CFX_RXOP_FRAME]);
  end
`else
  initial TbStats::tracker_observed = 1'b0;
`endif

  // ---- Test ---------------------------------------------------------------------
  Env env;
  bit extra;

  initial begin
    ctrl.rst = 1'b1;
    rx.valid = 1'b0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.paddr = '0;
    apb.pwrite = 1'b0;
    apb.pwdata = '0;
    axi.awready = 1'b0;
    axi.wready = 1'b0;
    axi.bvalid = 1'b0;
    axi.arready = 1'b0;
    axi.rvalid = 1'b0;
    tx.ready = 1'b0;
    cycle = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("watchdog=%d", TbStats::watchdog)) TbStats::watchdog = WATCHDOG_DEFAULT;
    tb_sb_reset(EXCH_LOG2, LOGIN_LOG2, MAX_PAYLOAD, 0, 0);
    env = new(ctrl, rx, axi, apb, EXCH_LOG2, LOGIN_LOG2, MAX_PAYLOAD);
    env.name = test_name;
    $display("TEST top %s: EXCH_LOG2 %0d LOGIN_LOG2 %0d MAX_PAYLOAD %0d", test_name, EXCH_LOG2,
             LOGIN_LOG2, MAX_PAYLOAD);
    env.start_components();
    ExtraTests::run(env, test_name, extra);
    if (!extra) ParkTests::run(env, test_name, extra);
    if (!extra) TxTests::run(env, test_name, extra);
    if (!extra) Rx2Tests::run(env, test_name, extra);
    if (!extra) Tx2Tests::run(env, test_name, extra);
    if (!extra) MoreTests::run(env, test_name, extra);
    if (!extra) SeqTests::run(env, test_name, extra);
    if (!extra) PlaceTests::run(env, test_name, extra);
    if (!extra) TxStopTests::run(env, test_name, extra);
    if (!extra) TxRateTests::run(env, test_name, extra);
    if (!extra) OrderTests::run(env, test_name, extra);
    if (!extra) DiscardTests::run(env, test_name, extra);
    if (!extra) TxEndTests::run(env, test_name, extra);
    if (!extra) TxLastTests::run(env, test_name, extra);
    if (!extra) SeqcntTests::run(env, test_name, extra);
    if (!extra) SweepTests::run(env, test_name, extra);
    if (!extra) FenceTests::run(env, test_name, extra);
    if (!extra) VerifyTests::run(env, test_name, extra);
    if (!extra) VerifyRateTests::run(env, test_name, extra);
    if (!extra) HeldShortTests::run(env, test_name, extra);
    if (!extra) HeldRunTests::run(env, test_name, extra);
    if (!extra) RandRulesTests::run(env, test_name, extra);
    if (!extra) TestLib::run(env, test_name);
    env.finish();
  end

endmodule

// ---- Bound checkers and monitors ------------------------------------------------
bind cfx_top cfx_top_checker u_top_checker (.*);

bind cfx_fifo cfx_fifo_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_fifo_checker (.*);

bind cfx_tracker_free_list cfx_tracker_free_list_checker #(.DEPTH(DEPTH)) u_free_list_checker (.*);

bind cfx_xlookup_free cfx_xlookup_free_checker #(.EXCH_LOG2(EXCH_LOG2)) u_free_checker (.*);

bind cfx_uns_alloc cfx_uns_alloc_checker #(.INDEX_W(INDEX_W)) u_alloc_checker (.*);

bind cfx_axi_arbiter cfx_axi_arbiter_checker #(.COUNT(COUNT)) u_arbiter_checker (.*);

bind cfx_reclaim_map cfx_reclaim_map_checker #(
    .EXCH_LOG2 (EXCH_LOG2),
    .LOGIN_LOG2(LOGIN_LOG2)
) u_map_checker (.*);

bind cfx_timer_wheel cfx_timer_wheel_checker #(
    .SSB_LOG2   (SSB_LOG2),
    .ARM_DEPTH  (ARM_DEPTH),
    .CHECK_DEPTH(CHECK_DEPTH)
) u_wheel_checker (.*);

bind cfx_rx_rows cfx_rx_rows_checker u_rows_checker (
    .clk         (clk),
    .rst         (rst),
    .alloc_take  (alloc_take),
    .alloc_slot  (alloc_slot),
    .alloc_row   (alloc_row),
    .row_available(row_available),
    .s_read_valid(s_read_valid),
    .s_read_ready(s_read_ready),
    .s_read_slot (s_read_slot),
    .m_read_valid(m_read_valid),
    .m_read_ready(m_read_ready),
    .m_read_row  (m_read_row),
    .return_valid(return_valid_reg),
    .return_row  (return_row),
    .exec_step   (exec_step),
    .walk_step   (walk_step),
    .return_slot (return_slot),
    .walk        (walk_reg),
    .release_row (release_row),
    .range_push  (range_push),
    .range_start (s_free_start),
    .range_end   (s_free_end),
    .range_room  (exec_in_ready && walk_in_ready),
    .list_ready  (list_ready),
    .list_valid  (list_valid),
    .list_pop    (list_pop),
    .rows_in_use (rows_in_use)
);

`ifndef CFX_TB_NO_RAM_MONITOR
bind cfx_ram_sp cfx_tb_ram_monitor u_tb_ram_monitor (
    .clk(clk),
    .en (en),
    .we (we)
);
`endif
