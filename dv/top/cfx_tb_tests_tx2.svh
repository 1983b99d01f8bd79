// ============================================================================
// cfx_tb_tests_tx2.svh : transmit rate, abort, timer and ordering tests
// ============================================================================

class Tx2Tests;
  // ---- Completion and end pass record -----------------------------------------------
  // Every completion entry with the cycle its W beat was taken, read from the
  // ring independently of the host model, and the cycle of every end pass.
  static bit     [255:0] seen_entry    [$];
  static longint         seen_cycle    [$];
  static int             watch_index;
  static bit             watch_phase;
  static bit             watch_running;
  static longint         end_pass[int];

  static task watch(Env env);
    watch_index = 0;
    watch_phase = 1'b1;
    seen_entry.delete();
    seen_cycle.delete();
    end_pass.delete();
    if (watch_running) return;
    watch_running = 1'b1;
    fork
      forever begin
        @(negedge env.ctrl.clk);
        if (env.ctrl.rst || env.host.cpl_log2 == 0) continue;
        forever begin
          bit [255:0] entry;
          tb_mem_peek_beat(CPL_BASE + 32 * longint'(watch_index), entry);
          if (entry[`CFX_CPL_PHASE] != watch_phase) break;
          seen_entry.push_back(entry);
          seen_cycle.push_back(TbStats::cycle);
          watch_index = (watch_index + 1) % (1 << env.host.cpl_log2);
          if (watch_index == 0) watch_phase = !watch_phase;
        end
      end
      begin
        int last_tag = -1;
        forever begin
          @(negedge env.ctrl.clk);
          if (TbStats::end_tag != last_tag && TbStats::end_tag >= 0)
            end_pass[TbStats::end_tag&16'hFFFF] = TbStats::cycle;
          last_tag = TbStats::end_tag;
        end
      end
    join_none
  endtask

  static function int find_entry(int kind, int rx_id, int seq_id = -1, int reason = -1,
                                 int from = 0);
    for (int i = from; i < seen_entry.size(); i++) begin
      bit [255:0] e = seen_entry[i];
      if (e[`CFX_CPL_TYPE] != kind || e[`CFX_CPL_RX_ID] != rx_id) continue;
      if (seq_id >= 0 && e[`CFX_CPL_SEQ_ID] != seq_id) continue;
      if (reason >= 0 && e[`CFX_CPL_REASON] != reason) continue;
      return i;
    end
    return -1;
  endfunction

  static function int count_seen(int kind, int rx_id);
    int count = 0;
    foreach (seen_entry[i])
    if (seen_entry[i][`CFX_CPL_TYPE] == kind && seen_entry[i][`CFX_CPL_RX_ID] == rx_id) count++;
    return count;
  endfunction

  static task wait_entry(Env env, int kind, int rx_id, int seq_id, int reason, output int index,
                         input int limit = 400000);
    longint started = TbStats::cycle;
    index = find_entry(kind, rx_id, seq_id, reason);
    while (index < 0) begin
      @(negedge env.ctrl.clk);
      index = find_entry(kind, rx_id, seq_id, reason);
      if (TbStats::cycle - started > limit) return;
    end
  endtask

  // Cycle of the end pass of a frame, waiting for it
  static task wait_end_pass(Env env, Frame f, output longint cycle, input int limit = 20000);
    longint started = TbStats::cycle;
    cycle = -1;
    if (f.number < 0) return;
    while (!end_pass.exists(
        f.number & 16'hFFFF
    ) || end_pass[f.number&16'hFFFF] < f.header_cycle) begin
      @(negedge env.ctrl.clk);
      if (TbStats::cycle - started > limit) return;
    end
    cycle = end_pass[f.number&16'hFFFF];
  endtask

  // ---- Transmit rate of short sequences -----------------------------------------------
  // Commands of frame_bytes each go out round the exchanges, submitted while
  // the ring has room; the window leaves out the first and last frames.
  static task short_phase(Env env, Xchg x[$], int frame_bytes, int count, int align, string label,
                          bit enforce, output real measured);
    int tags[$];
    int start_at = TxSink::frames + 64;
    int stop_at = TxSink::frames + count - 64;
    int samples = 0;
    int waiting_sum = 0;
    int active_sum = 0;
    fork
      begin
        for (int i = 0; i < count; i++) begin
          int tag;
          TxTests::send_sequence(env, x[i%x.size()], frame_bytes, TxTests::TXF_RO, tag, align);
          tags.push_back(tag);
        end
      end
      begin
        while (TxSink::frames < start_at) @(negedge env.ctrl.clk);
        TxSink::rate_cycles = 0;
        TxSink::rate_transfers = 0;
        TxSink::rate_window = 1'b1;
        while (TxSink::frames < stop_at) begin
          int active;
          int waiting;
          repeat (256) @(negedge env.ctrl.clk);
          TxTests::read_status(env, active, waiting);
          active_sum += active;
          waiting_sum += waiting;
          samples++;
        end
        TxSink::rate_window = 1'b0;
      end
    join
    measured = TxSink::rate_cycles == 0 ? 0.0 :
        real'(TxSink::rate_transfers) / real'(TxSink::rate_cycles);
    $display(
        "RESULT tx_rate_short %s: %0.4f transfers per cycle (%0d in %0d cycles), %0d frames, TX_STATUS mean %0.1f active %0.1f waiting",
        label, measured, TxSink::rate_transfers, TxSink::rate_cycles, count,
        samples == 0 ? 0.0 : real'(active_sum) / samples,
        samples == 0 ? 0.0 : real'(waiting_sum) / samples);
    if (enforce)
      env.check(measured >= 0.99, $sformatf(
                "%s: transmit rate %0.4f transfers per cycle, target 1", label, measured));
    foreach (tags[i]) TxTests::expect_result(env, tags[i], TxTests::TX_SENT, label, 4000000);
    env.wait_quiet(4000000);
  endtask

  // 256-byte frames while the receive side runs at full rate
  static task receive_phase(Env env, Xchg x[$], Xchg y[$], int frames_each, int align, string label,
                            output real measured, output real rx_rate);
    Frame all[$];
    Frame more[$];
    int tags[$];
    int total = 0;
    int start_at;
    int stop_at;
    foreach (x[i]) begin
      for (int s = 0; s < 2; s++) begin
        env.send_sequence(x[i], 16 * 2048, 2048, more, 1, 1, 0);
        foreach (more[k]) all.push_back(more[k]);
      end
    end
    foreach (y[i]) begin
      int tag;
      TxTests::send_sequence(env, y[i], frames_each * 256, TxTests::TXF_RO, tag, align);
      tags.push_back(tag);
      total += frames_each;
    end
    TbStats::rx_offered = 0;
    TbStats::rx_taken   = 0;
    TbStats::rx_window  = 1'b1;
    foreach (all[i]) env.send(all[i]);
    start_at = TxSink::frames + 16;
    stop_at  = TxSink::frames + total - 16;
    while (TxSink::frames < start_at) @(negedge env.ctrl.clk);
    TxSink::rate_cycles = 0;
    TxSink::rate_transfers = 0;
    TxSink::rate_window = 1'b1;
    while (TxSink::frames < stop_at) @(negedge env.ctrl.clk);
    TxSink::rate_window = 1'b0;
    TbStats::rx_window = 1'b0;
    measured = TxSink::rate_cycles == 0 ? 0.0 :
        real'(TxSink::rate_transfers) / real'(TxSink::rate_cycles);
    rx_rate = TbStats::rx_offered == 0 ? 0.0 :
        real'(TbStats::rx_taken) / real'(TbStats::rx_offered);
    $display(
        "RESULT tx_rate_short %s: %0.4f transfers per cycle (%0d in %0d cycles), receive %0.4f",
        label, measured, TxSink::rate_transfers, TxSink::rate_cycles, rx_rate);
    foreach (tags[i]) TxTests::expect_result(env, tags[i], TxTests::TX_SENT, label, 4000000);
    env.wait_quiet(4000000);
  endtask

  static task tx_rate_short(Env env);
    Login l;
    Login wide;
    Xchg x[$];
    Xchg y[$];
    Xchg many[$];
    real aligned;
    real unaligned;
    real received;
    real rx_rate;
    TbStats::watchdog = 20_000_000;
    TxTests::begin_test(env, 10, 14, 8);
    TxSink::ready_percent = 100;
    TxSink::keep_log = 1'b0;
    env.mac.keep_history = 1'b0;
    env.install(1, 24'h3D0001, env.param(.rx_size(2112)), l);
    env.install(2, 24'h3D0002, env.param(.rx_size(256)), wide);
    for (int i = 16; i < 64; i++) begin
      Xchg one;
      TxTests::open_tx(env, l, 16'h3100 + 16'(i), one);
      many.push_back(one);
    end
    for (int i = 0; i < 16; i++) begin
      Xchg one;
      TxTests::open_tx(env, l, 16'h3100 + 16'(i), one, POLICY_PROCESS, 4 * 16 * 2048);
      x.push_back(one);
      many.push_back(one);
      TxTests::open_tx(env, wide, 16'h3200 + 16'(i), one);
      y.push_back(one);
    end

    // Transmit payload read at 128 cycles, command entries at the default
    // latency. The host polls less often, so that the APB port keeps up with
    // one command written per frame sent.
    env.host.poll_interval = 32;
    env.mem.r_latency_of_id[`CFX_AXI_ID_TRANSMIT] = 128;
    short_phase(env, x, 128, 16 * 40, 0, "128-byte sequences, 16 exchanges, aligned", 1'b1,
                aligned);
    short_phase(env, x, 128, 16 * 40, 13, "128-byte sequences, 16 exchanges, unaligned", 1'b0,
                unaligned);

    // 64 exchanges leave the command intake as the limit, printed only
    short_phase(env, many, 128, 16 * 40, 0, "128-byte sequences, 64 exchanges, aligned", 1'b0,
                unaligned);

    // Every read at 128 cycles, command entries included. The command ring is
    // read at most four entries ahead (section 11.1), which bounds single-frame
    // sequences to about 4 x 5 transfers per 128 cycles, so this is printed only.
    env.mem.r_latency_of_id.delete();
    env.mem.r_latency_min = 128;
    env.mem.r_latency_max = 128;
    short_phase(env, x, 128, 16 * 40, 0,
                "128-byte sequences, 16 exchanges, aligned, command reads at 128 cycles too", 1'b0,
                aligned);
    receive_phase(env, x, y, 64, 21, "256-byte frames, unaligned, full receive rate", received,
                  rx_rate);
    TxTests::check_registers(env);
  endtask

  // ---- Abort, then termination, while a sequence sends ----------------------------------
  static task abort_terminate_case(Env env, int slot, bit [23:0] s_id, bit [15:0] ox_id,
                                   bit by_abts, bit relogin = 0);
    Login l;
    Xchg x;
    int tag;
    int code;
    int done_at;
    int terminated_at;
    int result;
    string what = {
      by_abts ? "ABTS" : "ABORT_EXCHANGE", relogin ? " then re-login" : " then remove"
    };
    TxSink::ready_percent = 100;
    env.install(slot, s_id, env.param(.rx_size(512)), l);
    TxTests::open_tx(env, l, ox_id, x);
    TxTests::send_sequence(env, x, 64 * 512, 0, tag);
    TxTests::wait_frames(env, 16'(x.rx_id), 3);

    // the MAC holds off, so the sequence cannot stop before the login goes
    TxSink::ready_percent = 0;
    if (by_abts) begin
      Frame f = TestLib::abts(env, x);
      env.send(f);
      env.wait_done(f);
    end else begin
      bit [31:0] consumer;
      longint started = TbStats::cycle;
      env.exchange_command(`CFX_CMD_ABORT_EXCHANGE, x, result, 1'b0);
      do
      env.reg_read(`CFX_REG_CMD_CONSUMER, consumer);
      while (int'(consumer) != env.host.cmd_producer && TbStats::cycle - started < 4000);
    end
    repeat (100) @(negedge env.ctrl.clk);
    env.check(ref_dpi_tx_sent(tag) >= 0, $sformatf(
              "%s: the model ended the sequence before the MAC took its frames", what));
    if (relogin) env.login_command(`CFX_LOGIN_OP_RELOGIN, slot, 24'h0, 64'h0, code);
    else env.login_command(`CFX_LOGIN_OP_REMOVE, slot, 24'h0, 64'h0, code);
    repeat (100) @(negedge env.ctrl.clk);
    TxSink::ready_percent = 100;

    env.wait_command(tag, result);
    env.check(result == TxTests::TX_STOPPED, $sformatf(
              "%s: the sequence ended with %s, expected TX_DONE reason 2",
              what,
              TxTests::result_text(
                  result
              )
              ));
    env.wait_quiet();
    begin
      string order = "";
      foreach (seen_entry[i])
      if (seen_entry[i][`CFX_CPL_RX_ID] == x.rx_id)
        order = {order, $sformatf(" %02h", seen_entry[i][`CFX_CPL_TYPE])};
      $display("RESULT tx_abort_terminate %s: entry types of RX_ID %04h:%s", what, x.rx_id, order);
    end
    done_at = find_entry(`CFX_CPL_TX_DONE, x.rx_id);
    terminated_at = find_entry(`CFX_CPL_TERMINATED, x.rx_id);
    env.check(done_at >= 0, $sformatf("%s: no TX_DONE for RX_ID %04h", what, x.rx_id));
    env.check(count_seen(`CFX_CPL_TERMINATED, x.rx_id) == 1, $sformatf(
              "%s: %0d TERMINATED entries for RX_ID %04h, expected 1",
              what,
              count_seen(
                  `CFX_CPL_TERMINATED, x.rx_id
              ),
              x.rx_id
              ));
    env.check(count_seen(`CFX_CPL_ABORTED, x.rx_id) == 0, $sformatf(
              "%s: %0d ABORTED entries for RX_ID %04h, expected none",
              what,
              count_seen(
                  `CFX_CPL_ABORTED, x.rx_id
              ),
              x.rx_id
              ));
    env.check(done_at < 0 || terminated_at < 0 || done_at < terminated_at, $sformatf(
              "%s: TERMINATED (entry %0d) before TX_DONE (entry %0d)", what, terminated_at, done_at
              ));
    env.close_exchange(x);
  endtask

  static task tx_abort_terminate(Env env);
    TxTests::begin_test(env);
    watch(env);
    abort_terminate_case(env, 1, 24'h3D0101, 16'h3300, 1'b0);
    abort_terminate_case(env, 2, 24'h3D0102, 16'h3301, 1'b1);
    abort_terminate_case(env, 3, 24'h3D0103, 16'h3302, 1'b0, 1'b1);
    TxTests::check_registers(env);
  endtask

  // ---- Timeout bound ----------------------------------------------------------------------
  // Tick cycle and TIMER_NOW of one observed tick, for the wheel phase of a cycle
  static longint tick_cycle;
  static int     tick_value;
  static int     tick_period;

  static task calibrate(Env env, int period);
    bit [31:0] value;
    bit [31:0] next;
    tick_period = period;
    env.reg_read(`CFX_REG_TIMER_NOW, value);
    forever begin
      env.reg_read(`CFX_REG_TIMER_NOW, next);
      if (next[15:0] != value[15:0]) break;
    end
    tick_cycle = TbStats::cycle;
    tick_value = int'(next[15:0]);
  endtask

  static function int phase_at(longint cycle);
    return int'((longint'(tick_value) + (cycle - tick_cycle) / tick_period) & 63);
  endfunction

  // One timed-out sequence: its last frame's end pass and its TIMEOUT loss.
  // The first few misses of a case are printed, and all are counted.
  static int misses;

  static function void check_bound(Env env, int period, int edtov, int n, longint end_cycle,
                                   longint report_cycle, string what);
    longint low = longint'(edtov) * period;
    longint high = longint'(edtov + 2) * period + 64 + 8 * n;
    longint delay = report_cycle - end_cycle;
    if (delay >= low && delay <= high) return;
    misses++;
    if (misses <= 3)
      env.error($sformatf(
                "%s: TIMEOUT %0d cycles after the end pass (cycle %0d, phase %0d), bounds %0d to %0d (TICK_PERIOD %0d, E_D_TOV %0d, n %0d)",
                what,
                delay,
                end_cycle,
                phase_at(
                    end_cycle
                ),
                low,
                high,
                period,
                edtov,
                n
                ));
  endfunction

  static function Frame open_frame(Env env, Xchg x);
    Frame f = env.data(x, x.next_seq_id, 16'h0, x.next_offset, 64, 0, 1);
    x.next_seq_id++;
    x.next_offset += 64;
    if (x.next_offset + 64 > x.buffer_length) x.next_offset = 0;
    return f;
  endfunction

  // One sequence at a time, its last frame aimed at each wheel phase in turn
  static task timeout_serial(Env env, Xchg x, int period, int edtov, ref longint worst,
                             ref int covered[64]);
    int lead = -1;
    for (int pass = 0; pass < 3; pass++) begin
      for (int target = 0; target < 64; target++) begin
        Frame f;
        longint end_cycle;
        longint sent;
        int index;
        if (covered[target] != 0) continue;
        if (lead >= 0) begin
          int guard = 0;
          while (phase_at(
              TbStats::cycle + lead
          ) != target && guard < 64 * period + 8) begin
            @(negedge env.ctrl.clk);
            guard++;
          end
        end
        f = open_frame(env, x);
        sent = TbStats::cycle;
        env.send(f);
        env.wait_done(f);
        wait_end_pass(env, f, end_cycle);
        if (end_cycle < 0) begin
          env.error($sformatf("no end pass seen for %s", f.describe()));
          return;
        end
        if (lead < 0) lead = int'(end_cycle - sent);
        covered[phase_at(end_cycle)]++;
        wait_entry(env, `CFX_CPL_LOSS, x.rx_id, f.seq_id, 4, index,
                   (edtov + 4) * period * 2 + 100000);
        if (index < 0) begin
          env.error($sformatf("no TIMEOUT loss for %s", f.describe()));
          return;
        end
        check_bound(env, period, edtov, 0, end_cycle, seen_cycle[index], $sformatf(
                    "TICK_PERIOD %0d E_D_TOV %0d SEQ_ID %02h", period, edtov, f.seq_id));
        if (seen_cycle[index] - end_cycle > worst) worst = seen_cycle[index] - end_cycle;
        env.wait_quiet();
      end
    end
  endtask

  // 64 exchanges, their last frames a little over one tick apart
  static task timeout_batch(Env env, Xchg x[$], int period, int edtov, ref longint worst,
                            ref int covered[64]);
    Frame f[$];
    longint ends[$];
    longint reports[$];
    foreach (x[i]) begin
      Frame one = open_frame(env, x[i]);
      one.idle_before = i == 0 ? 0 : period - 3;
      f.push_back(one);
      env.send(one);
    end
    foreach (f[i]) begin
      longint end_cycle;
      env.wait_done(f[i]);
      wait_end_pass(env, f[i], end_cycle);
      ends.push_back(end_cycle);
      if (end_cycle >= 0) covered[phase_at(end_cycle)]++;
    end
    foreach (f[i]) begin
      int index;
      wait_entry(env, `CFX_CPL_LOSS, x[i].rx_id, f[i].seq_id, 4, index,
                 (edtov + 4) * period * 2 + 100000);
      reports.push_back(index < 0 ? -1 : seen_cycle[index]);
    end
    foreach (f[i]) begin
      int n = 0;
      if (ends[i] < 0 || reports[i] < 0) begin
        env.error($sformatf("%s: end pass or TIMEOUT loss not seen", f[i].describe()));
        continue;
      end
      // every other sequence open in this one's window can have one check ahead of it
      foreach (f[k])
      if (k != i && ends[k] >= 0 && ends[k] <= reports[i] &&
          (reports[k] < 0 || reports[k] >= ends[i]))
        n++;
      check_bound(env, period, edtov, n, ends[i], reports[i], $sformatf(
                  "TICK_PERIOD %0d E_D_TOV %0d SEQ_ID %02h", period, edtov, f[i].seq_id));
      if (reports[i] - ends[i] > worst) worst = reports[i] - ends[i];
    end
    env.wait_quiet();
  endtask

  static task timeout_bound(Env env);
    int periods[5] = '{1, 2, 3, 63, 64};
    int edtovs[7] = '{1, 2, 4, 62, 63, 64, 100};
    Login l[7];
    Xchg single[7];
    Xchg batch[7][$];
    TbStats::watchdog = 20_000_000;
    env.start();
    watch(env);
    if (!TbStats::tracker_observed) begin
      env.error("the end pass of the sequence tracker is not observed in this build");
      return;
    end
    foreach (edtovs[e]) begin
      env.install(e + 1, 24'h3D0201 + 24'(e), env.param(.edtov(edtovs[e])), l[e]);
      TestLib::open_posted(env, l[e], 16'h3400 + 16'(e), POLICY_PROCESS, 65536, single[e]);
      for (int i = 0; i < 64; i++) begin
        Xchg one;
        TestLib::open_posted(env, l[e], 16'h3500 + 16'(e * 64 + i), POLICY_PROCESS, 65536, one);
        batch[e].push_back(one);
      end
    end
    env.wait_quiet();
    foreach (periods[p]) begin
      env.set_tick(periods[p]);
      calibrate(env, periods[p]);
      foreach (edtovs[e]) begin
        int covered[64] = '{default: 0};
        int missing = 0;
        longint worst = 0;
        misses = 0;
        if (periods[p] < 63) timeout_serial(env, single[e], periods[p], edtovs[e], worst, covered);
        if (periods[p] >= 63) timeout_batch(env, batch[e], periods[p], edtovs[e], worst, covered);
        foreach (covered[k]) if (covered[k] == 0) missing++;
        $display(
            "RESULT timeout_bound TICK_PERIOD %0d E_D_TOV %0d: worst %0d cycles, bound with n=0 %0d, %0d of 64 phases, %0d out of bounds",
            periods[p], edtovs[e], worst, (edtovs[e] + 2) * periods[p] + 64, 64 - missing, misses);
        if (misses > 3)
          env.error($sformatf(
                    "TICK_PERIOD %0d E_D_TOV %0d: %0d timeouts out of bounds in all",
                    periods[p],
                    edtovs[e],
                    misses
                    ));
        env.check(missing == 0, $sformatf(
                  "TICK_PERIOD %0d E_D_TOV %0d: %0d wheel phases not reached by a last frame",
                  periods[p],
                  edtovs[e],
                  missing
                  ));
      end
    end
  endtask

  // ---- Tag delete while the context pipeline waits -----------------------------------------
  // With the host held off, fillers each owe one completion and fill the ring.
  // Then a frame or command that deletes a tag is followed by a first-sequence
  // frame of the same key, which must open a new exchange.
  static bit [15:0] lookup_ox = 16'h3700;

  static task lookup_case(Env env, Login l, Xchg fill[$], int kind, int gap, int fillers,
                          output bit pending, output bit blocked);
    Xchg x;
    Frame deleting;
    Frame opening;
    Frame frames[$];
    int result;
    int new_before;
    longint started;
    longint deleted = -1;
    bit [15:0] ox_id = lookup_ox++;
    string what = $sformatf(
        "%s, frame %0d cycles later, %0d entries ahead",
        kind == 0 ? "ABTS" : kind == 1 ? "last sequence ended" : "CLOSE_EXCHANGE",
        gap,
        fillers
    );
    pending = 1'b0;
    blocked = 1'b0;
    TestLib::open_posted(env, l, ox_id, POLICY_PROCESS, 4096, x);
    env.wait_quiet();
    new_before = env.host.count_type(`CFX_CPL_NEW_EXCHANGE);

    env.host.cpl_pause = 1'b1;
    for (int i = 0; i < fillers; i++) begin
      env.send_sequence(fill[i%fill.size()], 64, 64, frames, 1, 1, 0);
      env.send(frames[0]);
    end
    started = TbStats::cycle;
    while (!env.mac.idle_now() && TbStats::cycle - started < 3000) @(negedge env.ctrl.clk);
    if (!env.mac.idle_now()) begin
      blocked = 1'b1;
      env.host.cpl_pause = 1'b0;
      env.wait_quiet();
      env.close_exchange(x);
      return;
    end
    repeat (40) @(negedge env.ctrl.clk);

    if (kind == 0) begin
      deleting = TestLib::abts(env, x);
      env.send(deleting);
      env.wait_done(deleting);
    end else if (kind == 1) begin
      env.send_sequence(x, 64, 64, frames, 1, 1, 0);
      deleting = frames[0];
      deleting.flags[FL_LAST_SEQ] = 1'b1;
      env.send(deleting);
      env.wait_done(deleting);
    end else begin
      bit [31:0] consumer;
      started = TbStats::cycle;
      env.exchange_command(`CFX_CMD_CLOSE_EXCHANGE, x, result, 1'b0);
      do
      env.reg_read(`CFX_REG_CMD_CONSUMER, consumer);
      while (int'(consumer) != env.host.cmd_producer && TbStats::cycle - started < 3000);
      blocked = int'(consumer) != env.host.cmd_producer;
    end
    repeat (gap) @(negedge env.ctrl.clk);
    opening = env.command_frame(l, ox_id, POLICY_PROCESS);
    env.send(opening);
    started = TbStats::cycle;
    while (!opening.done && TbStats::cycle - started < 1000) @(negedge env.ctrl.clk);
    blocked |= !opening.done;
    if (kind != 2 && opening.done) begin
      wait_end_pass(env, deleting, deleted, 1);
      pending = deleted < 0 || deleted > opening.header_cycle;
    end
    repeat (200) @(negedge env.ctrl.clk);
    env.host.cpl_pause = 1'b0;
    env.wait_done(opening);
    env.wait_quiet();
    if (kind != 2 && deleted < 0) wait_end_pass(env, deleting, deleted, 1);
    $display(
        "RESULT lookup_stall_delete %s: deleting frame taken at %0d, its end pass at %0d, opening frame header at %0d%s%s",
        what, kind == 2 ? -1 : deleting.last_cycle, deleted, opening.header_cycle,
        pending ? ", end pass pending at the opening" : "", blocked ? ", receive port held" : "");
    env.check(opening.opened != 0 && opening.drop == REF_ACCEPT, $sformatf(
              "%s: the model did not open a new exchange (drop %0d)", what, opening.drop));
    env.check(env.host.count_type(`CFX_CPL_NEW_EXCHANGE) == new_before + 1, $sformatf(
              "%s: %0d NEW_EXCHANGE entries, expected 1",
              what,
              env.host.count_type(
                  `CFX_CPL_NEW_EXCHANGE
              ) - new_before
              ));
    if (kind != 2) env.close_exchange(x);
  endtask

  static task lookup_stall_delete(Env env);
    Login l;
    Xchg fill[$];
    int gaps[5] = '{8, 16, 26, 40, 80};
    int threshold = -1;
    bit pending;
    bit blocked;
    env.start(8, 4, 8);
    watch(env);
    if (!TbStats::tracker_observed) begin
      env.error("the end pass of the sequence tracker is not observed in this build");
      return;
    end
    env.install(1, 24'h3D0301, env.param(), l);
    for (int i = 0; i < 4; i++) begin
      Xchg one;
      TestLib::open_posted(env, l, 16'h3600 + 16'(i), POLICY_PROCESS, 1 << 20, one);
      fill.push_back(one);
    end

    // entries held back at which the context pipeline stops taking end passes
    for (int count = 16; count <= 200 && threshold < 0; count += 4) begin
      lookup_case(env, l, fill, 1, 26, count, pending, blocked);
      if (pending) threshold = count;
    end
    $display("RESULT lookup_stall_delete: end passes wait from %0d entries held back", threshold);
    if (threshold < 0) begin
      env.error("no end pass waited with up to 200 completions held back");
      return;
    end

    // around the threshold the deleting operation's own pass can be the one that waits
    for (int kind = 0; kind < 3; kind++) begin
      foreach (gaps[g]) begin
        int held = 0;
        for (int count = threshold - 8; count <= threshold + 1; count++) begin
          lookup_case(env, l, fill, kind, gaps[g], count, pending, blocked);
          held += pending;
        end
        env.check(kind == 2 || held != 0, $sformatf(
                  "kind %0d gap %0d: no case had the deleting end pass waiting", kind, gaps[g]));
      end
    end
    env.wait_quiet();
    env.check_counters();
  endtask

  // ---- Write error of one of two open sequences ---------------------------------------------
  // Sequence 1 opens, sequence 2 opens and ends, sequence 1 ends. The write
  // error is on bytes of sequence 1 or of sequence 2.
  static task write_error_case(Env env, Login l, int policy, bit on_first, bit [15:0] ox_id);
    Xchg x;
    Frame a[$];
    Frame b[$];
    Frame all[$];
    longint addr;
    string what = $sformatf(
        "%s, error on sequence %0d",
        policy == POLICY_PROCESS ? "Process" : "Discard Exchange",
        on_first ? 1 : 2
    );
    TestLib::open_posted(env, l, ox_id, policy, 65536, x);
    env.wait_quiet();
    env.send_sequence(x, 3 * 512, 512, a, 1, 1, 0);
    x.next_offset = 8192;
    env.send_sequence(x, 2 * 512, 512, b, 1, 1, 0);
    addr = on_first ? x.pages[0] + 100 : x.pages[2] + 300;
    env.mem.add_error(addr, addr, 1'b1);
    env.send(a[0]);
    env.send(a[1]);
    foreach (b[i]) env.send(b[i]);
    env.wait_quiet();
    env.send(a[2]);
    env.wait_quiet();
    env.mem.clear_errors();
    for (int s = 1; s <= 2; s++) begin
      int count = 0;
      int flag = -1;
      foreach (env.host.completions[i]) begin
        bit [255:0] e = env.host.completions[i];
        if (e[`CFX_CPL_TYPE] == `CFX_CPL_SEQ_DELIVERED && e[`CFX_CPL_RX_ID] == x.rx_id &&
            e[`CFX_CPL_SEQ_ID] == (s == 1 ? a[0].seq_id : b[0].seq_id)) begin
          count++;
          flag = int'(e[`CFX_CPL_FLAG_WRITE_ERROR]);
        end
      end
      env.check(count == 1, $sformatf(
                "%s: %0d SEQ_DELIVERED entries for sequence %0d, expected 1", what, count, s));
      env.check(flag == ((s == 1) == on_first), $sformatf(
                "%s: SEQ_DELIVERED of sequence %0d has WRITE_ERROR %0d, expected %0d",
                what,
                s,
                flag,
                (s == 1) == on_first
                ));
    end
    env.close_exchange(x);
  endtask

  static task write_error_sequence(Env env);
    Login l;
    env.start();
    env.install(1, 24'h3D0401, env.param(.per_exch(2)), l);
    write_error_case(env, l, POLICY_PROCESS, 1'b1, 16'h3800);
    write_error_case(env, l, POLICY_PROCESS, 1'b0, 16'h3801);
    write_error_case(env, l, POLICY_DISCARD_EXCH, 1'b1, 16'h3802);
    write_error_case(env, l, POLICY_DISCARD_EXCH, 1'b0, 16'h3803);
    env.wait_quiet();
    env.check_counters();
  endtask

  // ---- Highest SEQ_CNT of ABORTED -------------------------------------------------------------
  // The model's entry carries the highest SEQ_CNT; the scoreboard compares it
  // and the value is printed here beside the model's.
  static task abort_and_report(Env env, Xchg x, string what, int highest = -1);
    Frame f = TestLib::abts(env, x);
    int   index;
    env.send(f);
    env.wait_done(f);
    wait_entry(env, `CFX_CPL_ABORTED, x.rx_id, -1, -1, index, 200000);
    if (index < 0) begin
      env.error($sformatf("%s: no ABORTED entry", what));
      return;
    end
    $display("RESULT aborted_highest %s: ABORTED first SEQ_CNT %04h last SEQ_CNT %04h", what,
             seen_entry[index][`CFX_CPL_SEQ_CNT_FIRST], seen_entry[index][`CFX_CPL_SEQ_CNT_LAST]);
    if (highest >= 0)
      env.check(seen_entry[index][`CFX_CPL_SEQ_CNT_LAST] == highest, $sformatf(
                "%s: ABORTED gives highest SEQ_CNT %04h, the last one received is %04h",
                what,
                seen_entry[index][`CFX_CPL_SEQ_CNT_LAST],
                highest
                ));
    env.wait_quiet();
    env.close_exchange(x);
  endtask

  // Normal mode: sequence 1 runs to SEQ_CNT 30 and stays open, then sequence
  // 2 finds a gap at SEQ_CNT 3 and Discard Exchange closes both
  static task discard_closes_open(Env env, Login l, bit [15:0] ox_id);
    Xchg  x;
    Frame a [$];
    Frame b [$];
    TestLib::open_posted(env, l, ox_id, POLICY_DISCARD_EXCH, 1 << 20, x);
    env.wait_quiet();
    env.send_sequence(x, 31 * 256 + 64, 256, a, 1, 1, 0);
    void'(a.pop_back());
    x.next_offset = 65536;
    env.send_sequence(x, 5 * 256, 256, b, 1, 1, 0);
    b.delete(2);
    TestLib::send_all(env, a);
    TestLib::send_all(env, b);
    env.wait_quiet();
    abort_and_report(env, x, "Discard Exchange closes an open sequence at SEQ_CNT 001E");
  endtask

  // Continuously increasing mode: one open sequence of 33,500 frames, far
  // more than half the counter range past the value kept before it. The
  // port sends a sequence of its own before it opens (when 1), which moves
  // the exchange's next SEQ_CNT.
  static task wrapped_open(Env env, Login l, bit [15:0] ox_id, int transmit);
    Xchg x;
    Frame frames[$];
    Frame f;
    int tag;
    string what = transmit == 0 ? "" : ", after a transmitted sequence";
    TestLib::open_posted(env, l, ox_id, POLICY_PROCESS, 1 << 18, x, 16);
    env.wait_quiet();
    if (transmit == 1) begin
      // the peer ends a sequence and passes the initiative, the port sends one
      env.send_sequence(x, 3 * 64, 64, frames, 1, 1, 0);
      frames[2].flags[FL_SEQ_INIT] = 1'b1;
      TestLib::send_all(env, frames);
      env.wait_quiet();
      TxTests::send_sequence(env, x, 5 * 256, TxTests::TXF_SEQ_INIT, tag);
      TxTests::expect_result(env, tag, TxTests::TX_SENT, "sequence sent before the long one");
      x.next_cnt = x.next_cnt + 16'd5;
      env.wait_quiet();
    end
    for (int i = 0; i < 33500; i++) begin
      f = env.data(x, x.next_seq_id, x.next_cnt, x.next_offset, 4, 0, i == 0);
      x.next_cnt++;
      x.next_offset += 4;
      env.send(f);
      if (i % 256 == 255) env.wait_done(f);
    end
    x.next_seq_id++;
    env.wait_quiet(200000);
    abort_and_report(env, x, $sformatf(
                     "open sequence of 33,500 frames in continuously increasing mode%s", what),
                     int'(16'(x.next_cnt - 1)));
  endtask

  static task aborted_highest(Env env);
    Login normal;
    Login ci;
    TbStats::watchdog = 20_000_000;
    TxTests::begin_test(env);
    TxSink::ready_percent = 100;
    env.mac.keep_history  = 1'b0;
    watch(env);
    env.install(1, 24'h3D0501, env.param(.rx_size(256)), normal);
    env.install(2, 24'h3D0502, env.param(.rx_size(256), .ci(1), .edtov(30000)), ci);
    discard_closes_open(env, normal, 16'h3900);
    wrapped_open(env, ci, 16'h3902, 0);
    wrapped_open(env, ci, 16'h3903, 1);
    env.check_counters();
  endtask

  // ---- Transmit start against an open received sequence -------------------------------------
  // A SEND_SEQUENCE that must fail at its start: its COMMAND_ERROR reason,
  // no TX_DONE and no frame of the exchange
  static task start_fails(Env env, Xchg x, int reason, string what);
    int tag;
    int frames = TxTests::count_frames(16'(x.rx_id));
    int done = count_seen(`CFX_CPL_TX_DONE, x.rx_id);
    TxTests::send_sequence(env, x, 3 * 256, 0, tag);
    TxTests::expect_result(env, tag, reason, what);
    env.wait_quiet();
    env.check(
        TxTests::count_frames(16'(x.rx_id)) == frames, $sformatf(
        "%s: %0d frames sent, expected none", what, TxTests::count_frames(16'(x.rx_id)) - frames));
    env.check(count_seen(`CFX_CPL_TX_DONE, x.rx_id) == done, $sformatf(
              "%s: TX_DONE written for a start that fails", what));
  endtask

  // A SEND_SEQUENCE of three frames that must be sent from SEQ_CNT first
  static task start_sends(Env env, Xchg x, bit [15:0] first, string what);
    int tag;
    int index;
    int from = TxSink::log.size();
    bit [15:0] sent[$];
    TxTests::send_sequence(env, x, 3 * 256, 0, tag);
    TxTests::expect_result(env, tag, TxTests::TX_SENT, what);
    env.wait_quiet();
    for (int i = from; i < TxSink::log.size(); i++)
      if (TxSink::log[i].rx_id == 16'(x.rx_id)) sent.push_back(TxSink::log[i].seq_cnt);
    env.check(sent.size() == 3, $sformatf("%s: %0d frames sent, expected 3", what, sent.size()));
    foreach (sent[i])
      env.check(sent[i] == first + 16'(i), $sformatf(
                "%s: frame %0d has SEQ_CNT %04h, expected %04h", what, i, sent[i], first + 16'(i)));
    index = -1;
    for (int i = seen_entry.size() - 1; i >= 0 && index < 0; i--)
      if (seen_entry[i][`CFX_CPL_TYPE] == `CFX_CPL_TX_DONE && seen_entry[i][`CFX_CPL_RX_ID] == x.rx_id &&
        seen_entry[i][`CFX_CPL_CMD_TAG] == 32'(tag))
        index = i;
    if (index < 0) env.error($sformatf("%s: no TX_DONE seen", what));
    else
      env.check(seen_entry[index][`CFX_CPL_SEQ_CNT_FIRST] == first, $sformatf(
                "%s: TX_DONE gives first SEQ_CNT %04h, expected %04h",
                what,
                seen_entry[index][`CFX_CPL_SEQ_CNT_FIRST],
                first
                ));
  endtask

  // Peer frame of exchange x at the SEQ_CNT and offset it keeps
  static task peer_frame(Env env, Xchg x, bit [7:0] seq_id, bit sof, bit end_seq);
    Frame f = env.data(x, seq_id, x.next_cnt, x.next_offset, 256, end_seq, sof);
    env.send(f);
    env.wait_done(f);
    x.next_cnt++;
    x.next_offset += 256;
  endtask

  // Exchange opened by an FCP command that passes the initiative (or not),
  // with a buffer; SEQ_CNT 0 is the command's in continuously increasing mode
  static task open_initiative(Env env, Login l, bit [15:0] ox_id, bit initiative, output Xchg x);
    Frame f = env.command_frame(l, ox_id, POLICY_PROCESS);
    int   result;
    f.flags[FL_SEQ_INIT] = initiative;
    x = new(l, ox_id, POLICY_PROCESS);
    env.send(f);
    env.wait_modeled(f);
    x.exch = f.exch;
    x.next_seq_id = 8'h01;
    x.next_cnt = l.seqcnt_ci() ? 16'h1 : 16'h0;
    x.next_offset = 0;
    env.wait_bound(x);
    env.post_buffer(x, 65536, result);
    env.check(result == 0, $sformatf("POST_BUFFER for OX_ID %04h failed (%0d)", ox_id, result));
    env.wait_quiet();
  endtask

  // Continuously increasing mode, the port holding the initiative: the
  // peer's open sequence, then a parked one, makes the start fail; once the
  // peer's sequence ends the port sends from the exchange's next SEQ_CNT,
  // and the peer's next sequence goes on from the port's last plus one.
  static task start_open_ci(Env env, Login l, bit [15:0] ox_id);
    Xchg  x;
    Frame frames [$];
    int   losses;
    int   index;
    open_initiative(env, l, ox_id, 1'b1, x);

    peer_frame(env, x, 8'h01, 1'b1, 1'b0);
    peer_frame(env, x, 8'h01, 1'b0, 1'b0);
    peer_frame(env, x, 8'h01, 1'b0, 1'b0);
    env.wait_quiet();
    start_fails(env, x, TxTests::ERR_STATE,
                "continuously increasing mode, the peer's sequence open at SEQ_CNT 0003");

    // a flagged frame ends SEQ_ID 01 and parks SEQ_ID 02
    peer_frame(env, x, 8'h02, 1'b1, 1'b0);
    env.wait_quiet();
    start_fails(env, x, TxTests::ERR_STATE,
                "continuously increasing mode, the peer's sequence parked at SEQ_CNT 0004");

    peer_frame(env, x, 8'h02, 1'b0, 1'b0);
    env.wait_quiet();
    start_fails(
        env, x, TxTests::ERR_STATE,
        "continuously increasing mode, the peer's parked sequence continued at SEQ_CNT 0005");

    peer_frame(env, x, 8'h02, 1'b0, 1'b1);
    env.wait_quiet();
    start_sends(env, x, x.next_cnt,
                "continuously increasing mode, after the peer's sequence ended at SEQ_CNT 0006");

    losses = env.host.count_type(`CFX_CPL_LOSS);
    x.next_cnt += 16'd3;
    x.next_seq_id = 8'h03;
    env.send_sequence(x, 2 * 256, 256, frames);
    env.wait_quiet();
    env.check(env.host.count_type(`CFX_CPL_LOSS) == losses,
              "the peer's sequence after the transmitted one reported a loss");
    wait_entry(env, `CFX_CPL_SEQ_DELIVERED, x.rx_id, 8'h03, -1, index, 20000);
    if (index < 0) env.error("the peer's sequence after the transmitted one was not delivered");
    else
      env.check(seen_entry[index][`CFX_CPL_SEQ_CNT_FIRST] == 16'h000A, $sformatf(
                "the peer's sequence after the transmitted one delivered from SEQ_CNT %04h, expected 000A",
                seen_entry[index][`CFX_CPL_SEQ_CNT_FIRST]
                ));
    env.close_exchange(x);
  endtask

  // Normal mode, the port holding the initiative: the same start is sent
  // from SEQ_CNT 0 while the peer's sequence is open
  static task start_open_normal(Env env, Login l, bit [15:0] ox_id);
    Xchg x;
    open_initiative(env, l, ox_id, 1'b1, x);
    peer_frame(env, x, 8'h01, 1'b1, 1'b0);
    peer_frame(env, x, 8'h01, 1'b0, 1'b0);
    peer_frame(env, x, 8'h01, 1'b0, 1'b0);
    env.wait_quiet();
    start_sends(env, x, 16'h0000, "normal mode, the peer's sequence open at SEQ_CNT 0002");
    peer_frame(env, x, 8'h01, 1'b0, 1'b1);
    env.wait_quiet();
    env.close_exchange(x);
  endtask

  // Without the initiative the open sequence is found first in continuously
  // increasing mode (STATE before INITIATIVE); normal mode gives INITIATIVE
  static task start_open_order(Env env, Login l, bit [15:0] ox_id);
    Xchg x;
    bit  ci = l.seqcnt_ci();
    open_initiative(env, l, ox_id, 1'b0, x);
    peer_frame(env, x, 8'h01, 1'b1, 1'b0);
    env.wait_quiet();
    start_fails(env, x, ci ? TxTests::ERR_STATE : TxTests::ERR_INITIATIVE, $sformatf(
                "%s mode without the initiative, the peer's sequence open",
                ci ? "continuously increasing" : "normal"
                ));
    peer_frame(env, x, 8'h01, 1'b0, 1'b1);
    env.wait_quiet();
    env.close_exchange(x);
  endtask

  static task tx_start_open_receive(Env env);
    Login normal;
    Login ci;
    TxTests::begin_test(env);
    watch(env);
    env.install(1, 24'h3D0601, env.param(.rx_size(256), .edtov(30000)), normal);
    env.install(2, 24'h3D0602, env.param(.rx_size(256), .ci(1), .edtov(30000)), ci);
    start_open_ci(env, ci, 16'h3A00);
    start_open_normal(env, normal, 16'h3A01);
    start_open_order(env, ci, 16'h3A02);
    start_open_order(env, normal, 16'h3A03);
    TxTests::check_registers(env);
    env.check_counters();
  endtask

  // ---- Dispatch ---------------------------------------------------------------------------------
  static task run(Env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "tx_rate_short": tx_rate_short(env);
      "tx_abort_terminate": tx_abort_terminate(env);
      "timeout_bound": timeout_bound(env);
      "lookup_stall_delete": lookup_stall_delete(env);
      "write_error_sequence": write_error_sequence(env);
      "aborted_highest": aborted_highest(env);
      "tx_start_open_receive": tx_start_open_receive(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
