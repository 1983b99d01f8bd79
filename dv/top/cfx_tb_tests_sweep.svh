// ============================================================================
// cfx_tb_tests_sweep.svh : cut-through latency sweeps behind held frames
// ============================================================================

// A long sequence of one exchange, open across a stream
class SweepLane;
  Xchg           x;
  bit     [ 7:0] seq_id;
  bit     [15:0] seq_cnt;
  longint        offset;
endclass

// Worst figures of one part of a sweep
class SweepWorst;
  longint latency;
  longint held;
  int     rounds;
  int     misses;
  string  where;
endclass

class SweepTests;
  localparam int LatencyTarget = 40;
  localparam int LongTov = 30000;
  localparam int PageShift = 16;
  localparam int PageBytes = 1 << PageShift;
  localparam int HeldSkip = 4096;
  localparam int Frames = 4;
  localparam int Patterns = 64;
  localparam int RoundCycles = 200000;

  // Write-response settings of the sweep, fixed or drawn from 20 to 128
  static int response_min[3] = '{20, 128, 20};
  static int response_max[3] = '{20, 128, 128};

  static function string response_name(int setting);
    if (response_min[setting] == response_max[setting])
      return $sformatf("write responses after %0d cycles", response_min[setting]);
    return $sformatf(
        "write responses after %0d to %0d cycles", response_min[setting], response_max[setting]
    );
  endfunction

  // ---- Last W beat of a frame ------------------------------------------------------------------
  // Cycle of every data W beat by the address of its highest strobed byte,
  // which is the last byte of a frame that ends in the beat. The cycle count
  // is read at the falling edge after the handshake, because at the rising
  // edge itself it may not have advanced yet, which leaves the AXI model's
  // own count one cycle short.
  static longint w_cycle[longint];
  static bit monitor_started;

  static task w_monitor(Env env);
    longint burst_addr[$];
    int burst_len[$];
    int burst_id[$];
    int beat = 0;
    forever begin
      bit aw;
      bit w;
      longint aw_addr;
      int aw_len;
      int aw_id;
      bit [31:0] strb;
      @(posedge env.axi.clk);
      aw = env.axi.awvalid === 1'b1 && env.axi.awready === 1'b1;
      w = env.axi.wvalid === 1'b1 && env.axi.wready === 1'b1;
      aw_addr = env.axi.awaddr;
      aw_len = int'(env.axi.awlen);
      aw_id = int'(env.axi.awid);
      strb = env.axi.wstrb;
      @(negedge env.axi.clk);
      if (env.axi.rst) begin
        burst_addr.delete();
        burst_len.delete();
        burst_id.delete();
        beat = 0;
        continue;
      end
      if (aw) begin
        burst_addr.push_back(aw_addr);
        burst_len.push_back(aw_len);
        burst_id.push_back(aw_id);
      end
      if (w && burst_addr.size() != 0) begin
        longint beat_addr = (burst_addr[0] & ~64'd31) + 32 * beat;
        if (burst_id[0] == `CFX_AXI_ID_DATA && strb != 0) begin
          int high = 31;
          while (!strb[high]) high--;
          w_cycle[beat_addr+high] = TbStats::cycle;
        end
        beat++;
        if (beat > burst_len[0]) begin
          void'(burst_addr.pop_front());
          void'(burst_len.pop_front());
          void'(burst_id.pop_front());
          beat = 0;
        end
      end
    end
  endtask

  static task start_monitor(Env env);
    if (monitor_started) return;
    monitor_started = 1'b1;
    fork
      w_monitor(env);
    join_none
  endtask

  // Cycles from the acceptance of the frame's last payload beat to the
  // acceptance of the W beat of its last byte, or -1
  static function longint latency_of(Frame f);
    if (f.last_byte_addr == 0 || !w_cycle.exists(f.last_byte_addr)) return -1;
    return w_cycle[f.last_byte_addr] - f.last_cycle;
  endfunction

  static function SweepWorst new_worst();
    SweepWorst w = new();
    w.latency = -1;
    w.held = -1;
    return w;
  endfunction

  // ---- One sequence behind its held first frame --------------------------------------------
  // Four frames of x from held_offset, which is not the exchange's next
  // offset, so the first frame is held and the others cut through. Frames
  // 2 to 4 follow idles[0] to idles[2] idle cycles. Returns the latency of
  // each cut-through frame and of the held frame.
  static task held_round(Env env, Xchg x, longint held_offset, int frame_bytes, int idles[3],
                         string label, ref longint latency[$], output longint held_latency,
                         ref Frame frames[$]);
    x.next_offset = held_offset;
    env.send_sequence(x, Frames * frame_bytes, frame_bytes, frames, 1, 1, 0);
    for (int i = 1; i < Frames; i++) frames[i].idle_before = idles[i-1];
    TbStats::watchdog = TbStats::cycle + RoundCycles;
    TbStats::clear_latency();
    w_cycle.delete();
    foreach (frames[i]) env.send(frames[i]);
    env.wait_quiet();

    OrderTests::expect_held(env, frames[0], {label, ": first frame"});
    held_latency = latency_of(frames[0]);
    env.check(held_latency >= 0, $sformatf("%s: held frame: no last W beat measured", label));
    latency.delete();
    for (int i = 1; i < Frames; i++) begin
      longint one = latency_of(frames[i]);
      OrderTests::expect_cut(env, frames[i], $sformatf("%s: frame %0d", label, i + 1));
      env.check(one >= 0, $sformatf("%s: frame %0d: no last W beat measured", label, i + 1));
      latency.push_back(one);
    end
  endtask

  // ---- Four frames behind the held first frame of their sequence ---------------------------
  // One exchange with a 64 KB buffer from next offset 0, write responses
  // after 64 cycles, four 1,884-byte frames from offset 4,100, and 1, 0 and
  // 0 idle cycles before frames 2, 3 and 4
  static task single_case(Env env, Login l, bit [15:0] ox_id);
    Xchg x;
    int idles[3] = '{1, 0, 0};
    longint latency[$];
    longint held;
    longint worst = 0;
    Frame frames[$];
    string label = "four 1884-byte frames from offset 4100, idle cycles 1 0 0, write responses after 64 cycles";
    env.mem.b_latency_min = 64;
    env.mem.b_latency_max = 64;
    OrderTests::open_lane(env, l, ox_id, POLICY_PROCESS, 1, x, PageBytes, PageShift);
    env.wait_quiet();
    held_round(env, x, 4100, 1884, idles, label, latency, held, frames);
    foreach (latency[i]) begin
      $display("RESULT %s: cut-through frame %0d, latency %0d cycles (%0d as the AXI model counts)",
               label, i + 2, latency[i], PlaceTests::latency_of(env, frames[i+1]));
      if (latency[i] > worst) worst = latency[i];
    end
    $display("RESULT %s: held frame latency %0d cycles", label, held);
    env.check(worst <= LatencyTarget, $sformatf(
              "%s: frames 2 to 4 take %0d, %0d and %0d cycles from last beat to last W beat, target %0d",
              label,
              latency[0],
              latency[1],
              latency[2],
              LatencyTarget
              ));
    env.close_exchange(x);
  endtask

  // ---- Sweep --------------------------------------------------------------------------------
  // For every frame size and write-response setting, every pattern of 0 to
  // 3 idle cycles before frames 2 to 4 and every held offset of 4,096 to
  // 4,124 bytes into a 64 KB page in steps of 4. Each offset gets an
  // exchange of its own whose rounds each start on a page of their own, so
  // the first round is held exactly 4,096 to 4,124 bytes past the next
  // offset and every round lies on its page as that one.
  static task sweep(Env env, Login l, int sizes[$], ref bit [15:0] ox_id);
    foreach (sizes[k]) begin
      SweepWorst size_worst = new_worst();
      int frame_bytes = sizes[k];
      foreach (response_min[setting]) begin
        SweepWorst part = new_worst();
        env.mem.b_latency_min = response_min[setting];
        env.mem.b_latency_max = response_max[setting];
        for (int modulo = 0; modulo < 32; modulo += 4) begin
          Xchg x;
          OrderTests::open_lane(env, l, ox_id, POLICY_PROCESS, 1, x, Patterns * PageBytes,
                                PageShift);
          ox_id++;
          env.wait_quiet();
          for (int pattern = 0; pattern < Patterns; pattern++) begin
            int idles[3] = '{pattern % 4, (pattern / 4) % 4, pattern / 16};
            longint latency[$];
            longint held;
            longint worst = 0;
            Frame frames[$];
            string where = $sformatf(
                "offset modulo 32 %0d, idle cycles %0d %0d %0d, %s",
                modulo,
                idles[0],
                idles[1],
                idles[2],
                response_name(
                    setting
                )
            );
            string label = $sformatf("%0d-byte frames, %s", frame_bytes, where);
            held_round(env, x, longint'(pattern) * PageBytes + HeldSkip + modulo, frame_bytes,
                       idles, label, latency, held, frames);
            foreach (latency[i]) if (latency[i] > worst) worst = latency[i];
            part.rounds++;
            if (worst > LatencyTarget) begin
              part.misses++;
              $display("RESULT %s: cut-through latency %0d %0d %0d cycles, held frame %0d cycles",
                       label, latency[0], latency[1], latency[2], held);
            end
            if (worst > part.latency) begin
              part.latency = worst;
              part.where   = where;
            end
            if (held > part.held) part.held = held;
          end
          env.close_exchange(x);
        end
        $display(
            "RESULT %0d-byte frames, %s: %0d of %0d rounds over %0d cycles, cut-through latency at most %0d cycles (%s), held frame at most %0d cycles",
            frame_bytes, response_name(setting), part.misses, part.rounds, LatencyTarget,
            part.latency, part.where, part.held);
        size_worst.rounds += part.rounds;
        size_worst.misses += part.misses;
        if (part.latency > size_worst.latency) begin
          size_worst.latency = part.latency;
          size_worst.where   = part.where;
        end
        if (part.held > size_worst.held) size_worst.held = part.held;
      end
      $display(
          "RESULT %0d-byte frames behind a held first frame: %0d of %0d rounds over %0d cycles, cut-through latency at most %0d cycles (%s), held frame at most %0d cycles",
          frame_bytes, size_worst.misses, size_worst.rounds, LatencyTarget, size_worst.latency,
          size_worst.where, size_worst.held);
      env.check(size_worst.latency <= LatencyTarget, $sformatf(
                "%0d-byte frames behind a held first frame: latency up to %0d cycles from last beat to last W beat, target %0d (%0d of %0d rounds miss, worst at %s)",
                frame_bytes,
                size_worst.latency,
                LatencyTarget,
                size_worst.misses,
                size_worst.rounds,
                size_worst.where
                ));
    end
  endtask

  static task sweep_login(Env env, output Login l);
    env.start();
    start_monitor(env);
    env.mac.keep_history = 1'b0;
    env.install(1, 24'h6F0001, env.param(.edtov(LongTov)), l);
  endtask

  // The single case, then the sweep at 1,700, 1,884 and 2,000 bytes
  static task latency_sweep(Env env);
    Login l;
    bit [15:0] ox_id = 16'h0C00;
    int sizes[$] = '{1700, 1884, 2000};
    sweep_login(env, l);
    single_case(env, l, ox_id++);
    sweep(env, l, sizes, ox_id);
    OrderTests::check_bursts(env, "latency sweep");
    env.check_counters();
  endtask

  // The sweep at 1,528, 2,088 and 2,112 bytes
  static task latency_sweep_sizes(Env env);
    Login l;
    bit [15:0] ox_id = 16'h0D00;
    int sizes[$] = '{1528, 2088, 2112};
    sweep_login(env, l);
    sweep(env, l, sizes, ox_id);
    OrderTests::check_bursts(env, "latency sweep");
    env.check_counters();
  endtask

  // ---- Long streams -------------------------------------------------------------------------
  // Eight exchanges with 256 KB buffers. Exchanges 0 to 3 each have a long
  // sequence open whose first frame of 2,112 bytes is written.
  static task many_setup(Env env, Login l, bit [15:0] ox_id, ref Xchg lanes[$],
                         ref SweepLane longs[$]);
    Frame first[$];
    lanes.delete();
    longs.delete();
    TbStats::watchdog = TbStats::cycle + 64'd1_000_000;
    for (int i = 0; i < 8; i++) begin
      Xchg x;
      OrderTests::open_lane(env, l, ox_id + 16'(i), POLICY_PROCESS, 1, x, 1 << 18, PageShift);
      lanes.push_back(x);
    end
    env.wait_quiet();
    for (int i = 0; i < 4; i++) begin
      SweepLane s = new();
      Frame f;
      s.x = lanes[i];
      s.seq_id = s.x.next_seq_id;
      s.x.next_seq_id++;
      f = env.data(s.x, s.seq_id, 0, 0, env.max_payload, 0, 1);
      s.seq_cnt = 1;
      s.offset = env.max_payload;
      longs.push_back(s);
      first.push_back(f);
      env.send(f);
    end
    env.wait_quiet();
    foreach (first[i])
      OrderTests::expect_cut(env, first[i], $sformatf("first frame of lane %0d", i));
  endtask

  // Next frame of a long sequence
  static function Frame lane_frame(Env env, SweepLane s, int length, bit end_seq);
    Frame f = env.data(s.x, s.seq_id, s.seq_cnt, s.offset, length, end_seq, 0);
    s.seq_cnt++;
    s.offset += length;
    return f;
  endfunction

  // A single-frame sequence of x at offset, held because it is not the
  // exchange's next offset or because x has another sequence open
  static function Frame held_frame(Env env, Xchg x, longint offset, int length);
    Frame f = env.data(x, x.next_seq_id, 0, offset, length, 1, 1);
    x.next_seq_id++;
    return f;
  endfunction

  // Frame sizes of a stream: all 2,112 bytes, or drawn from 1,000 to 2,112
  static function int stream_bytes(Env env, bit mixed);
    return mixed ? $urandom_range(env.max_payload, 1000) : env.max_payload;
  endfunction

  // One stream on fresh lanes: count frames round robin over the four long
  // sequences, no idle cycle. With held_every 0, one held frame leads the
  // stream, otherwise one goes before every held_every-th frame. Held
  // frames are of exchanges 4 to 7, each 4,096 bytes past the exchange's
  // next offset, or with same_exchange of the long sequences' own
  // exchanges, from offset 131,072 where the long sequences never reach.
  static task many_stream(Env env, Login l, bit [15:0] ox_id, int count, int held_every, bit mixed,
                          bit same_exchange, string label);
    Xchg lanes[$];
    SweepLane longs[$];
    Frame all[$];
    Frame cut[$];
    Frame held[$];
    int held_next = 0;
    int over = 0;
    longint worst = 0;
    longint held_worst = 0;
    real rate;
    longint started;
    int transfers = 0;
    int w_beats = 0;
    many_setup(env, l, ox_id, lanes, longs);
    for (int i = 0; i < count; i++) begin
      SweepLane s = longs[i%4];
      if ((held_every == 0 && i == 0) || (held_every > 0 && (i + 1) % held_every == 0)) begin
        Frame h;
        int   length = stream_bytes(env, mixed);
        if (same_exchange) begin
          Xchg x = lanes[held_next%4];
          h = held_frame(env, x, 131072 + 4096 * (held_next / 4), length);
        end else begin
          Xchg x = lanes[4+held_next%4];
          x.next_offset += HeldSkip;
          h = held_frame(env, x, x.next_offset, length);
          x.next_offset += length;
        end
        held_next++;
        held.push_back(h);
        all.push_back(h);
      end
      begin
        Frame f = lane_frame(env, s, stream_bytes(env, mixed), i >= count - 4);
        cut.push_back(f);
        all.push_back(f);
      end
    end

    // The frames' own W beats and completion entries must fit the receive
    // transfers, or no design could meet the target on this stimulus
    foreach (all[i]) begin
      int length = all[i].payload.size();
      transfers += 1 + (length + 31) / 32;
      w_beats += (int'(all[i].parameter_ % 32) + length + 31) / 32;
      if (all[i].flags[FL_END_SEQ]) w_beats++;
    end
    env.check(w_beats <= transfers, $sformatf(
              "%s: stimulus: %0d W beats for %0d receive transfers", label, w_beats, transfers));

    TbStats::clear_latency();
    w_cycle.delete();
    TbStats::rx_offered = 0;
    TbStats::rx_taken = 0;
    TbStats::rx_window = 1'b1;
    started = TbStats::cycle;
    foreach (all[i]) env.send(all[i]);
    env.wait_done(all[all.size()-1], 1000000);
    TbStats::rx_window = 1'b0;
    rate = TbStats::rx_offered == 0 ? 0.0 : real'(TbStats::rx_taken) / real'(TbStats::rx_offered);
    env.wait_quiet(400000);

    foreach (held[i]) begin
      longint one = latency_of(held[i]);
      OrderTests::expect_held(env, held[i], $sformatf("%s: held frame %0d", label, i + 1));
      env.check(one >= 0, $sformatf("%s: held frame %0d: no last W beat measured", label, i + 1));
      if (one > held_worst) held_worst = one;
    end
    foreach (cut[i]) begin
      longint one = latency_of(cut[i]);
      OrderTests::expect_cut(env, cut[i], $sformatf("%s: frame %0d", label, i + 1));
      env.check(one >= 0, $sformatf("%s: frame %0d: no last W beat measured", label, i + 1));
      if (one > LatencyTarget) over++;
      if (one > worst) worst = one;
    end
    $display(
        "RESULT %s: %0d cut-through frames, %0d over %0d cycles, latency at most %0d cycles; %0d held frames, at most %0d cycles; receive rate %0.4f (s_rx_ready low %0d of %0d cycles); %0d cycles; %0d W beats for %0d receive transfers",
        label, cut.size(), over, LatencyTarget, worst, held.size(), held_worst, rate,
        TbStats::rx_offered - TbStats::rx_taken, TbStats::rx_offered, TbStats::cycle - started,
        w_beats, transfers);
    env.check(worst <= LatencyTarget, $sformatf(
              "%s: %0d of %0d cut-through frames miss, latency up to %0d cycles from last beat to last W beat, target %0d",
              label,
              over,
              cut.size(),
              worst,
              LatencyTarget
              ));
    env.check(TbStats::rx_taken == TbStats::rx_offered, $sformatf(
              "%s: receive rate %0.4f, s_rx_ready low %0d of %0d cycles, target one transfer per cycle",
              label,
              rate,
              TbStats::rx_offered - TbStats::rx_taken,
              TbStats::rx_offered
              ));
    foreach (lanes[i]) env.close_exchange(lanes[i]);
  endtask

  // Streams of 2,112-byte frames, of 1,000 to 2,112-byte frames, and with
  // the held frames in the other sequence of a long sequence's exchange
  static task latency_many(Env env);
    Login l;
    env.start(.cpl_log2(12));
    start_monitor(env);
    env.mac.keep_history  = 1'b0;
    env.mem.b_latency_min = 20;
    env.mem.b_latency_max = 128;
    env.install(1, 24'h6F0002, env.param(.edtov(LongTov)), l);
    many_stream(env, l, 16'h0E00, 240, 0, 0, 0, "240 2112-byte frames behind one held frame");
    many_stream(env, l, 16'h0E10, 160, 8, 0, 0,
                "160 2112-byte frames with a held frame before every 8th");
    many_stream(env, l, 16'h0E20, 240, 0, 1, 0,
                "240 1000 to 2112-byte frames behind one held frame");
    many_stream(env, l, 16'h0E30, 160, 8, 1, 0,
                "160 1000 to 2112-byte frames with a held frame before every 8th");
    many_stream(
        env, l, 16'h0E40, 240, 0, 0, 1,
        "240 2112-byte frames behind one held frame of their own exchange's other sequence");
    many_stream(env, l, 16'h0E50, 160, 8, 0, 1,
                "160 2112-byte frames with a held frame of their own exchange's other sequence before every 8th");
    OrderTests::check_bursts(env, "latency over long streams");
    env.check_counters();
  endtask

  // ---- Dispatch -----------------------------------------------------------------------------
  static task run(Env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "order_latency_sweep": latency_sweep(env);
      "order_latency_sweep_sizes": latency_sweep_sizes(env);
      "order_latency_many": latency_many(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
