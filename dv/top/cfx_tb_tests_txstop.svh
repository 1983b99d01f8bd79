// ============================================================================
// cfx_tb_tests_txstop.svh : transmit stops and short-frame transmit rate
// ============================================================================

class TxStopTests;
  // ---- Stops ------------------------------------------------------------------------
  localparam int STOP_ABORT = 0;
  localparam int STOP_ABTS = 1;
  localparam int STOP_CLOSE = 2;
  localparam int STOP_RELOGIN = 3;

  localparam int RX_SIZE = 512;
  localparam int READY_PERCENT = 30;
  localparam int QUEUED_FRAMES = 2;

  // The specification gives no bound from the stop's own entry (or DONE of a
  // re-login) to the sequencer, so the MAC holds off from the stop until this
  // many cycles after that entry. A frame that begins later began after the stop.
  localparam int HOLD_CYCLES = 64;

  static bit [15:0] ox_next = 16'h4000;
  static int cases;

  static function string stop_name(int stop);
    case (stop)
      STOP_ABORT: return "ABORT_EXCHANGE";
      STOP_ABTS: return "ABTS";
      STOP_CLOSE: return "CLOSE_EXCHANGE";
      default: return "re-login";
    endcase
  endfunction

  // SEND_SEQUENCE commands started and not ended (TX_STATUS bits 21:16)
  static task read_started(Env env, output int started);
    bit [31:0] value;
    env.reg_read(`CFX_REG_TX_STATUS, value);
    started = int'(value[21:16]);
  endtask

  static function int entry_of_tag(int kind, int tag);
    foreach (Tx2Tests::seen_entry[i])
    if (Tx2Tests::seen_entry[i][`CFX_CPL_TYPE] == kind &&
        Tx2Tests::seen_entry[i][`CFX_CPL_CMD_TAG] == 32'(tag))
      return i;
    return -1;
  endfunction

  // ---- One stop -----------------------------------------------------------------------
  // A sequence of frames segments; the stop goes out once after_frames frames
  // have reached the MAC, for 0 as soon as TX_STATUS shows the start, and for
  // -1 while the MAC has held off the first header for offered_wait cycles.
  static task stop_case(Env env, Login l, int stop, int frames, int after_frames, int align,
                        int offered_wait = 256);
    Xchg x;
    int tag;
    int stop_tag;
    int result;
    int code;
    int started;
    int begun_before;
    int begun_after;
    int sent;
    int done_at;
    longint issued;
    longint seen;
    longint limit;
    int segment = env.max_payload < RX_SIZE ? env.max_payload : RX_SIZE;
    string what;
    if (after_frames < 0)
      what = $sformatf("%s with frame 1 of %0d offered", stop_name(stop), frames);
    else if (after_frames == 0)
      what = $sformatf("%s at the start of %0d frames", stop_name(stop), frames);
    else what = $sformatf("%s after frame %0d of %0d", stop_name(stop), after_frames, frames);
    cases++;
    TxSink::clear_log();
    TxSink::ready_percent = after_frames < 0 ? 0 : READY_PERCENT;
    TxTests::open_tx(env, l, ox_next, x);
    ox_next++;
    TxTests::send_sequence(env, x, frames * segment, TxTests::TXF_RO, tag, align);

    // stop point
    if (after_frames < 0) begin
      limit = TbStats::cycle + 20000;
      while (!TxSink::waiting) begin
        @(negedge env.ctrl.clk);
        if (TbStats::cycle > limit) env.fatal($sformatf("%s: no frame was offered", what));
      end
      repeat (offered_wait) @(negedge env.ctrl.clk);
    end else if (after_frames == 0) begin
      limit = TbStats::cycle + 20000;
      do begin
        read_started(env, started);
        if (TbStats::cycle > limit) env.fatal($sformatf("%s: the sequence never started", what));
      end while (started == 0);
    end else begin
      TxTests::wait_frames(env, 16'(x.rx_id), after_frames);
    end
    TxSink::ready_percent = 0;
    @(negedge env.ctrl.clk);
    issued = TbStats::cycle;

    // stop, up to its own observable result
    case (stop)
      STOP_ABORT: begin
        stop_tag = env.tag_next;
        env.exchange_command(`CFX_CMD_ABORT_EXCHANGE, x, result, 1'b0);
        env.wait_command(stop_tag, result);
        env.check(result == 0, $sformatf(
                  "%s: the abort ended with %s", what, TxTests::result_text(result)));
      end
      STOP_CLOSE: begin
        stop_tag = env.tag_next;
        env.exchange_command(`CFX_CMD_CLOSE_EXCHANGE, x, result, 1'b0);
        env.wait_command(stop_tag, result);
        env.check(result == TxTests::ERR_BUSY, $sformatf(
                  "%s: the close of a sending exchange ended with %s, expected COMMAND_ERROR reason %0d",
                  what,
                  TxTests::result_text(
                      result
                  ),
                  TxTests::ERR_BUSY
                  ));
      end
      STOP_ABTS: begin
        int slots = env.host.slots_taken;
        env.send(TestLib::abts(env, x));
        limit = TbStats::cycle + 20000;
        while (env.host.slots_taken == slots) begin
          @(negedge env.ctrl.clk);
          if (TbStats::cycle > limit)
            env.fatal($sformatf("%s: the ABTS never reached the unsolicited ring", what));
        end
      end
      default: begin
        env.login_command(`CFX_LOGIN_OP_RELOGIN, l.slot, 24'h0, 64'h0, code);
      end
    endcase
    seen = TbStats::cycle;
    repeat (HOLD_CYCLES) @(negedge env.ctrl.clk);
    TxSink::ready_percent = READY_PERCENT;

    // frames of the sequence against the stop
    env.wait_command(tag, result, 400000);
    begun_before = 0;
    begun_after = 0;
    sent = 0;
    foreach (TxSink::log[i]) begin
      if (TxSink::log[i].rx_id != 16'(x.rx_id)) continue;
      sent++;
      if (TxSink::log[i].header_cycle > issued) begun_after++;
      else begun_before++;
    end
    $display("RESULT tx_stop %s: %0d frames began after the stop, %0d of %0d sent, %s", what,
             begun_after, sent, frames, TxTests::result_text(result));
    env.check(begun_after <= QUEUED_FRAMES, $sformatf(
              "%s: %0d frames began after the stop (issued at cycle %0d, its result at %0d), at most %0d; %0d of %0d frames sent, %s",
              what,
              begun_after,
              issued,
              seen,
              QUEUED_FRAMES,
              sent,
              frames,
              TxTests::result_text(
                  result
              )
              ));
    if (frames - begun_before > QUEUED_FRAMES)
      env.check(result == TxTests::TX_STOPPED, $sformatf(
                "%s: the sequence ended with %s, expected TX_DONE reason 2 (%0d frames had not begun at the stop)",
                what,
                TxTests::result_text(
                    result
                ),
                frames - begun_before
                ));
    else
      env.check(result == TxTests::TX_STOPPED || result == TxTests::TX_SENT, $sformatf(
                "%s: the sequence ended with %s, expected TX_DONE reason 2, or 0 with its last frame chosen",
                what,
                TxTests::result_text(
                    result
                )
                ));

    // entries of the exchange
    env.wait_quiet();
    done_at = entry_of_tag(`CFX_CPL_TX_DONE, tag);
    env.check(done_at >= 0, $sformatf("%s: no TX_DONE entry for tag %08h", what, tag));
    if (stop == STOP_CLOSE) begin
      int reports = Tx2Tests::count_seen(
          `CFX_CPL_ABORTED, x.rx_id
      ) + Tx2Tests::count_seen(
          `CFX_CPL_TERMINATED, x.rx_id
      );
      env.check(reports == 0, $sformatf(
                "%s: %0d ABORTED or TERMINATED entries for RX_ID %04h after a failed close",
                what,
                reports,
                x.rx_id
                ));
      env.exchange_command(`CFX_CMD_CLOSE_EXCHANGE, x, result);
      env.check(result == 0, $sformatf(
                "%s: the close after the TX_DONE ended with %s", what, TxTests::result_text(result)
                ));
    end else begin
      int kind = stop == STOP_RELOGIN ? `CFX_CPL_TERMINATED : `CFX_CPL_ABORTED;
      string name = stop == STOP_RELOGIN ? "TERMINATED" : "ABORTED";
      int next = done_at < 0 || done_at + 1 >= Tx2Tests::seen_entry.size() ? -1 : done_at + 1;
      bit follows = next >= 0 && Tx2Tests::seen_entry[next][`CFX_CPL_TYPE] == kind &&
          Tx2Tests::seen_entry[next][`CFX_CPL_RX_ID] == x.rx_id;
      env.check(Tx2Tests::count_seen(kind, x.rx_id) == 1, $sformatf(
                "%s: %0d %s entries for RX_ID %04h, expected 1",
                what,
                Tx2Tests::count_seen(
                    kind, x.rx_id
                ),
                name,
                x.rx_id
                ));
      env.check(
          follows, $sformatf(
          "%s: the entry right after the TX_DONE is not the %s of RX_ID %04h", what, name, x.rx_id
          ));
      env.close_exchange(x);
    end
    env.wait_quiet();
  endtask

  // Every stop point of a 16-frame sequence, then longer and shorter sequences
  static task stop_sweep(Env env, int stop);
    Login l;
    int   lengths[$] = '{8, 12, 24, 40, 60};
    TbStats::watchdog = 20_000_000;
    TxTests::begin_test(env);
    Tx2Tests::watch(env);
    env.mem.r_latency_min = 4;
    env.mem.r_latency_max = 4;
    cases = 0;
    env.install(1, 24'h3E0001, env.param(.rx_size(RX_SIZE)), l);
    stop_case(env, l, stop, 16, -1, 0);
    for (int after = 0; after < 16; after++) stop_case(env, l, stop, 16, after, after % 32);
    foreach (lengths[i]) begin
      int points[$] = '{-1, 0, 1, lengths[i] / 2, lengths[i] - 3, lengths[i] - 1};
      foreach (points[p]) stop_case(env, l, stop, lengths[i], points[p], 7 * p);
    end
    $display("RESULT tx_stop %s: %0d stop points", stop_name(stop), cases);
    TxSink::ready_percent = 100;
    TxTests::check_registers(env);
  endtask

  // ---- Transmit rate with 256-byte frames ------------------------------------------------
  // Measured as the transfers per cycle to the MAC with m_tx_ready high, from
  // the end of frame skip_first to the end of frame skip_last before the last
  // (from the 17th frame to the 17th from the end unless given).
  localparam real RATE_TARGET = 0.999;
  localparam int SEQUENCES_EACH = 6;
  localparam int SEQUENCE_BYTES = 768;
  localparam int RECEIVE_BYTES = 16 * 6 * 2048;

  // Receive traffic on the exchanges rx, when there are any, spreads
  // RECEIVE_BYTES over them in frames of 2,048 bytes or MAX_PAYLOAD.
  static task rate_phase(Env env, Xchg x[$], Xchg rx[$], int align, string label,
                         input int skip_first = 16, input int skip_last = 16);
    Frame all[$];
    Frame more[$];
    int tags[$];
    int total = 0;
    int start_at;
    int stop_at;
    int rx_frame = env.max_payload < 2048 ? env.max_payload : 2048;
    int rx_accepted = 0;
    real measured;
    real rx_rate;
    foreach (rx[i]) begin
      env.send_sequence(rx[i], RECEIVE_BYTES / rx.size(), rx_frame, more, 1, 1, 0);
      foreach (more[k]) all.push_back(more[k]);
    end

    // every command queued before the ring is fetched
    env.reg_write(`CFX_REG_CONTROL, 32'h1);
    for (int s = 0; s < SEQUENCES_EACH; s++) begin
      foreach (x[i]) begin
        int tag;
        TxTests::send_sequence(env, x[i], SEQUENCE_BYTES, TxTests::TXF_RO, tag, align);
        tags.push_back(tag);
        total += SEQUENCE_BYTES / 256;
      end
    end
    TbStats::rx_offered = 0;
    TbStats::rx_taken   = 0;
    foreach (all[i]) env.send(all[i]);
    env.reg_write(`CFX_REG_CONTROL, 32'h3);

    start_at = TxSink::frames + skip_first;
    stop_at  = TxSink::frames + total - skip_last;
    while (TxSink::frames < start_at) @(negedge env.ctrl.clk);
    TxSink::rate_cycles = 0;
    TxSink::rate_transfers = 0;
    TxSink::rate_window = 1'b1;
    TbStats::rx_window = rx.size() != 0;
    while (TxSink::frames < stop_at) @(negedge env.ctrl.clk);
    TxSink::rate_window = 1'b0;
    TbStats::rx_window = 1'b0;
    measured = TxSink::rate_cycles == 0 ? 0.0 :
        real'(TxSink::rate_transfers) / real'(TxSink::rate_cycles);
    rx_rate = TbStats::rx_offered == 0 ? 0.0 :
        real'(TbStats::rx_taken) / real'(TbStats::rx_offered);
    $display(
        "RESULT tx_rate_256 %s: %0.4f transfers per cycle (%0d in %0d cycles), receive %0.4f, %0d frames",
        label, measured, TxSink::rate_transfers, TxSink::rate_cycles, rx_rate, total);
    env.check(measured >= RATE_TARGET, $sformatf(
              "%s: transmit rate %0.4f transfers per cycle (%0d in %0d cycles), target 1",
              label,
              measured,
              TxSink::rate_transfers,
              TxSink::rate_cycles
              ));
    foreach (tags[i]) TxTests::expect_result(env, tags[i], TxTests::TX_SENT, label, 4000000);
    env.wait_quiet(4000000);

    // Frames over the login's RX_SIZE are refused and still load the receive port
    foreach (all[i]) if (all[i].drop == REF_ACCEPT) rx_accepted++;
    if (rx.size() != 0)
      $display(
          "RESULT tx_rate_256 %s: %0d of %0d received frames accepted",
          label,
          rx_accepted,
          all.size()
      );
    if (rx.size() != 0 && rx_frame <= rx[0].login.rx_size())
      env.check(rx_accepted == all.size(), $sformatf(
                "%s: stimulus: the model accepts %0d of %0d received frames",
                label,
                rx_accepted,
                all.size()
                ));
  endtask

  static task rate_256(Env env);
    Login l;
    Login lr;
    Xchg x[$];
    Xchg rx[$];
    Xchg none[$];
    TbStats::watchdog = 20_000_000;
    TxTests::begin_test(env, 10, 14, 8);
    TxSink::ready_percent = 100;
    TxSink::keep_log = 1'b0;
    env.mac.keep_history = 1'b0;
    env.mem.r_latency_min = 128;
    env.mem.r_latency_max = 128;
    env.install(1, 24'h3E0101, env.param(.rx_size(256)), l);
    for (int i = 0; i < 16; i++) begin
      Xchg one;
      TxTests::open_tx(env, l, 16'h4800 + 16'(i), one, POLICY_PROCESS, 65536);
      x.push_back(one);
    end
    rate_phase(env, x, none, 0, "256-byte frames, aligned");
    rate_phase(env, x, x, 0, "256-byte frames, aligned, full receive rate");
    rate_phase(env, x, none, 13, "256-byte frames, offset 13");
    rate_phase(env, x, x, 13, "256-byte frames, offset 13, full receive rate");

    // receive traffic on 32 other exchanges, write responses after 100
    // cycles, from the end of the 11th frame to the end of the 10th before last
    env.install(2, 24'h3E0102, env.param(), lr);
    for (int i = 0; i < 32; i++) begin
      Xchg one;
      TestLib::open_posted(env, lr, 16'h4900 + 16'(i), POLICY_PROCESS, 65536, one, 16);
      rx.push_back(one);
    end
    env.wait_quiet();
    env.mem.b_latency_min = 100;
    env.mem.b_latency_max = 100;
    rate_phase(env, x, rx, 0, "256-byte frames, aligned, 32 receive exchanges, responses at 100",
               11, 10);
    rate_phase(env, x, rx, 13, "256-byte frames, offset 13, 32 receive exchanges, responses at 100",
               11, 10);
    TxTests::check_registers(env);
  endtask

  // ---- Dispatch ---------------------------------------------------------------------------
  static task run(Env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "tx_stop_abort_sweep": stop_sweep(env, STOP_ABORT);
      "tx_stop_abts_sweep": stop_sweep(env, STOP_ABTS);
      "tx_stop_close_sweep": stop_sweep(env, STOP_CLOSE);
      "tx_stop_relogin_sweep": stop_sweep(env, STOP_RELOGIN);
      "tx_rate_256": rate_256(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
