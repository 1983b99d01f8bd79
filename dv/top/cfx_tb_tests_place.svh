// ============================================================================
// cfx_tb_tests_place.svh : placement quiesce, cut-through latency and rate
// ============================================================================

class PlaceTests;
  localparam int StopClose = 0;
  localparam int StopAbort = 1;
  localparam int StopRelogin = 2;

  // Cycles a stopped frame may hold back the entry that hands its buffer back
  localparam int HoldLimit = 10000;

  // Cycles kept between the latest arrival of a released command and the
  // last beat of the frame, beyond the calibrated command latency
  localparam int ArrivalMargin = 8;

  // ---- Helpers ------------------------------------------------------------------------------
  static function string stop_name(int stop);
    case (stop)
      StopClose: return "CLOSE_EXCHANGE";
      StopAbort: return "ABORT_EXCHANGE";
      default:   return "re-login";
    endcase
  endfunction

  static function int stop_opcode(int stop);
    return stop == StopClose ? `CFX_CMD_CLOSE_EXCHANGE : `CFX_CMD_ABORT_EXCHANGE;
  endfunction

  static function int payload_beats(Env env);
    return (env.max_payload + 31) / 32;
  endfunction

  // Process exchange with a 64 KB buffer (S = 16) and a sequence of three
  // maximum-size frames whose first frame is accepted and written
  static task prepare(Env env, Login l, bit [15:0] ox_id, output Xchg x, ref Frame frames[$]);
    TestLib::open_posted(env, l, ox_id, POLICY_PROCESS, 65536, x, 16);
    env.send_sequence(x, 3 * env.max_payload, env.max_payload, frames, 1, 1, 0);
    env.send(frames[0]);
    env.wait_done(frames[0]);
    env.wait_quiet();
    env.expect_drop(frames[0], 0, "first frame of the sequence");
  endtask

  // Until the entry that hands the exchange's buffer back is in the ring
  static task wait_returned(Env env, Xchg x, int limit, string label, output longint at);
    longint started = TbStats::cycle;
    at = tb_sb_returned_at(x.exch);
    while (at < 0) begin
      @(negedge env.ctrl.clk);
      at = tb_sb_returned_at(x.exch);
      if (TbStats::cycle - started > limit) begin
        env.error($sformatf(
                  "%s: no entry handed the buffer of OX_ID %04h back within %0d cycles",
                  label,
                  x.ox_id,
                  limit
                  ));
        return;
      end
    end
  endtask

  // Until the completion count passes count
  static task wait_completion(Env env, int count, int limit, output longint at);
    longint started = TbStats::cycle;
    while (tb_sb_completions() <= count) begin
      @(negedge env.ctrl.clk);
      if (TbStats::cycle - started > limit) begin
        env.error($sformatf("no completion entry within %0d cycles", limit));
        at = -1;
        return;
      end
    end
    at = TbStats::cycle;
  endtask

  // Result line of one stop with the strobed beats seen after its entry
  static function void report(string label, Frame f, Xchg x, longint at);
    longint last;
    int beats = tb_sb_returned_writes(x.exch, last);
    $display(
        "RESULT %s: last payload beat at +%0d, entry at +%0d, frame dropped (reason %0d), %0d strobed W beats into the buffer after the entry%s",
        label, f.last_cycle - f.header_cycle, at - f.header_cycle, f.drop, beats,
        beats != 0 ? $sformatf(", the last %0d cycles after it", last) : "");
  endfunction

  // One frame at full rate whose header pass the model has taken
  static task drive_frame(Env env, Frame f);
    int beats = (f.payload.size() + 31) / 32;
    bit ok;
    env.mac.transfer(f, 1'b1, -1, beats, ok);
    f.header_cycle = TbStats::cycle;
    for (int beat = 0; beat < beats; beat++) env.mac.transfer(f, 1'b0, beat, beats, ok);
    f.last_cycle = TbStats::cycle;
    env.mac.idle();
    f.done = 1'b1;
  endtask

  // Command ring reads are held, the command is queued, and the test releases
  // the reads once the block has asked for the entry
  static task queue_held_command(Env env, int stop, Xchg x);
    longint none[$];
    int reads = env.mem.reads;
    longint started = TbStats::cycle;
    env.mem.r_hold_id[0] = 1'b1;
    env.host.submit(stop_opcode(stop), x.rx_id, env.tag_next++, 0, 0, 0, 0, none);
    while (env.mem.reads == reads) begin
      @(negedge env.ctrl.clk);
      if (TbStats::cycle - started > 2000) env.fatal("the command entry was never read");
    end
    repeat (4) @(negedge env.ctrl.clk);
  endtask

  // Cycles from the release of the command read to the first entry it
  // causes, on an exchange in the state of a stop without the frame
  static task calibrate(Env env, Login l, int stop, bit [15:0] ox_id, output int latency);
    Xchg x;
    Frame frames[$];
    longint released;
    longint at;
    int count;
    prepare(env, l, ox_id, x, frames);
    queue_held_command(env, stop, x);
    count = tb_sb_completions();
    env.mem.r_hold_id.delete(0);
    released = TbStats::cycle;
    wait_completion(env, count, 5000, at);
    latency = int'(at - released);
    env.wait_quiet();
    if (stop != StopClose) env.close_exchange(x);
    $display("RESULT %s: first entry %0d cycles after the command read is released", stop_name(stop
             ), latency);
  endtask

  // ---- Stop at full rate ------------------------------------------------------------------------
  // The second frame arrives at full rate while a close or abort arrives
  // delay cycles after its header transfer.
  static task command_at_rate(Env env, Login l, int stop, int delay, bit [15:0] ox_id);
    Xchg x;
    Frame frames[$];
    Frame f;
    longint released;
    longint at;
    string label;
    prepare(env, l, ox_id, x, frames);
    f = frames[1];
    env.mac.model_begin(f);
    queue_held_command(env, stop, x);
    fork
      drive_frame(env, f);
      begin
        while (f.header_cycle == 0) @(negedge env.ctrl.clk);
        repeat (delay) @(negedge env.ctrl.clk);
        env.mem.r_hold_id.delete(0);
        released = TbStats::cycle;
      end
    join
    env.mac.model_end(f);
    ref_dpi_frame_taken(TbStats::cycle);
    label = {
      stop_name(stop),
      $sformatf(" released %0d cycles after the header transfer", released - f.header_cycle)
    };
    check_frame(env, f, label);
    wait_returned(env, x, HoldLimit, label, at);
    env.wait_quiet();
    report(label, f, x, at);
    if (stop != StopClose) env.close_exchange(x);
  endtask

  // The second frame arrives at full rate while a re-login of its login slot
  // is accepted delay cycles after its header transfer.
  static task relogin_at_rate(Env env, Login l, int delay, bit [15:0] ox_id);
    Xchg x;
    Frame frames[$];
    Frame f;
    bit [31:0] status;
    bit [31:0] rdata;
    bit slverr;
    bit ok;
    int expected;
    longint accepted;
    longint started;
    longint at;
    string label;
    prepare(env, l, ox_id, x, frames);
    f = frames[1];
    env.host.polling = 1'b0;
    repeat (40) @(negedge env.ctrl.clk);
    env.reg_write(`CFX_REG_LOGIN_S_ID, 32'h0);
    env.reg_write(`CFX_REG_LOGIN_PARAM_LO, 32'h0);
    env.reg_write(`CFX_REG_LOGIN_PARAM_HI, 32'h0);
    env.mac.model_begin(f);
    fork
      drive_frame(env, f);
      begin
        while (f.header_cycle == 0) @(negedge env.ctrl.clk);
        repeat (delay) @(negedge env.ctrl.clk);
        expected = ref_dpi_login_command(`CFX_LOGIN_OP_RELOGIN, l.slot, 0, 0);
        env.apb.access(1'b1, `CFX_REG_LOGIN_CMD,
                       (32'h1 << `CFX_LOGIN_CMD_GO) | (32'(l.slot) << 16) | `CFX_LOGIN_OP_RELOGIN,
                       rdata, slverr, ok);
        accepted = TbStats::cycle;
      end
    join
    env.mac.model_end(f);
    ref_dpi_frame_taken(TbStats::cycle);
    label = $sformatf("re-login accepted %0d cycles after the header transfer",
                      accepted - f.header_cycle);
    env.check(accepted < f.last_cycle, $sformatf(
              "%s: accepted after the last payload beat at +%0d, the case is void",
              label,
              f.last_cycle - f.header_cycle
              ));
    started = TbStats::cycle;
    do begin
      env.reg_read(`CFX_REG_LOGIN_STATUS, status);
      if (TbStats::cycle - started > 50000) env.fatal({label, ": login command never done"});
    end while (status[`CFX_LOGIN_STATUS_BUSY] || !status[`CFX_LOGIN_STATUS_DONE]);
    env.check(int'(status[`CFX_LOGIN_STATUS_ERROR]) == expected, $sformatf(
              "%s: login error %0d, expected %0d", label, status[`CFX_LOGIN_STATUS_ERROR], expected
              ));
    env.host.polling = 1'b1;
    check_frame(env, f, label);
    wait_returned(env, x, HoldLimit, label, at);
    env.wait_quiet();
    report(label, f, x, at);
    env.close_exchange(x);
  endtask

  // The stop met the frame in its window, so the frame is dropped at its end
  // pass. Its SEQ_CNT and offset match, so it was written as it arrived.
  static function void check_frame(Env env, Frame f, string label);
    env.check(
        f.drop != 0, $sformatf(
        "%s: the model accepts the frame, so the stop did not meet it (%s)", label, f.describe()));
  endfunction

  static task quiesce_at_rate(Env env, int stop);
    Login l;
    int latency;
    int last;
    int cases = 0;
    int beats = payload_beats(env);
    string name = stop_name(stop);
    bit [15:0] ox_id = 16'h0100;
    env.start();
    env.install(1, 24'h5A0001 + 24'(stop), env.param(), l);
    if (stop == StopRelogin) begin
      // the acceptance is known to the cycle, so the sweep reaches the last beats
      last = beats - 6;
      for (int delay = 0; delay <= last; delay += 3) begin
        relogin_at_rate(env, l, delay, ox_id++);
        cases++;
      end
    end else begin
      calibrate(env, l, stop, ox_id++, latency);
      last = beats - latency - ArrivalMargin;
      if (last < 0) begin
        env.error($sformatf(
                  "%s takes %0d cycles to its first entry, longer than a %0d-beat frame",
                  name,
                  latency,
                  beats
                  ));
        last = 0;
      end
      for (int delay = 0; delay <= last; delay += 2) begin
        command_at_rate(env, l, stop, delay, ox_id++);
        cases++;
      end
    end
    $display("RESULT %s at full rate: %0d stop positions", name, cases);
    env.check_counters();
  endtask

  static task quiesce_close(Env env);
    quiesce_at_rate(env, StopClose);
  endtask

  static task quiesce_abort(Env env);
    quiesce_at_rate(env, StopAbort);
  endtask

  static task quiesce_terminate(Env env);
    quiesce_at_rate(env, StopRelogin);
  endtask

  // ---- Stop while the MAC holds the payload ----------------------------------------------------
  // The MAC holds the frame after hold_beat payload beats until the entry
  // that hands the buffer back is in the ring, then sends the rest.
  static task stop_held(Env env, Login l, int stop, int hold_beat, bit [15:0] ox_id);
    Xchg x;
    Frame frames[$];
    Frame f;
    int result;
    int code;
    longint started;
    longint at;
    string label;
    prepare(env, l, ox_id, x, frames);
    f = frames[1];
    f.stall_after = hold_beat;
    env.send(f);
    started = TbStats::cycle;
    while (!f.stalled) begin
      @(negedge env.ctrl.clk);
      if (TbStats::cycle - started > 5000) env.fatal("the held frame never reached its hold");
    end
    label = {
      stop_name(stop),
      $sformatf(
          " with the payload held after %0d of %0d beats", hold_beat, (f.payload.size() + 31) / 32
      )
    };
    if (stop == StopRelogin) env.login_command(`CFX_LOGIN_OP_RELOGIN, l.slot, 24'h0, 0, code);
    else env.exchange_command(stop_opcode(stop), x, result, 0);
    wait_returned(env, x, HoldLimit, label, at);
    repeat (16) @(negedge env.ctrl.clk);
    f.resume = 1'b1;
    env.wait_done(f);
    check_frame(env, f, label);
    env.wait_quiet();
    report(label, f, x, at);
    if (stop != StopClose) env.close_exchange(x);
  endtask

  static task quiesce_held(Env env);
    Login l;
    int beats;
    int holds[$];
    int points[9] = '{0, 1, 2, 5, 9, 17, 33, 49, 60};
    bit [15:0] ox_id = 16'h0100;
    env.start();
    env.install(1, 24'h5A0010, env.param(), l);
    beats = payload_beats(env);
    foreach (points[i]) if (points[i] < beats - 2) holds.push_back(points[i]);
    holds.push_back(beats - 2);
    holds.push_back(beats - 1);
    for (int stop = StopClose; stop <= StopRelogin; stop++)
      foreach (holds[i]) stop_held(env, l, stop, holds[i], ox_id++);
    env.check_counters();
  endtask

  // ---- Cut-through latency ---------------------------------------------------------------------
  // Latency of one frame as the AXI model measured it, or -1
  static function longint latency_of(Env env, Frame f);
    if (f.last_byte_addr == 0 || !env.mem.latency_of_addr.exists(f.last_byte_addr)) return -1;
    return env.mem.latency_of_addr[f.last_byte_addr];
  endfunction

  // A held first frame followed by three frames of its sequence that match
  static task latency_held_first(Env env);
    Login l;
    Xchg  x;
    Frame first [$];
    Frame frames[$];
    env.start();
    env.install(1, 24'h5B0001, env.param(), l);
    TestLib::open_posted(env, l, 16'h0100, POLICY_PROCESS, 1 << 18, x, 16);
    env.send_sequence(x, 2 * env.max_payload, env.max_payload, first);
    env.wait_quiet();

    // 64 bytes past the exchange's next offset, so the first frame is held
    x.next_offset += 64;
    TbStats::clear_latency();
    env.send_sequence(x, 4 * env.max_payload, env.max_payload, frames, 1, 1, 0);
    foreach (frames[i]) env.send(frames[i]);
    env.wait_quiet();
    env.check(frames[0].cut_through == 0,
              "the model writes the first frame at offset 4,288 as it arrives");
    foreach (frames[i]) begin
      longint latency = latency_of(env, frames[i]);
      $display("RESULT held first frame: frame %0d of 4 at offset %0d, %s, latency %0d cycles",
               i + 1, frames[i].parameter_, frames[i].cut_through ? "cut-through" : "held",
               latency);
      if (i == 0) continue;
      env.check(frames[i].cut_through != 0, $sformatf(
                "the model holds frame %0d of the sequence (%s)", i + 1, frames[i].describe()));
      env.check(latency >= 0, $sformatf("frame %0d of the sequence: no last W beat measured", i + 1
                ));
      env.check(latency <= 40, $sformatf(
                "frame %0d of the sequence behind a held first frame: latency %0d cycles from last beat to last W beat, target 40",
                i + 1,
                latency
                ));
    end
    env.check_counters();
  endtask

  // A sequence whose first frame lies 4,096 bytes past the exchange's next
  // offset, so it is held and the three frames behind it cut through, on one
  // of eight exchanges, with the frames 0 to 3 idle cycles apart
  static task latency_held_far(Env env);
    Login l;
    Xchg  lanes[$];
    int   sizes[2] = '{2088, 1528};
    env.start();
    env.mem.b_latency_min = 20;
    env.mem.b_latency_max = 128;
    env.install(1, 24'h5B0003, env.param(), l);
    for (int i = 0; i < 8; i++) begin
      Xchg x;
      TestLib::open_posted(env, l, 16'h0300 + 16'(i), POLICY_PROCESS, 1 << 18, x, 16);
      lanes.push_back(x);
    end
    env.wait_quiet();
    foreach (sizes[size]) begin
      for (int gap = 0; gap <= 3; gap++) begin
        Xchg  x = lanes[4 * size + gap];
        Frame frames[$];
        x.next_offset += 4096;
        TbStats::clear_latency();
        env.send_sequence(x, 4 * sizes[size], sizes[size], frames, 1, 1, 0);
        foreach (frames[i]) begin
          if (i > 0) frames[i].idle_before = gap;
          env.send(frames[i]);
        end
        env.wait_quiet();
        env.check(frames[0].cut_through == 0, "the model writes the first frame as it arrives");
        foreach (frames[i]) begin
          longint latency = latency_of(env, frames[i]);
          $display("RESULT held far first frame, %0d-byte frames %0d idle cycles apart: frame %0d of 4, %s, latency %0d cycles",
                   sizes[size], gap, i + 1, frames[i].cut_through ? "cut-through" : "held",
                   latency);
          if (i == 0) continue;
          env.check(frames[i].cut_through != 0, $sformatf(
                    "the model holds frame %0d of the sequence (%s)", i + 1, frames[i].describe()));
          env.check(latency >= 0, $sformatf("frame %0d of the sequence: no last W beat measured",
                                            i + 1));
          env.check(latency <= 40, $sformatf(
                    "%0d-byte frames %0d idle cycles apart: frame %0d behind a held first frame: latency %0d cycles from last beat to last W beat, target 40",
                    sizes[size],
                    gap,
                    i + 1,
                    latency
                    ));
        end
      end
    end
    env.check_counters();
  endtask

  // Sequences of two frames back to back, 548 to 576 and 644 to 672 bytes,
  // one sequence at a time, at several write-response latencies
  static task latency_sizes(Env env);
    Login l;
    Xchg x;
    Frame frames[$];
    Frame all[$];
    int sizes[$];
    int b_latency[4] = '{2, 32, 128, 0};
    int over;
    longint worst;
    env.start();
    env.install(1, 24'h5B0002, env.param(), l);
    TestLib::open_posted(env, l, 16'h0200, POLICY_PROCESS, 1 << 20, x, 16);
    for (int size = 548; size <= 576; size += 4) sizes.push_back(size);
    for (int size = 644; size <= 672; size += 4) sizes.push_back(size);
    foreach (b_latency[pass]) begin
      string what;
      if (b_latency[pass] == 0) begin
        env.mem.b_latency_min = 2;
        env.mem.b_latency_max = 128;
        what = "write responses after 2 to 128 cycles";
      end else begin
        env.mem.b_latency_min = b_latency[pass];
        env.mem.b_latency_max = b_latency[pass];
        what = $sformatf("write responses after %0d cycles", b_latency[pass]);
      end
      all.delete();
      foreach (sizes[i]) begin
        env.send_sequence(x, 2 * sizes[i], sizes[i], frames);
        foreach (frames[k]) all.push_back(frames[k]);
        env.wait_quiet();
      end
      over  = 0;
      worst = 0;
      foreach (sizes[i]) begin
        longint first = latency_of(env, all[2*i]);
        longint second = latency_of(env, all[2*i+1]);
        if (first > worst) worst = first;
        if (second > worst) worst = second;
        env.check(all[2*i].cut_through != 0 && all[2*i+1].cut_through != 0, $sformatf(
                  "%s: the model holds a frame of the %0d-byte sequence", what, sizes[i]));
        env.check(first >= 0 && second >= 0, $sformatf(
                  "%s: %0d-byte frames: no last W beat measured", what, sizes[i]));
        if (first > 40 || second > 40) begin
          over++;
          env.error($sformatf(
                    "%s: %0d-byte frames of a two-frame sequence take %0d and %0d cycles from last beat to last W beat, target 40",
                    what,
                    sizes[i],
                    first,
                    second
                    ));
        end
      end
      $display("RESULT frame sizes, %s: %0d of %0d sequences over 40 cycles, at most %0d", what,
               over, sizes.size(), worst);
    end
    env.check_counters();
  endtask

  // ---- Receive rate while sequences time out ----------------------------------------------------
  // 1,020 sequences of three policies opened within one tick time out
  // together while one sequence of another exchange arrives at full rate.
  static task rate_timeouts(Env env);
    localparam int Tick = 20000;
    localparam int EdTov = 2;
    localparam int FillCount = 1020;
    localparam int Frames = 3200;
    Login active_login;
    Login filler;
    Xchg active;
    Xchg fillers[$];
    Frame frames[$];
    int phase;
    int now_tick;
    int left;
    int slot;
    int seen;
    bit present;
    longint tick_cycle;
    longint due_cycle;
    longint opened_cycle;
    longint first;
    longint last;
    real rate;

    TestLib::timeout_start(env, Tick, 8, 13, 12);
    TbStats::watchdog = TbStats::cycle + 64'd4_000_000;
    env.mac.keep_history = 1'b0;
    env.mem.b_latency_min = 2;
    env.mem.b_latency_max = 2;
    env.install(1, 24'h5C0001, env.param(.edtov(1000)), active_login);
    TestLib::open_posted(env, active_login, 16'h0100, POLICY_PROCESS, 1 << 19, active, 16);
    env.send_sequence(active, (Frames + 1) * 128, 128, frames, 1, 1, 0);
    env.send(frames[0]);
    env.wait_done(frames[0]);

    // logins of the timed sequences, then the opens right after a tick
    left = 0;
    slot = 100;
    TestLib::read_timer_now(env, phase, present);
    if (!present) begin
      env.error("TIMER_NOW is not in the register map, the tick cannot be observed");
      return;
    end
    do TestLib::read_timer_now(env, now_tick, present); while (now_tick == phase);
    tick_cycle = TbStats::cycle;
    for (int i = 0; i < FillCount; i++) begin
      Frame f;
      Xchg  more;
      int   policy = i % 3;
      if (left == 0) begin
        env.install(slot, 24'h5D0000 + 24'(slot), env.param(.concurrent(200), .edtov(EdTov)),
                    filler);
        slot++;
        left = 200;
      end
      f = env.command_frame(filler, 16'h1000 + 16'(i), policy, 16);
      f.flags[FL_END_SEQ] = 1'b0;
      more = new(filler, f.ox_id, policy);
      env.send(f);
      fillers.push_back(more);
      left--;
    end
    while (!env.mac.idle_now()) @(negedge env.ctrl.clk);
    opened_cycle = TbStats::cycle;
    $display("RESULT %0d sequences opened %0d to %0d cycles after the tick (period %0d)",
             FillCount, 0, opened_cycle - tick_cycle, Tick);
    env.check(opened_cycle - tick_cycle < Tick, "the sequences were not opened within one tick");
    foreach (fillers[i])
      fillers[i].exch = ref_dpi_exchange_find(int'(fillers[i].login.s_id), int'(fillers[i].ox_id));

    // their deadline is E_D_TOV + 1 ticks after their time
    due_cycle = tick_cycle + (EdTov + 1) * Tick;
    while (TbStats::cycle < due_cycle - 1500) @(negedge env.ctrl.clk);
    void'(tb_sb_timeout_stats(first, last));
    TbStats::rx_offered = 0;
    TbStats::rx_taken   = 0;
    TbStats::rx_window  = 1'b1;
    for (int k = 1; k <= Frames; k++) env.send(frames[k]);
    env.wait_done(frames[Frames], 400000);
    TbStats::rx_window = 1'b0;
    rate = TbStats::rx_offered == 0 ? 0.0 : real'(TbStats::rx_taken) / real'(TbStats::rx_offered);
    foreach (fillers[i]) TestLib::wait_expired(env, fillers[i]);
    env.wait_quiet(400000);
    seen = tb_sb_timeout_stats(first, last);
    $display(
        "RESULT %0d timeouts from %0d to %0d cycles after the due tick; receive rate %0.4f, s_rx_ready low %0d of %0d cycles with s_rx_valid high",
        seen, first - due_cycle, last - due_cycle, rate, TbStats::rx_offered - TbStats::rx_taken,
        TbStats::rx_offered);
    env.check(seen == FillCount, $sformatf(
              "%0d timeouts reported, %0d sequences opened", seen, FillCount));
    env.check(TbStats::rx_taken == TbStats::rx_offered, $sformatf(
              "receive rate %0.4f while %0d sequences time out, s_rx_ready low %0d of %0d cycles, target one transfer per cycle",
              rate,
              FillCount,
              TbStats::rx_offered - TbStats::rx_taken,
              TbStats::rx_offered
              ));
    env.check_counters();
  endtask

  // ---- Dispatch -----------------------------------------------------------------------------
  static task run(Env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "quiesce_close": quiesce_close(env);
      "quiesce_abort": quiesce_abort(env);
      "quiesce_terminate": quiesce_terminate(env);
      "quiesce_held": quiesce_held(env);
      "latency_held_first": latency_held_first(env);
      "latency_held_far": latency_held_far(env);
      "latency_sizes": latency_sizes(env);
      "rate_timeouts": rate_timeouts(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
