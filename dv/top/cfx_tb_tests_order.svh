// ============================================================================
// cfx_tb_tests_order.svh : held and cut-through frames written out of order
// ============================================================================

// Frames of one sequence, in the order they are sent
class OrderSequence;
  Frame frames[$];
endclass

class OrderTests;
  localparam int LatencyTarget = 40;
  localparam int BurstLimit = 32;
  localparam int LongTov = 30000;

  localparam int StopClose = 0;
  localparam int StopAbortCommand = 1;
  localparam int StopAbts = 2;
  localparam int StopRelogin = 3;

  // Lane kinds of the mixed traffic
  localparam int LaneCut = 0;
  localparam int LaneOffset = 1;
  localparam int LaneRandom = 2;
  localparam int LaneRing = 3;
  localparam int LaneGap = 4;
  localparam int LaneCountCi = 5;

  // ---- Helpers ------------------------------------------------------------------------------
  static function string stop_name(int stop);
    case (stop)
      StopClose: return "CLOSE_EXCHANGE";
      StopAbortCommand: return "ABORT_EXCHANGE";
      StopAbts: return "ABTS";
      default: return "re-login";
    endcase
  endfunction

  static function string lane_name(int kind);
    case (kind)
      LaneCut: return "cut-through";
      LaneOffset: return "offset mismatch";
      LaneRandom: return "random offset";
      LaneRing: return "ring";
      LaneGap: return "SEQ_CNT gap";
      default: return "continuously increasing SEQ_CNT";
    endcase
  endfunction

  static function string policy_name(int policy);
    case (policy)
      POLICY_PROCESS: return "Process";
      POLICY_DISCARD_SEQ: return "Discard Sequence";
      default: return "Discard Exchange";
    endcase
  endfunction

  // Exchange with a buffer of 64 KB pages, 1 MB unless given, or none for the ring
  static task open_lane(Env env, Login l, bit [15:0] ox_id, int policy, bit post, output Xchg x,
                        input int length = 1 << 20, input int shift = 16, input int first = 0);
    if (post) TestLib::open_posted(env, l, ox_id, policy, length, x, shift, first);
    else env.open_exchange(l, ox_id, policy, x);
    if (x.exch < 0) env.fatal($sformatf("OX_ID %04h opened no exchange in the model", ox_id));
  endtask

  // Host address of a relative offset in a posted buffer
  static function longint host_address(Xchg x, longint offset);
    longint at = offset + x.first_offset;
    return x.pages[at>>x.page_shift] + (at & ((longint'(1) << x.page_shift) - 1));
  endfunction

  // A sequence that is not queued. A positive skip starts it past the
  // exchange's next offset, so its first frame is held until its verdict.
  static task build_sequence(Env env, Xchg x, int count, int frame_bytes, int skip,
                             ref Frame frames[$]);
    if (skip > 0) x.next_offset += skip;
    env.send_sequence(x, count * frame_bytes, frame_bytes, frames, 1, 1, 0);
  endtask

  static function void expect_held(Env env, Frame f, string what);
    env.check(f.drop == REF_ACCEPT && f.cut_through == 0, $sformatf(
              "stimulus: the model does not accept and hold %s (drop %0d, cut-through %0d, %s)",
              what,
              f.drop,
              f.cut_through,
              f.describe()
              ));
  endfunction

  static function void expect_cut(Env env, Frame f, string what);
    env.check(f.drop == REF_ACCEPT && f.cut_through != 0, $sformatf(
              "stimulus: the model does not write %s as it arrives (drop %0d, %s)",
              what,
              f.drop,
              f.describe()
              ));
  endfunction

  // The specification allows 32 data bursts in flight
  static function void check_bursts(Env env, string label);
    $display("RESULT %s: at most %0d data bursts in flight", label, env.mem.data_in_flight_max);
    env.check(env.mem.data_in_flight_max <= BurstLimit, $sformatf(
              "%s: %0d data write bursts in flight, limit %0d",
              label,
              env.mem.data_in_flight_max,
              BurstLimit
              ));
  endfunction

  // Entries of one type and exchange in the ring, leaving out the command
  // sequence (SEQ_ID 0) that opened the exchange
  static function int entries_of(Env env, int kind, Xchg x);
    int count = 0;
    foreach (env.host.completions[i]) begin
      bit [255:0] entry = env.host.completions[i];
      if (entry[`CFX_CPL_TYPE] == kind && entry[`CFX_CPL_RX_ID] == x.rx_id &&
          entry[`CFX_CPL_SEQ_ID] != 0)
        count++;
    end
    return count;
  endfunction

  static function void summarize_entries(Env env, string label);
    $display(
        "RESULT %s: %0d entries, %0d SEQ_DELIVERED, %0d SEQ_DISCARDED, %0d LOSS, %0d ABORTED, %0d TERMINATED, %0d unsolicited slots",
        label, env.host.completions.size(), env.host.count_type(`CFX_CPL_SEQ_DELIVERED),
        env.host.count_type(`CFX_CPL_SEQ_DISCARDED), env.host.count_type(`CFX_CPL_LOSS),
        env.host.count_type(`CFX_CPL_ABORTED), env.host.count_type(`CFX_CPL_TERMINATED),
        env.host.slots_taken);
  endfunction

  // ---- Cut-through latency behind held frames ---------------------------------------------------
  // The held frames, each a single-frame sequence, then count frames of one
  // sequence of the cut-through exchange, all back to back. Every cut-through
  // frame must reach its last W beat within the latency target.
  static task latency_round(Env env, Xchg held[$], int held_bytes[$], Xchg cut, int cut_bytes,
                            int count, string label);
    Frame hold  [$];
    Frame frames[$];
    foreach (held[i]) begin
      Frame one[$];
      build_sequence(env, held[i], 1, held_bytes[i], held[i].login.random_offset() ? 0 : 64, one);
      hold.push_back(one[0]);
    end
    build_sequence(env, cut, count, cut_bytes, 0, frames);
    latency_frames(env, hold, frames, label);
  endtask

  // The held frames, then the cut-through frames, back to back
  static task latency_frames(Env env, Frame hold[$], Frame frames[$], string label);
    TbStats::clear_latency();
    foreach (hold[i]) env.send(hold[i]);
    foreach (frames[i]) env.send(frames[i]);
    env.wait_quiet();
    foreach (hold[i]) expect_held(env, hold[i], $sformatf("%s: held frame %0d", label, i + 1));
    foreach (frames[i]) begin
      longint latency = PlaceTests::latency_of(env, frames[i]);
      $display("RESULT %s: cut-through frame %0d of %0d, %0d bytes, latency %0d cycles", label,
               i + 1, frames.size(), frames[i].payload.size(), latency);
      expect_cut(env, frames[i], $sformatf("%s: frame %0d", label, i + 1));
      env.check(latency >= 0, $sformatf("%s: frame %0d: no last W beat measured", label, i + 1));
      env.check(latency <= LatencyTarget, $sformatf(
                "%s: cut-through frame %0d of %0d: latency %0d cycles from last beat to last W beat, target %0d",
                label,
                i + 1,
                frames.size(),
                latency,
                LatencyTarget
                ));
    end
  endtask

  // Other kinds of held frame ahead of cut-through frames: a frame of an
  // exchange with no buffer (unsolicited ring), a Process frame after a
  // SEQ_CNT gap, and the first frame of a second sequence of the cut-through
  // exchange itself while its first sequence is open
  static task latency_other_kinds(Env env, Xchg b);
    Login lr;
    Xchg  ring;
    Xchg  gap;
    Frame hold  [$];
    Frame frames[$];
    Frame gapped[$];
    Frame first [$];
    Frame second[$];
    env.install(4, 24'h6A0004, env.param(.edtov(LongTov)), lr);
    open_lane(env, lr, 16'h0400, POLICY_PROCESS, 0, ring);
    open_lane(env, lr, 16'h0401, POLICY_PROCESS, 1, gap);
    env.wait_quiet();

    build_sequence(env, ring, 1, env.max_payload, 0, hold);
    build_sequence(env, b, 3, env.max_payload, 0, frames);
    latency_frames(env, hold, frames, "held 2112-byte ring frame, 2112-byte frames");

    build_sequence(env, gap, 3, env.max_payload, 0, gapped);
    env.send(gapped[0]);
    env.wait_quiet();
    hold.delete();
    hold.push_back(gapped[2]);
    build_sequence(env, b, 3, env.max_payload, 0, frames);
    latency_frames(env, hold, frames, "held 2112-byte frame after a SEQ_CNT gap, 2112-byte frames");

    build_sequence(env, b, 4, env.max_payload, 0, first);
    build_sequence(env, b, 1, env.max_payload, 0, second);
    env.send(first[0]);
    env.wait_quiet();
    hold.delete();
    hold.push_back(second[0]);
    first.delete(0);
    latency_frames(env, hold, first,
                   "held first frame of sequence 2, sequence 1 of the same exchange goes on");
    env.close_exchange(ring);
    env.close_exchange(gap);
  endtask

  // Frames that continue a sequence already started on an exchange of its
  // own with a 256 KB buffer: behind a ring frame of exchange r, and behind
  // the first frame of a second sequence of the exchange at offset 131,072
  static task latency_started(Env env, Login l, Xchg r, bit [15:0] ox_id, string responses);
    Xchg  c;
    Xchg  d;
    Frame hold  [$];
    Frame first [$];
    Frame second[$];
    open_lane(env, l, ox_id, POLICY_PROCESS, 1, c, 1 << 18);
    open_lane(env, l, ox_id + 1, POLICY_PROCESS, 1, d, 1 << 18);
    env.wait_quiet();

    build_sequence(env, c, 4, env.max_payload, 0, first);
    env.send(first[0]);
    env.wait_quiet();
    build_sequence(env, r, 1, env.max_payload, 0, hold);
    first.delete(0);
    latency_frames(env, hold, first, $sformatf(
                   "held 2112-byte ring frame, frames 2 to 4 of a started sequence, %s", responses
                   ));

    build_sequence(env, d, 4, env.max_payload, 0, first);
    d.next_offset = 131072;
    build_sequence(env, d, 1, env.max_payload, 0, second);
    env.send(first[0]);
    env.wait_quiet();
    hold.delete();
    hold.push_back(second[0]);
    first.delete(0);
    latency_frames(env, hold, first, $sformatf(
                   "held first frame of sequence 2 at offset 131072, frames 2 to 4 of sequence 1, %s",
                   responses
                   ));
  endtask

  static task latency_setup(Env env, output Xchg a, output Xchg b, output Xchg c);
    Login la;
    Login lb;
    Login lc;
    env.start();
    env.mem.b_latency_min = 4;
    env.mem.b_latency_max = 4;
    env.install(1, 24'h6A0001, env.param(.edtov(LongTov)), la);
    env.install(2, 24'h6A0002, env.param(.edtov(LongTov)), lb);
    env.install(3, 24'h6A0003, env.param(.random(1), .edtov(LongTov)), lc);
    open_lane(env, la, 16'h0100, POLICY_PROCESS, 1, a);
    open_lane(env, lb, 16'h0200, POLICY_PROCESS, 1, b);
    open_lane(env, lc, 16'h0300, POLICY_PROCESS, 1, c);
    env.wait_quiet();
  endtask

  // Exchange A's frame is held by an offset mismatch, exchange B cuts through
  static task latency_held_other(Env env);
    Xchg  a;
    Xchg  b;
    Xchg  c;
    Login ls;
    Xchg  ring;
    Xchg  held [$];
    int   bytes[$];
    latency_setup(env, a, b, c);
    held.push_back(a);
    bytes.push_back(env.max_payload);
    latency_round(env, held, bytes, b, env.max_payload, 3,
                  "one held 2112-byte frame, 2112-byte frames");
    latency_round(env, held, bytes, b, 512, 6, "one held 2112-byte frame, 512-byte frames");
    bytes[0] = 1024;
    latency_round(env, held, bytes, b, env.max_payload, 3,
                  "one held 1024-byte frame, 2112-byte frames");
    latency_other_kinds(env, b);
    env.install(5, 24'h6A0005, env.param(.edtov(LongTov)), ls);
    open_lane(env, ls, 16'h0500, POLICY_PROCESS, 0, ring);
    latency_started(env, ls, ring, 16'h0501, "write responses after 4 cycles");
    env.mem.b_latency_min = 20;
    env.mem.b_latency_max = 128;
    latency_started(env, ls, ring, 16'h0503, "write responses after 20 to 128 cycles");
    check_bursts(env, "latency behind one held frame");
    env.check_counters();
  endtask

  // Two held frames in a row (an offset mismatch and a random offset), then
  // rounds of random sizes on the fixed seed
  static task latency_held_two(Env env);
    Xchg a;
    Xchg b;
    Xchg c;
    Xchg held [$];
    int  bytes[$];
    latency_setup(env, a, b, c);
    held.push_back(a);
    held.push_back(c);
    bytes.push_back(env.max_payload);
    bytes.push_back(env.max_payload);
    latency_round(env, held, bytes, b, env.max_payload, 3,
                  "two held 2112-byte frames, 2112-byte frames");
    latency_round(env, held, bytes, b, 512, 6, "two held 2112-byte frames, 512-byte frames");
    for (int round = 0; round < 6; round++) begin
      int cut_bytes = 4 * $urandom_range(env.max_payload / 4, 32);
      int count = $urandom_range(5, 2);
      held.delete();
      bytes.delete();
      held.push_back(a);
      bytes.push_back(4 * $urandom_range(env.max_payload / 4, 64));
      if ($urandom_range(1)) begin
        held.push_back(c);
        bytes.push_back(4 * $urandom_range(env.max_payload / 4, 64));
      end
      latency_round(env, held, bytes, b, cut_bytes, count, $sformatf(
                    "random round %0d, %0d held frame(s) of %0d%s bytes",
                    round,
                    held.size(),
                    bytes[0],
                    held.size() > 1 ? $sformatf(
                        " and %0d", bytes[1]
                    ) : ""
                    ));
    end
    check_bursts(env, "latency behind two held frames");
    env.check_counters();
  endtask

  // ---- Cut-through frames of the held frame's own sequence --------------------------------------
  // The first frame of a sequence of x starts skip bytes past the exchange's
  // next offset and is held. The frames behind it match and are written as
  // they arrive. Sequences of other exchanges, when given, are merged at
  // random. Each frame but the first follows idles[i - 1] idle cycles, or 0
  // to 3 at random when idles is empty. Every cut-through frame is checked
  // against the target when check is set. The worst cut-through latency, the
  // cut-through frames over the target and the held frame's latency are
  // returned.
  static task own_round(Env env, Xchg x, int count, int frame_bytes, int skip, int idles[$],
                        OrderSequence others[$], string label, bit check, output longint worst,
                        output int over, output int cut, output longint held_latency);
    OrderSequence own = new();
    OrderSequence all[$];
    Frame merged[$];
    Frame held;
    int number = 0;
    worst = 0;
    over  = 0;
    cut   = 0;
    build_sequence(env, x, count, frame_bytes, skip, own.frames);
    held = own.frames[0];
    all.push_back(own);
    foreach (others[i]) begin
      all.push_back(others[i]);
      cut += others[i].frames.size();
    end
    cut += count - 1;
    merge(all, merged, 1'b0);
    foreach (merged[i])
      if (i > 0) merged[i].idle_before = idles.size() != 0 ? idles[i-1] : $urandom_range(3);

    TbStats::clear_latency();
    foreach (merged[i]) env.send(merged[i]);
    env.wait_quiet();
    expect_held(env, held, {label, ": first frame"});
    held_latency = PlaceTests::latency_of(env, held);
    env.check(held_latency >= 0, $sformatf("%s: held frame: no last W beat measured", label));

    foreach (merged[i]) begin
      Frame   f = merged[i];
      longint latency;
      if (f == held) continue;
      number++;
      latency = PlaceTests::latency_of(env, f);
      if (latency > worst) worst = latency;
      if (latency > LatencyTarget) over++;
      expect_cut(env, f, $sformatf("%s: frame %0d", label, number));
      env.check(latency >= 0, $sformatf("%s: frame %0d: no last W beat measured", label, number));
      $display(
          "RESULT %s: cut-through frame %0d of %0d, OX_ID %04h SEQ_CNT %0d, %0d bytes, %0d idle cycles before, latency %0d cycles",
          label, number, cut, f.ox_id, f.seq_cnt, f.payload.size(), f.idle_before, latency);
      if (check)
        env.check(latency <= LatencyTarget, $sformatf(
                  "%s: cut-through frame %0d of %0d: latency %0d cycles from last beat to last W beat, target %0d",
                  label,
                  number,
                  cut,
                  latency,
                  LatencyTarget
                  ));
    end
    $display(
        "RESULT %s: held frame of %0d bytes %0d past the next offset, latency %0d cycles; %0d cut-through frames, at most %0d cycles",
        label, frame_bytes, skip, held_latency, cut, worst);
  endtask

  // Eight Process exchanges with 256 KB buffers, four of 64 KB pages and
  // four of 4 KB pages, write responses after 20 to 128 cycles. Four frames
  // of one exchange whose first frame is held 4,096 bytes past its next
  // offset, back to back and with every pattern of 0 to 3 idle cycles
  // between them (on two more exchanges with 2 MB buffers), then random
  // rounds with traffic on the other exchanges.
  static task latency_held_own(Env env);
    Login l;
    Xchg lanes[$];
    Xchg sweep[2];
    OrderSequence none[$];
    int sizes[2] = '{2088, 1528};
    int back_to_back[$] = '{0, 0, 0};
    int at_random[$];
    longint worst;
    longint held_latency;
    int over;
    int cut;
    env.start();
    env.mem.b_latency_min = 20;
    env.mem.b_latency_max = 128;
    env.install(1, 24'h6C0001, env.param(.edtov(LongTov)), l);
    for (int i = 0; i < 8; i++) begin
      Xchg x;
      open_lane(env, l, 16'h0A00 + 16'(i), POLICY_PROCESS, 1, x, 1 << 18, i < 4 ? 16 : 12);
      lanes.push_back(x);
    end
    open_lane(env, l, 16'h0A08, POLICY_PROCESS, 1, sweep[0], 2 << 20, 16);
    open_lane(env, l, 16'h0A09, POLICY_PROCESS, 1, sweep[1], 2 << 20, 12);
    env.wait_quiet();

    for (int pages = 0; pages < 2; pages++) begin
      string kb = pages == 0 ? "64 KB pages" : "4 KB pages";
      foreach (sizes[k]) begin
        longint sweep_worst = 0;
        longint sweep_held = 0;
        int sweep_over = 0;
        int worst_pattern = 0;
        own_round(env, lanes[4*pages], 4, sizes[k], 4096, back_to_back, none, $sformatf(
                  "four %0d-byte frames back to back, %s", sizes[k], kb), 1, worst, over, cut,
                  held_latency);

        // idle cycles before frames 2, 3 and 4 are the digits of pattern in base 4
        for (int pattern = 0; pattern < 64; pattern++) begin
          int idles[$] = '{pattern % 4, (pattern / 4) % 4, pattern / 16};
          own_round(env, sweep[pages], 4, sizes[k], 4096, idles, none, $sformatf(
                    "four %0d-byte frames, %s, idle cycles %0d %0d %0d",
                    sizes[k],
                    kb,
                    idles[0],
                    idles[1],
                    idles[2]
                    ), 0, worst, over, cut, held_latency);
          if (over > 0) sweep_over++;
          if (held_latency > sweep_held) sweep_held = held_latency;
          if (worst > sweep_worst) begin
            sweep_worst   = worst;
            worst_pattern = pattern;
          end
        end
        $display(
            "RESULT four %0d-byte frames, %s, 64 idle patterns: %0d over %0d cycles, cut-through latency at most %0d cycles (idle %0d %0d %0d), held frame at most %0d cycles",
            sizes[k], kb, sweep_over, LatencyTarget, sweep_worst, worst_pattern % 4,
            (worst_pattern / 4) % 4, worst_pattern / 16, sweep_held);
        env.check(sweep_worst <= LatencyTarget, $sformatf(
                  "four %0d-byte frames, %s, every pattern of 0 to 3 idle cycles: %0d of 64 patterns miss, cut-through latency up to %0d cycles (idle %0d %0d %0d) from last beat to last W beat, target %0d",
                  sizes[k],
                  kb,
                  sweep_over,
                  sweep_worst,
                  worst_pattern % 4,
                  (worst_pattern / 4) % 4,
                  worst_pattern / 16,
                  LatencyTarget
                  ));
      end
    end

    // random rounds, each exchange holds once
    for (int round = 0; round < 8; round++) begin
      OrderSequence others[$];
      int count = $urandom_range(6, 2);
      int frame_bytes = 4 * $urandom_range(528, 32);
      int skip = 4 * $urandom_range(2048, 1);
      int busy = $urandom_range(3, 1);
      int first = $urandom_range(6, 0);
      string label;
      for (int i = 0; i < busy; i++)
      add_sequence(env, lanes[(round+1+(first+2*i)%7)%8], LaneCut, $urandom_range(4, 1),
                   4 * $urandom_range(528, 32), others);
      label = $sformatf(
          "random round %0d, %0d %0d-byte frames %0d past the next offset, %0d other sequences",
          round,
          count,
          frame_bytes,
          skip,
          others.size()
      );
      own_round(env, lanes[round], count, frame_bytes, skip, at_random, others, label, 0, worst,
                over, cut, held_latency);
      env.check(worst <= LatencyTarget, $sformatf(
                "%s: %0d of %0d cut-through frames miss, latency up to %0d cycles from last beat to last W beat, target %0d",
                label,
                over,
                cut,
                worst,
                LatencyTarget
                ));
    end
    check_bursts(env, "latency behind a held first frame");
    env.check_counters();
  endtask

  // ---- Mixed traffic and completion order ------------------------------------------------------
  // One sequence of a lane, shaped by its kind. A gap removes the second
  // frame, an offset lane starts past the exchange's next offset, and a random
  // offset lane sends its offsets in reverse order.
  static task lane_sequence(Env env, Xchg x, int kind, int count, int frame_bytes,
                            ref Frame frames[$]);
    int skip = kind == LaneOffset ? 4 * $urandom_range(64, 1) : 0;
    if (kind == LaneGap && count < 3) count = 3;
    build_sequence(env, x, count, frame_bytes, skip, frames);
    if (kind == LaneGap) frames.delete(1);
    if (kind == LaneRandom && frames.size() > 1) begin
      longint offsets[$];
      foreach (frames[k]) offsets.push_back(frames[k].parameter_);
      foreach (frames[k]) frames[k].parameter_ = 32'(offsets[frames.size()-1-k]);
    end
  endtask

  // Logins of the lanes: normal, random offset, continuously increasing SEQ_CNT
  static task mix_logins(Env env, ref Login logins[$]);
    Login one;
    env.install(1, 24'h6B0001, env.param(.edtov(LongTov)), one);
    logins.push_back(one);
    env.install(2, 24'h6B0002, env.param(.random(1), .edtov(LongTov)), one);
    logins.push_back(one);
    env.install(3, 24'h6B0003, env.param(.ci(1), .edtov(LongTov)), one);
    logins.push_back(one);
    env.install(4, 24'h6B0004, env.param(.edtov(LongTov)), one);
    logins.push_back(one);
    env.install(5, 24'h6B0005, env.param(.rx_size(1024), .edtov(LongTov)), one);
    logins.push_back(one);
  endtask

  // Buffers of 4 KB to 64 KB pages, from an offset into the first page when
  // unaligned is set
  static task open_mix_lane(Env env, Login logins[$], int kind, int policy, bit [15:0] ox_id,
                            output Xchg x, input bit unaligned = 0);
    Login l = kind == LaneRandom ? logins[1] : kind == LaneCountCi ? logins[2] :
        kind == LaneCut ? logins[3] : logins[0];
    int shift = unaligned ? $urandom_range(16, 12) : 16;
    open_lane(env, l, ox_id, policy, kind != LaneRing, x, 1 << 20, shift,
              unaligned ? $urandom_range(255, 1) : 0);
  endtask

  // Frames of several sequences merged, each sequence in its own order.
  // Round robin takes one frame of each sequence in turn, otherwise the next
  // sequence is drawn at random.
  static function void merge(OrderSequence sequences[$], ref Frame merged[$],
                             input bit round_robin);
    int left = 0;
    int turn = 0;
    int taken[$];
    foreach (sequences[i]) begin
      left += sequences[i].frames.size();
      taken.push_back(0);
    end
    while (left > 0) begin
      int pick;
      if (round_robin) begin
        while (taken[turn%sequences.size()] == sequences[turn%sequences.size()].frames.size())
        turn++;
        pick = turn % sequences.size();
        turn++;
      end else begin
        do
        pick = $urandom_range(sequences.size() - 1);
        while (taken[pick] == sequences[pick].frames.size());
      end
      merged.push_back(sequences[pick].frames[taken[pick]]);
      taken[pick]++;
      left--;
    end
  endfunction

  // A new sequence of the lane, kept in the list
  static task add_sequence(Env env, Xchg x, int kind, int count, int frame_bytes,
                           ref OrderSequence sequences[$]);
    OrderSequence one = new();
    lane_sequence(env, x, kind, count, frame_bytes, one.frames);
    sequences.push_back(one);
  endtask

  static function void count_verdicts(Frame frames[$], ref int held, ref int cut, ref int ring,
                                      ref int dropped);
    foreach (frames[i]) begin
      if (frames[i].drop != REF_ACCEPT) dropped++;
      else if (frames[i].dest == REF_DEST_RING) ring++;
      else if (frames[i].cut_through != 0) cut++;
      else held++;
    end
  endfunction

  // Directed mix over six exchanges: held first frames, a Process gap, a
  // Discard Sequence gap, a Discard Exchange delivery held behind an older
  // sequence, reversed random offsets and a ring exchange, merged frame by
  // frame with cut-through sequences. The scoreboard matches every entry and
  // its data, and the flags are checked here from the rules.
  static task completions(Env env);
    Login logins[$];
    Xchg p;
    Xchg s;
    Xchg e;
    Xchg r;
    Xchg u;
    Xchg q;
    Xchg f;
    Xchg lanes[$];
    OrderSequence seqs[$];
    OrderSequence one;
    Frame e_first[$];
    Frame e_second[$];
    Frame merged[$];
    int held = 0;
    int cut = 0;
    int ring = 0;
    int dropped = 0;
    env.start();
    env.mem.b_latency_min = 2;
    env.mem.b_latency_max = 128;
    mix_logins(env, logins);
    open_mix_lane(env, logins, LaneOffset, POLICY_PROCESS, 16'h0400, p);
    open_mix_lane(env, logins, LaneGap, POLICY_DISCARD_SEQ, 16'h0401, s);
    open_mix_lane(env, logins, LaneOffset, POLICY_DISCARD_EXCH, 16'h0402, e);
    open_mix_lane(env, logins, LaneRandom, POLICY_PROCESS, 16'h0403, r);
    open_mix_lane(env, logins, LaneRing, POLICY_PROCESS, 16'h0404, u);
    open_mix_lane(env, logins, LaneCut, POLICY_PROCESS, 16'h0405, q);
    open_lane(env, logins[0], 16'h0406, POLICY_PROCESS, 1, f, 1 << 20, 12, 13);
    env.wait_quiet();

    // round 1: one sequence per exchange
    add_sequence(env, p, LaneOffset, 3, 1024, seqs);
    add_sequence(env, s, LaneGap, 4, 768, seqs);
    add_sequence(env, r, LaneRandom, 3, 512, seqs);
    add_sequence(env, u, LaneRing, 2, 1500, seqs);
    add_sequence(env, q, LaneCut, 3, env.max_payload, seqs);

    // unaligned: a held 1,000-byte frame at an odd offset, cut-through frames
    // that share its host beats and 4 KB pages, fill bytes on the last
    one = new();
    f.next_offset = 4096 - 13 - 500 + 3;
    env.send_sequence(f, 4 * 1000 + 1, 1000, one.frames, 1, 1, 0);
    one.frames[4].payload = new[4] (one.frames[4].payload);
    one.frames[4].flags[10:9] = 2'd3;
    seqs.push_back(one);

    // Discard Exchange: the second sequence starts while the first is open and
    // completes first, so its delivery is held behind the first
    lane_sequence(env, e, LaneCut, 3, 1024, e_first);
    lane_sequence(env, e, LaneCut, 2, 1024, e_second);
    one = new();
    one.frames.push_back(e_first[0]);
    foreach (e_second[i]) one.frames.push_back(e_second[i]);
    one.frames.push_back(e_first[1]);
    one.frames.push_back(e_first[2]);
    seqs.push_back(one);
    merge(seqs, merged, 1'b1);

    // round 2: a Process gap, and the cut-through exchange again
    seqs.delete();
    add_sequence(env, p, LaneGap, 4, 1024, seqs);
    add_sequence(env, s, LaneCut, 3, 768, seqs);
    add_sequence(env, q, LaneCut, 4, 1024, seqs);
    add_sequence(env, u, LaneRing, 3, 256, seqs);
    merge(seqs, merged, 1'b1);

    foreach (merged[i]) env.send(merged[i]);
    env.wait_quiet();
    count_verdicts(merged, held, cut, ring, dropped);
    $display(
        "RESULT directed mix: %0d frames, %0d held, %0d cut-through, %0d to the ring, %0d dropped",
        merged.size(), held, cut, ring, dropped);
    env.check(held >= 6 && cut >= 10 && ring >= 5,
              "stimulus: the mix lacks held, cut-through or ring frames");

    // results by the rules of the specification, besides the scoreboard
    env.check(entries_of(env, `CFX_CPL_SEQ_DISCARDED, s) == 1, $sformatf(
              "Discard Sequence exchange: %0d SEQ_DISCARDED entries, expected 1 for its gap",
              entries_of(
                  env, `CFX_CPL_SEQ_DISCARDED, s
              )
              ));
    env.check(entries_of(env, `CFX_CPL_SEQ_DELIVERED, s) == 1, $sformatf(
              "Discard Sequence exchange: %0d SEQ_DELIVERED entries, expected 1",
              entries_of(
                  env, `CFX_CPL_SEQ_DELIVERED, s
              )
              ));
    env.check(entries_of(env, `CFX_CPL_SEQ_DELIVERED, e) == 2, $sformatf(
              "Discard Exchange exchange: %0d SEQ_DELIVERED entries, expected 2",
              entries_of(
                  env, `CFX_CPL_SEQ_DELIVERED, e
              )
              ));
    env.check(entries_of(env, `CFX_CPL_SEQ_DELIVERED, p) == 2, $sformatf(
              "Process exchange: %0d SEQ_DELIVERED entries, expected 2",
              entries_of(
                  env, `CFX_CPL_SEQ_DELIVERED, p
              )
              ));
    env.check(entries_of(env, `CFX_CPL_SEQ_DELIVERED, f) == 1, $sformatf(
              "unaligned exchange: %0d SEQ_DELIVERED entries, expected 1",
              entries_of(
                  env, `CFX_CPL_SEQ_DELIVERED, f
              )
              ));
    env.check(entries_of(env, `CFX_CPL_SEQ_DELIVERED, q) == 2 && entries_of(
              env, `CFX_CPL_SEQ_DELIVERED, r) == 1 && entries_of(env, `CFX_CPL_SEQ_DELIVERED, u
              ) == 2,
              "cut-through, random offset or ring exchange: SEQ_DELIVERED count differs from its sequences");
    check_discard_exch_order(env, e, e_first[0].seq_id, e_second[0].seq_id);
    summarize_entries(env, "directed mix");
    check_bursts(env, "directed mix");
    lanes.push_back(p);
    lanes.push_back(s);
    lanes.push_back(e);
    lanes.push_back(r);
    lanes.push_back(u);
    lanes.push_back(q);
    lanes.push_back(f);
    close_all(env, lanes);
    env.check_counters();
  endtask

  // Under Discard Exchange the later sequence is delivered after the earlier one
  static function void check_discard_exch_order(Env env, Xchg x, int first_id, int second_id);
    int first_at = -1;
    int second_at = -1;
    foreach (env.host.completions[i]) begin
      bit [255:0] entry = env.host.completions[i];
      if (entry[`CFX_CPL_TYPE] != `CFX_CPL_SEQ_DELIVERED || entry[`CFX_CPL_RX_ID] != x.rx_id)
        continue;
      if (entry[`CFX_CPL_SEQ_ID] == first_id) first_at = i;
      if (entry[`CFX_CPL_SEQ_ID] == second_id) second_at = i;
    end
    env.check(first_at >= 0 && second_at > first_at, $sformatf(
              "Discard Exchange: SEQ_DELIVERED of SEQ_ID %0d at entry %0d, of the held SEQ_ID %0d at entry %0d; the held one must follow",
              first_id,
              first_at,
              second_id,
              second_at
              ));
  endfunction

  static task close_all(Env env, Xchg lanes[$]);
    foreach (lanes[i]) env.close_exchange(lanes[i]);
    env.wait_quiet();
  endtask

  // Random mix on the fixed seed: lanes of every kind and policy, one or two
  // sequences per lane and round, merged at random
  // Lane of a frame, by its S_ID and OX_ID
  static function int lane_of(Xchg lanes[$], Frame f);
    foreach (lanes[i]) if (lanes[i].ox_id == f.ox_id && lanes[i].login.s_id == f.s_id) return i;
    return -1;
  endfunction

  static task completions_random(Env env);
    Login logins[$];
    Xchg lanes[$];
    int kinds[$];
    bit aborted[int];
    int errors = 0;
    int aborts = 0;
    int corrupted = 0;
    Frame merged[$];
    Frame all[$];
    int held = 0;
    int cut = 0;
    int ring = 0;
    int dropped = 0;
    int sizes[5];
    int backpressure = 0;
    bit stall_ring = $test$plusargs("order_cpl_stall");
    int ratios[5] = '{128, 256, 1000, 1536, 2112};
    bit traffic_done = 1'b0;
    int stalls = 0;
    // frame sizes in proportion to the build's largest payload
    foreach (ratios[i]) begin
      sizes[i] = 4 * ((ratios[i] * env.max_payload / 2112 + 3) / 4);
      if (sizes[i] < 32) sizes[i] = 32;
    end
    env.start(.cpl_log2(stall_ring ? 4 : 13));
    env.mem.b_latency_min = 2;
    env.mem.b_latency_max = 128;
    if ($value$plusargs("order_backpressure=%d", backpressure)) env.mem.backpressure(backpressure);
    mix_logins(env, logins);
    for (int i = 0; i < 12; i++) begin
      Xchg x;
      int  kind = i % 6;
      // lane 6 has a 1,024-byte RX_SIZE, so its longer frames are rejected
      if (i == 6) open_lane(env, logins[4], 16'h0500 + 16'(i), POLICY_PROCESS, 1, x);
      else
        open_mix_lane(env, logins, kind, (i / 6 + i) % 3, 16'h0500 + 16'(i), x, $urandom_range(1));
      lanes.push_back(x);
      kinds.push_back(kind);
    end
    env.wait_quiet();

    // software leaves a 16-entry completion ring unread for a while, again and again
    if (stall_ring)
      fork
        while (!traffic_done) begin
          repeat ($urandom_range(800, 200)) @(negedge env.ctrl.clk);
          env.host.cpl_pause = 1'b1;
          stalls++;
          repeat ($urandom_range(1500, 300)) @(negedge env.ctrl.clk);
          env.host.cpl_pause = 1'b0;
        end
      join_none
    for (int round = 0; round < 6; round++) begin
      OrderSequence seqs[$];
      merged.delete();
      foreach (lanes[i]) begin
        int sequences = kinds[i] == LaneCountCi ? 1 : $urandom_range(2, 1);
        if (aborted.exists(i)) continue;
        for (int k = 0; k < sequences; k++) begin
          int kind = kinds[i];
          // posted lanes mix their kind with plain and offset sequences
          if (kind != LaneRing && kind != LaneRandom && kind != LaneCountCi) begin
            int roll = $urandom_range(2);
            kind = roll == 0 ? LaneCut : roll == 1 ? LaneOffset : LaneGap;
          end
          add_sequence(env, lanes[i], kind, $urandom_range(4, 1), sizes[$urandom_range(4)], seqs);
        end
      end
      merge(seqs, merged, 1'b0);

      // a failed burst in one frame of ten, on a byte no other frame's beat
      // holds, a bad CRC in one of thirty, a wrong offset in one of forty
      foreach (merged[k]) begin
        int lane = lane_of(lanes, merged[k]);
        int roll = $urandom_range(119);
        if (roll < 4) begin
          merged[k].crc_good = 1'b0;
          corrupted++;
        end else if (roll < 7 && !merged[k].sof && kinds[lane] != LaneRandom) begin
          merged[k].parameter_ += 32;
          corrupted++;
        end
        if (kinds[lane] != LaneRing && $urandom_range(9) == 0) begin
          longint addr = host_address(
              lanes[lane], merged[k].parameter_ + merged[k].payload.size() / 2
          );
          env.mem.add_error(addr, addr, 1'b1);
          errors++;
        end
      end

      // now and then an ABTS among the frames of one exchange
      if (round >= 1 && $urandom_range(2) == 0) begin
        int lane = $urandom_range(lanes.size() - 1);
        int position = -1;
        foreach (merged[k]) if (position < 0 && lane_of(lanes, merged[k]) == lane) position = k;
        if (position >= 0) begin
          position += $urandom_range(merged.size() - position - 1);
          merged.insert(position + 1, TestLib::abts(env, lanes[lane]));
          aborted[lane] = 1'b1;
          aborts++;
        end
      end
      foreach (merged[i]) begin
        env.send(merged[i]);
        all.push_back(merged[i]);
      end
    end
    foreach (all[i]) env.wait_done(all[i], 400000);
    traffic_done = 1'b1;
    env.host.cpl_pause = 1'b0;
    env.wait_quiet(400000);
    env.mem.clear_errors();
    $display(
        "RESULT random mix: %0d failed bursts asked for, %0d sent, %0d exchanges aborted by ABTS, %0d frames with a bad CRC or offset, %0d completion ring stalls",
        errors, env.mem.write_errors_sent, aborts, corrupted, stalls);
    count_verdicts(all, held, cut, ring, dropped);
    $display(
        "RESULT random mix: %0d frames, %0d held, %0d cut-through, %0d to the ring, %0d dropped",
        all.size(), held, cut, ring, dropped);
    env.check(held >= 20 && cut >= 20 && ring >= 10,
              "stimulus: the mix lacks held, cut-through or ring frames");
    summarize_entries(env, "random mix");
    check_bursts(env, "random mix");
    close_all(env, lanes);
    env.check_counters();
  endtask

  // ---- Write errors of held and cut-through frames ----------------------------------------------
  static function void expect_flag(Env env, Xchg x, int kind, int seq_id, int flag, string what);
    int seen = MoreTests::write_error_of(env, kind, x.rx_id, seq_id);
    env.check(seen == flag, $sformatf(
              "%s: entry type %02h of SEQ_ID %0d has WRITE_ERROR %0d, expected %0d (-1: no entry)",
              what,
              kind,
              seq_id,
              seen,
              flag
              ));
  endfunction

  // Exchange A sends a held first frame and exchange B a cut-through sequence
  // behind it, then A ends its sequence. The failed burst is in A's held
  // frame or in B's second frame, and only that sequence reports it.
  static task error_two_exchanges(Env env, Login l, int policy, bit on_held, bit [15:0] ox_id);
    Xchg a;
    Xchg b;
    Frame fa[$];
    Frame fb[$];
    longint addr;
    string what = $sformatf(
        "%s, error on %s", policy_name(policy), on_held ? "the held frame" : "a cut-through frame"
    );
    open_lane(env, l, ox_id, policy, 1, a);
    open_lane(env, l, ox_id + 1, policy, 1, b);
    env.wait_quiet();
    build_sequence(env, a, 2, env.max_payload, 64, fa);
    build_sequence(env, b, 3, env.max_payload, 0, fb);
    addr = on_held ? host_address(a, fa[0].parameter_ + 1000) :
        host_address(b, fb[1].parameter_ + 700);
    env.mem.add_error(addr, addr, 1'b1);
    env.send(fa[0]);
    foreach (fb[i]) env.send(fb[i]);
    env.send(fa[1]);
    env.wait_quiet();
    env.mem.clear_errors();
    expect_held(env, fa[0], {what, ": A's first frame"});
    foreach (fb[i]) expect_cut(env, fb[i], $sformatf("%s: B's frame %0d", what, i + 1));
    expect_flag(env, a, `CFX_CPL_SEQ_DELIVERED, fa[0].seq_id, on_held, {what, ", exchange A"});
    expect_flag(env, b, `CFX_CPL_SEQ_DELIVERED, fb[0].seq_id, !on_held, {what, ", exchange B"});
    env.close_exchange(a);
    env.close_exchange(b);
  endtask

  // One exchange: sequence 1 is open when sequence 2 starts, so the first
  // frame of sequence 2 is held; sequence 1 goes on cutting through. Under
  // Discard Exchange sequence 2 completes first and its delivery is held.
  static task error_two_sequences(Env env, Login l, int policy, bit on_second, bit [15:0] ox_id);
    Xchg x;
    Frame first[$];
    Frame second[$];
    longint addr;
    string what = $sformatf(
        "%s, one exchange, error on sequence %0d", policy_name(policy), on_second ? 2 : 1
    );
    open_lane(env, l, ox_id, policy, 1, x);
    env.wait_quiet();
    build_sequence(env, x, 4, env.max_payload, 0, first);
    build_sequence(env, x, 2, env.max_payload, 0, second);
    addr = on_second ? host_address(x, second[0].parameter_ + 1500) :
        host_address(x, first[2].parameter_ + 100);
    env.mem.add_error(addr, addr, 1'b1);
    env.send(first[0]);
    env.send(first[1]);
    env.send(second[0]);
    env.send(first[2]);
    env.send(second[1]);
    env.send(first[3]);
    env.wait_quiet();
    env.mem.clear_errors();
    expect_held(env, second[0], {what, ": first frame of sequence 2"});
    expect_cut(env, first[2], {what, ": third frame of sequence 1"});
    expect_flag(env, x, `CFX_CPL_SEQ_DELIVERED, first[0].seq_id, !on_second, {what, ", sequence 1"
                });
    expect_flag(env, x, `CFX_CPL_SEQ_DELIVERED, second[0].seq_id, on_second, {what, ", sequence 2"
                });
    if (policy == POLICY_DISCARD_EXCH)
      check_discard_exch_order(env, x, first[0].seq_id, second[0].seq_id);
    env.close_exchange(x);
  endtask

  // Discard Sequence: the held first frame of A's sequence fails and a gap
  // then discards the sequence, so SEQ_DISCARDED carries the error while B's
  // cut-through sequence is delivered without it
  static task error_discarded(Env env, Login l, bit [15:0] ox_id);
    Xchg    a;
    Xchg    b;
    Frame   fa[$];
    Frame   fb[$];
    longint addr;
    string  what = "Discard Sequence, error on a held frame of a discarded sequence";
    open_lane(env, l, ox_id, POLICY_DISCARD_SEQ, 1, a);
    open_lane(env, l, ox_id + 1, POLICY_DISCARD_SEQ, 1, b);
    env.wait_quiet();
    build_sequence(env, a, 4, env.max_payload, 96, fa);
    build_sequence(env, b, 4, env.max_payload, 0, fb);
    addr = host_address(a, fa[0].parameter_ + 2000);
    env.mem.add_error(addr, addr, 1'b1);
    env.send(fa[0]);
    env.send(fb[0]);
    env.send(fb[1]);
    env.send(fa[2]);
    env.send(fb[2]);
    env.send(fa[3]);
    env.send(fb[3]);
    env.wait_quiet();
    env.mem.clear_errors();
    expect_held(env, fa[0], {what, ": A's first frame"});
    expect_flag(env, a, `CFX_CPL_SEQ_DISCARDED, fa[0].seq_id, 1, {what, ", exchange A"});
    expect_flag(env, b, `CFX_CPL_SEQ_DELIVERED, fb[0].seq_id, 0, {what, ", exchange B"});
    env.close_exchange(a);
    env.close_exchange(b);
  endtask

  // An ABTS of A follows its failed held frame while B cuts through, so
  // ABORTED carries the error that no result reported
  static task error_aborted(Env env, Login l, bit [15:0] ox_id);
    Xchg    a;
    Xchg    b;
    Frame   fa[$];
    Frame   fb[$];
    Frame   abts;
    longint addr;
    string  what = "Process, error on a held frame, then ABTS";
    open_lane(env, l, ox_id, POLICY_PROCESS, 1, a);
    open_lane(env, l, ox_id + 1, POLICY_PROCESS, 1, b);
    env.wait_quiet();
    build_sequence(env, a, 3, env.max_payload, 64, fa);
    build_sequence(env, b, 4, env.max_payload, 0, fb);
    addr = host_address(a, fa[0].parameter_ + 300);
    env.mem.add_error(addr, addr, 1'b1);
    abts = TestLib::abts(env, a);
    env.send(fa[0]);
    env.send(abts);
    foreach (fb[i]) env.send(fb[i]);
    env.wait_quiet();
    env.mem.clear_errors();
    expect_held(env, fa[0], {what, ": A's first frame"});
    env.check(abts.drop == REF_ACCEPT, {what, ": stimulus: the model drops the ABTS"});
    expect_flag(env, a, `CFX_CPL_ABORTED, -1, 1, {what, ", exchange A"});
    expect_flag(env, b, `CFX_CPL_SEQ_DELIVERED, fb[0].seq_id, 0, {what, ", exchange B"});
    env.close_exchange(a);
    env.close_exchange(b);
  endtask

  static task write_error(Env env);
    Login l;
    bit [15:0] ox_id = 16'h0600;
    env.start();
    env.mem.b_latency_min = 2;
    env.mem.b_latency_max = 64;
    env.install(1, 24'h6C0001, env.param(.edtov(LongTov)), l);
    for (int policy = 0; policy < 3; policy++) begin
      error_two_exchanges(env, l, policy, 1'b1, ox_id);
      error_two_exchanges(env, l, policy, 1'b0, ox_id + 2);
      ox_id += 4;
    end
    error_two_sequences(env, l, POLICY_PROCESS, 1'b1, ox_id++);
    error_two_sequences(env, l, POLICY_PROCESS, 1'b0, ox_id++);
    error_two_sequences(env, l, POLICY_DISCARD_EXCH, 1'b1, ox_id++);
    error_two_sequences(env, l, POLICY_DISCARD_EXCH, 1'b0, ox_id++);
    error_discarded(env, l, ox_id);
    error_aborted(env, l, ox_id + 2);
    env.wait_quiet();
    check_bursts(env, "write errors");
    env.check_counters();
  endtask

  // ---- Close, abort and termination of an exchange with a held frame ---------------------------
  // The stop is issued delay cycles after the last beat of A's held frame,
  // the first of a three-frame sequence. A command entry is queued while
  // command reads are held and its read is released then; a re-login has its
  // registers written ahead and its GO written then. An ABTS follows the held
  // frame on the link. B's cut-through frames are written behind A's frame.
  // The stop entry must follow every accepted byte of A and no byte of A may
  // be written after it.
  static task stop_after_end(Env env, int stop, int delay, int slot, bit [15:0] ox_id);
    Login la;
    Login lb;
    Xchg a;
    Xchg b;
    Frame fa[$];
    Frame fb[$];
    Frame abts;
    longint none[$];
    longint issued;
    longint at;
    longint last;
    longint started;
    bit [31:0] rdata;
    bit slverr;
    bit ok;
    bit [31:0] status;
    int expected;
    int late;
    string label = stop == StopAbts ? "ABTS of A right behind its held frame" : $sformatf(
        "%s of A %0d cycles after its held frame's last beat", stop_name(stop), delay
    );
    env.install(slot, 24'h6D0000 + 24'(slot), env.param(.edtov(LongTov)), la);
    env.install(slot + 1, 24'h6D0000 + 24'(slot + 1), env.param(.edtov(LongTov)), lb);
    open_lane(env, la, ox_id, POLICY_PROCESS, 1, a);
    open_lane(env, lb, ox_id + 1, POLICY_PROCESS, 1, b);
    env.wait_quiet();
    build_sequence(env, a, 3, env.max_payload, 64, fa);
    build_sequence(env, b, 6, env.max_payload, 0, fb);
    if (stop == StopRelogin) begin
      env.host.polling = 1'b0;
      repeat (40) @(negedge env.ctrl.clk);
      env.reg_write(`CFX_REG_LOGIN_S_ID, 32'h0);
      env.reg_write(`CFX_REG_LOGIN_PARAM_LO, 32'h0);
      env.reg_write(`CFX_REG_LOGIN_PARAM_HI, 32'h0);
    end
    env.send(fa[0]);
    if (stop == StopAbts) begin
      abts = TestLib::abts(env, a);
      env.send(abts);
    end
    foreach (fb[i]) env.send(fb[i]);

    // the model takes the stop after A's frame
    env.wait_modeled(fa[0]);
    if (stop == StopClose || stop == StopAbortCommand) begin
      int reads = env.mem.reads;
      env.mem.r_hold_id[0] = 1'b1;
      env.host.submit(stop == StopClose ? `CFX_CMD_CLOSE_EXCHANGE : `CFX_CMD_ABORT_EXCHANGE,
                      a.rx_id, env.tag_next++, 0, 0, 0, 0, none);
      while (env.mem.reads == reads && !fa[0].done) @(negedge env.ctrl.clk);
    end
    if (stop == StopRelogin) expected = ref_dpi_login_command(`CFX_LOGIN_OP_RELOGIN, la.slot, 0, 0);
    env.wait_done(fa[0]);
    repeat (delay) @(negedge env.ctrl.clk);
    issued = TbStats::cycle;
    case (stop)
      StopClose, StopAbortCommand: env.mem.r_hold_id.delete(0);
      StopRelogin: begin
        env.apb.access(1'b1, `CFX_REG_LOGIN_CMD,
                       (32'h1 << `CFX_LOGIN_CMD_GO) | (32'(la.slot) << 16) | `CFX_LOGIN_OP_RELOGIN,
                       rdata, slverr, ok);
        started = TbStats::cycle;
        do begin
          env.reg_read(`CFX_REG_LOGIN_STATUS, status);
          if (TbStats::cycle - started > 50000) env.fatal({label, ": login command never done"});
        end while (status[`CFX_LOGIN_STATUS_BUSY] || !status[`CFX_LOGIN_STATUS_DONE]);
        env.check(
            int'(status[`CFX_LOGIN_STATUS_ERROR]) == expected, $sformatf(
            "%s: login error %0d, expected %0d", label, status[`CFX_LOGIN_STATUS_ERROR], expected));
        env.host.polling = 1'b1;
      end
      default: ;
    endcase
    PlaceTests::wait_returned(env, a, PlaceTests::HoldLimit, label, at);
    env.wait_quiet();
    expect_held(env, fa[0], {label, ": A's first frame"});
    foreach (fb[i]) expect_cut(env, fb[i], $sformatf("%s: B's frame %0d", label, i + 1));
    late = tb_sb_returned_writes(a.exch, last);
    $display(
        "RESULT %s: stop issued %0d cycles after A's last beat, B's last beat %0d cycles after it, the entry handing A's buffer back %0d cycles after it, %0d strobed W beats into that buffer later",
        label, issued - fa[0].last_cycle, fb[5].last_cycle - fa[0].last_cycle,
        at - fa[0].last_cycle, late);
    env.check(entries_of(env, `CFX_CPL_SEQ_DELIVERED, b) == 1, $sformatf(
              "%s: exchange B has %0d SEQ_DELIVERED entries, expected 1",
              label,
              entries_of(
                  env, `CFX_CPL_SEQ_DELIVERED, b
              )
              ));
    if (stop != StopClose) env.close_exchange(a);
    env.close_exchange(b);
    release_logins(env, la, lb);
  endtask

  // A's held frame stops in its window, after B's cut-through frames, and
  // the stop arrives there; the frame is then dropped at its end pass
  static task stop_in_window(Env env, int stop, int slot, bit [15:0] ox_id);
    Login   la;
    Login   lb;
    Xchg    a;
    Xchg    b;
    Frame   fa                                                                   [$];
    Frame   fb                                                                   [$];
    int     code;
    longint started;
    longint at;
    string  label = {stop_name(stop), " of A with its held frame in its window"};
    env.install(slot, 24'h6D0000 + 24'(slot), env.param(.edtov(LongTov)), la);
    env.install(slot + 1, 24'h6D0000 + 24'(slot + 1), env.param(.edtov(LongTov)), lb);
    open_lane(env, la, ox_id, POLICY_PROCESS, 1, a);
    open_lane(env, lb, ox_id + 1, POLICY_PROCESS, 1, b);
    env.wait_quiet();
    build_sequence(env, a, 2, env.max_payload, 64, fa);
    build_sequence(env, b, 6, env.max_payload, 0, fb);
    fa[0].stall_after = env.max_payload / 64;
    for (int i = 0; i < 3; i++) env.send(fb[i]);
    env.send(fa[0]);
    for (int i = 3; i < 6; i++) env.send(fb[i]);
    started = TbStats::cycle;
    while (!fa[0].stalled) begin
      @(negedge env.ctrl.clk);
      if (TbStats::cycle - started > 20000) env.fatal({label, ": the held frame never stalled"});
    end
    case (stop)
      StopClose: env.exchange_command(`CFX_CMD_CLOSE_EXCHANGE, a, code, 0);
      StopAbortCommand: env.exchange_command(`CFX_CMD_ABORT_EXCHANGE, a, code, 0);
      default: env.login_command(`CFX_LOGIN_OP_RELOGIN, la.slot, 24'h0, 0, code);
    endcase
    PlaceTests::wait_returned(env, a, PlaceTests::HoldLimit, label, at);
    repeat (16) @(negedge env.ctrl.clk);
    fa[0].resume = 1'b1;
    env.wait_quiet();
    env.check(fa[0].drop != REF_ACCEPT, {label, ": stimulus: the model accepts A's frame"});
    foreach (fb[i]) expect_cut(env, fb[i], $sformatf("%s: B's frame %0d", label, i + 1));
    $display("RESULT %s: entry at %0d, A's frame dropped (reason %0d) at its last beat %0d", label,
             at, fa[0].drop, fa[0].last_cycle);
    if (stop != StopClose) env.close_exchange(a);
    env.close_exchange(b);
    release_logins(env, la, lb);
  endtask

  // The two logins of a case leave their slots for the next case
  static task release_logins(Env env, Login la, Login lb);
    int code;
    env.wait_quiet();
    env.login_command(`CFX_LOGIN_OP_REMOVE, la.slot, 24'h0, 0, code);
    env.login_command(`CFX_LOGIN_OP_REMOVE, lb.slot, 24'h0, 0, code);
  endtask

  static task stop_held(Env env);
    // The first stop comes 8 cycles after the last beat, so that the held
    // frame's end pass is ahead of it also when the verdict takes a few cycles.
    int delays[5] = '{8, 16, 40, 100, 200};
    int slot = 10;
    bit [15:0] ox_id = 16'h0700;
    env.start();
    env.mem.b_latency_min = 2;
    env.mem.b_latency_max = 64;
    for (int stop = StopClose; stop <= StopRelogin; stop++) begin
      foreach (delays[i]) begin
        if (stop == StopAbts && i != 0) continue;
        stop_after_end(env, stop, delays[i], slot, ox_id);
        ox_id += 2;
      end
    end
    for (int stop = StopClose; stop <= StopRelogin; stop++) begin
      if (stop == StopAbts) continue;
      stop_in_window(env, stop, slot, ox_id);
      ox_id += 2;
    end
    check_bursts(env, "stops");
    env.check_counters();
  endtask

  // ---- Long stream behind a held frame ---------------------------------------------------------
  // One held frame of A, then count cut-through frames of B in sequences of
  // per_sequence frames, back to back. Held frames of other exchanges are
  // mixed in every held_every frames when held_every is positive. The
  // latency of every cut-through frame is kept in latency.
  static task stream(Env env, Xchg a, Xchg b, Xchg others[$], int count, int per_sequence,
                     int held_every, string label, output real rate, output longint latency,
                     input int frame_bytes = 0);
    Frame all[$];
    Frame frames[$];
    Frame one[$];
    int sent = 0;
    int held = 0;
    int next_other = 0;
    longint started = TbStats::cycle;
    if (frame_bytes == 0) frame_bytes = env.max_payload;
    build_sequence(env, a, 1, env.max_payload, 64, one);
    all.push_back(one[0]);
    while (sent < count) begin
      int n = count - sent < per_sequence ? count - sent : per_sequence;
      build_sequence(env, b, n, frame_bytes, 0, frames);
      foreach (frames[i]) begin
        all.push_back(frames[i]);
        sent++;
        if (held_every > 0 && sent % held_every == 0) begin
          Xchg o = others[next_other%others.size()];
          next_other++;
          build_sequence(env, o, 1, env.max_payload, o.login.random_offset() ? 0 : 64, one);
          all.push_back(one[0]);
        end
      end
    end
    TbStats::clear_latency();
    TbStats::rx_offered = 0;
    TbStats::rx_taken   = 0;
    TbStats::rx_window  = 1'b1;
    foreach (all[i]) env.send(all[i]);
    env.wait_done(all[all.size()-1], 2000000);
    TbStats::rx_window = 1'b0;
    rate = TbStats::rx_offered == 0 ? 0.0 : real'(TbStats::rx_taken) / real'(TbStats::rx_offered);
    env.wait_quiet(400000);
    latency = TbStats::latency_max;
    foreach (all[i]) begin
      if (all[i].cut_through == 0) held++;
      env.check(all[i].drop == REF_ACCEPT, $sformatf(
                "%s: stimulus: the model drops frame %0d (%s)", label, i, all[i].describe()));
    end
    expect_held(env, all[0], {label, ": A's frame"});
    env.check(TbStats::latency_count == all.size() - held, $sformatf(
              "%s: the last W beat of %0d of %0d cut-through frames was measured",
              label,
              TbStats::latency_count,
              all.size() - held
              ));
    $display(
        "RESULT %s: %0d frames (%0d held), receive rate %0.4f, s_rx_ready low %0d of %0d cycles, cut-through latency at most %0d cycles (mean %0.1f), held at most %0d, %0d cycles in all",
        label, all.size(), held, rate, TbStats::rx_offered - TbStats::rx_taken,
        TbStats::rx_offered, TbStats::latency_max,
        TbStats::latency_count ? real'(TbStats::latency_sum) / TbStats::latency_count : 0.0,
        TbStats::latency_held_max, TbStats::cycle - started);
  endtask

  static task stream_setup(Env env, ref Xchg lanes[$]);
    Login la;
    Login lb;
    Login lr;
    Xchg  x;
    env.start(.cpl_log2(12));
    TbStats::watchdog = TbStats::cycle + 64'd1_500_000;
    env.mac.keep_history = 1'b0;
    env.mem.b_latency_min = 100;
    env.mem.b_latency_max = 100;
    env.install(1, 24'h6E0001, env.param(.edtov(LongTov)), la);
    env.install(2, 24'h6E0002, env.param(.edtov(LongTov)), lb);
    env.install(3, 24'h6E0003, env.param(.random(1), .edtov(LongTov)), lr);
    open_lane(env, la, 16'h0800, POLICY_PROCESS, 1, x);
    lanes.push_back(x);
    open_lane(env, lb, 16'h0801, POLICY_PROCESS, 1, x, 4 << 20);
    lanes.push_back(x);
    open_lane(env, lr, 16'h0802, POLICY_PROCESS, 1, x);
    lanes.push_back(x);
    open_lane(env, la, 16'h0803, POLICY_DISCARD_SEQ, 1, x);
    lanes.push_back(x);
    env.wait_quiet();
  endtask

  // Streams that keep the full rate and one that fills the payload buffer
  static task stream_held(Env env);
    Xchg    lanes[$];
    Xchg    others[$];
    real    rate;
    longint latency;
    stream_setup(env, lanes);
    others.push_back(lanes[2]);
    others.push_back(lanes[3]);

    // The held frame's W beats and one entry per 60 frames fit the W channel
    // beside 240 frames, so the stream must keep the full rate
    stream(env, lanes[0], lanes[1], others, 240, 60, 0,
           "240 frames behind one held frame, write responses after 100 cycles", rate, latency);
    env.check(TbStats::rx_taken == TbStats::rx_offered, $sformatf(
              "240 cut-through %0d-byte frames behind one held frame: receive rate %0.4f, s_rx_ready low %0d of %0d cycles, target one transfer per cycle",
              env.max_payload,
              rate,
              TbStats::rx_offered - TbStats::rx_taken,
              TbStats::rx_offered
              ));

    // The W channel at half rate fills the payload buffer
    env.mem.w_ready_percent = 50;
    stream(env, lanes[0], lanes[1], others, 200, 50, 0,
           "200 frames behind one held frame, WREADY half the time", rate, latency);

    // A held frame of another exchange every 8 frames, W channel at full rate
    env.mem.w_ready_percent = 100;
    stream(env, lanes[0], lanes[1], others, 160, 40, 8, "160 frames with a held frame every 8",
           rate, latency);
    env.check(TbStats::rx_taken == TbStats::rx_offered, $sformatf(
              "160 cut-through %0d-byte frames with a held frame every 8: receive rate %0.4f, s_rx_ready low %0d of %0d cycles, target one transfer per cycle",
              env.max_payload,
              rate,
              TbStats::rx_offered - TbStats::rx_taken,
              TbStats::rx_offered
              ));
    // 128-byte frames, one burst each, with responses after 250 cycles would
    // keep about 50 bursts in flight, so the engine must hold to 32
    env.mem.b_latency_min = 250;
    env.mem.b_latency_max = 250;
    stream(env, lanes[0], lanes[1], others, 600, 100, 0,
           "600 128-byte frames behind one held frame, write responses after 250 cycles", rate,
           latency, 128);
    check_bursts(env, "stream behind held frames");
    close_all(env, lanes);
    env.check_counters();
  endtask

  // The latency target holds for every cut-through frame of a long stream,
  // also when the held frames ahead of it must be written in its spare cycles
  static task latency_stream(Env env);
    Xchg    lanes[$];
    Xchg    others[$];
    real    rate;
    longint latency;
    stream_setup(env, lanes);
    others.push_back(lanes[2]);
    others.push_back(lanes[3]);
    stream(env, lanes[0], lanes[1], others, 240, 60, 0, "240 frames behind one held frame", rate,
           latency);
    env.check(latency <= LatencyTarget, $sformatf(
              "240 cut-through 2112-byte frames behind one held frame: latency up to %0d cycles from last beat to last W beat, target %0d",
              latency,
              LatencyTarget
              ));
    stream(env, lanes[0], lanes[1], others, 160, 40, 8, "160 frames with a held frame every 8",
           rate, latency);
    env.check(latency <= LatencyTarget, $sformatf(
              "160 cut-through 2112-byte frames with a held frame every 8: latency up to %0d cycles from last beat to last W beat, target %0d",
              latency,
              LatencyTarget
              ));
    check_bursts(env, "latency over long streams");
    close_all(env, lanes);
    env.check_counters();
  endtask

  // ---- Unsolicited frames among held and cut-through frames ----------------------------------
  // Descriptor of one slot against the frame, from the layout of the
  // specification, and the payload bytes behind it
  static function void check_descriptor(Env env, Frame f, int slot, int rx_id, int frame_class,
                                        string what);
    longint base = UNS_BASE + 4096 * longint'(slot);
    bit [255:0] desc;
    bit [191:0] header;
    int wrong = 0;
    tb_mem_written_beat(base, desc);
    header = {
      f.r_ctl,
      f.d_id,
      f.cs_ctl,
      f.s_id,
      f.type_,
      f.f_ctl(),
      f.seq_id,
      f.df_ctl,
      f.seq_cnt,
      f.ox_id,
      f.rx_id,
      f.parameter_
    };
    for (int beat = 0; beat * 32 < f.payload.size(); beat++) begin
      bit [255:0] data;
      tb_mem_written_beat(base + 64 + 32 * beat, data);
      for (int i = 0; i < 32 && beat * 32 + i < f.payload.size(); i++)
      if (data[8*i+:8] != f.payload[beat*32+i]) wrong++;
    end
    env.check(
        desc[191:0] == header && desc[207:192] == 16'(f.payload.size()) &&
                  desc[223:208] == 16'(rx_id) && desc[234:224] == f.flags &&
                  desc[235] == f.sof && desc[239:236] == 4'd0 &&
                  desc[241:240] == 2'(frame_class) && desc[255] == 1'b1 && wrong == 0,
        $sformatf(
        "%s in slot %0d: descriptor length %0d RX_ID %04h flags %03h start %0d status %0d class %0d phase %0d, header %s, %0d payload bytes differ; expected length %0d RX_ID %04h class %0d (%s)",
        what,
        slot,
        desc[207:192],
        desc[223:208],
        desc[234:224],
        desc[235],
        desc[239:236],
        desc[241:240],
        desc[255],
        desc[191:0] == header ? "equal" : "differs",
        wrong,
        f.payload.size(),
        16'(rx_id),
        frame_class,
        f.describe()
        ));
  endfunction

  // Ring sequences of an exchange with no buffer, firmware frames and an ABTS
  // of no exchange, merged with held and cut-through data frames. Slots are
  // filled in the order the frames are accepted.
  static task ring_mix(Env env);
    Login la;
    Login lb;
    Xchg a;
    Xchg b;
    Xchg u;
    Xchg v;
    Xchg ghost;
    Xchg lanes[$];
    OrderSequence seqs[$];
    OrderSequence firmware;
    Frame merged[$];
    Frame ring[$];
    Frame u_last[$];
    bit [31:0] producer;
    int first_slot;
    int slot;
    env.start();
    env.mem.b_latency_min = 2;
    env.mem.b_latency_max = 100;
    env.install(1, 24'h6F0001, env.param(.edtov(LongTov)), la);
    env.install(2, 24'h6F0002, env.param(.random(1), .edtov(LongTov)), lb);
    open_lane(env, la, 16'h0900, POLICY_PROCESS, 1, a);
    open_lane(env, la, 16'h0901, POLICY_PROCESS, 1, b);
    open_lane(env, la, 16'h0902, POLICY_PROCESS, 0, u);
    open_lane(env, lb, 16'h0903, POLICY_DISCARD_SEQ, 0, v);
    ghost = new(la, 16'h09FF, POLICY_PROCESS);
    env.wait_quiet();
    for (int round = 0; round < 4; round++) begin
      OrderSequence last;
      seqs.delete();
      add_sequence(env, a, LaneOffset, 2, env.max_payload, seqs);
      add_sequence(env, b, LaneCut, 4, 1024, seqs);
      add_sequence(env, u, LaneRing, 3, 700 + 400 * round, seqs);
      last = seqs[seqs.size()-1];
      u_last.push_back(last.frames[last.frames.size()-1]);
      add_sequence(env, v, LaneRing, 2, 256, seqs);
      firmware = new();
      for (int i = 0; i < 3; i++)
      firmware.frames.push_back(
          env.firmware_frame(
          RCTL_ELS_REQUEST, TYPE_ELS, la.s_id, env.port_id, 52 + 100 * i + 16 * round));
      firmware.frames.push_back(TestLib::abts(env, ghost, 0));
      seqs.push_back(firmware);
      merge(seqs, merged, round % 2 == 0);
    end
    env.reg_read(`CFX_REG_UNS_PRODUCER, producer);
    first_slot = int'(producer);
    foreach (merged[i]) env.send(merged[i]);
    env.wait_quiet();

    // slots in acceptance order, each descriptor as the frame arrived
    slot = first_slot;
    foreach (merged[i]) begin
      Frame f = merged[i];
      if (f.dest != REF_DEST_RING || f.drop != REF_ACCEPT) continue;
      ring.push_back(f);
      env.check(f.ring_slot == slot, $sformatf(
                "ring frame %0d (%s): the model gives slot %0d, the order of acceptance %0d",
                ring.size(),
                f.describe(),
                f.ring_slot,
                slot
                ));
      if (f.r_ctl == RCTL_ELS_REQUEST)
        check_descriptor(env, f, slot, 16'hFFFF, 2, $sformatf("firmware frame %0d", i));
      else if (f.r_ctl == `CFX_RCTL_ABTS)
        check_descriptor(env, f, slot, 16'hFFFF, 1, $sformatf("ABTS of no exchange, frame %0d", i));
      else
        check_descriptor(env, f, slot, f.ox_id == u.ox_id ? u.rx_id : v.rx_id, 0, $sformatf(
                         "ring data frame %0d", i));
      slot = (slot + 1) % 256;
    end
    env.check(ring.size() == 4 * 9, $sformatf(
              "stimulus: %0d frames went to the ring, expected %0d", ring.size(), 4 * 9));

    // the ring exchange's deliveries name the slot of their last frame
    foreach (u_last[k]) begin
      int found = 0;
      foreach (env.host.completions[i]) begin
        bit [255:0] entry = env.host.completions[i];
        if (entry[`CFX_CPL_TYPE] != `CFX_CPL_SEQ_DELIVERED || entry[`CFX_CPL_RX_ID] != u.rx_id ||
            entry[`CFX_CPL_SEQ_ID] != u_last[k].seq_id)
          continue;
        found++;
        env.check(entry[`CFX_CPL_FLAG_RING] && entry[`CFX_CPL_SLOT] == 16'(u_last[k].ring_slot),
                  $sformatf(
                  "ring sequence SEQ_ID %0d: SEQ_DELIVERED has RING %0d and slot %0d, its last frame is in slot %0d",
                  u_last[k].seq_id,
                  entry[`CFX_CPL_FLAG_RING],
                  entry[`CFX_CPL_SLOT],
                  u_last[k].ring_slot
                  ));
      end
      env.check(
          found == 1, $sformatf(
          "ring sequence SEQ_ID %0d: %0d SEQ_DELIVERED entries, expected 1", u_last[k].seq_id, found
          ));
    end
    summarize_entries(env, "ring mix");
    check_bursts(env, "ring mix");
    lanes.push_back(a);
    lanes.push_back(b);
    lanes.push_back(u);
    lanes.push_back(v);
    close_all(env, lanes);
    env.check_counters();
  endtask

  // ---- A rejected cut-through frame over bytes of an accepted held frame -------------------------
  // Sequence 1 of one exchange expects its next frame at offset o. The first
  // frame of sequence 2 also starts at o, is held because sequence 1 is open,
  // and is accepted. The next frame of sequence 1 matches and cuts through at
  // o, but its CRC is bad. Its bytes may not stay over the accepted ones
  // (Interface Specification, section 10.2), whichever comes first on the link.
  static task overlap_case(Env env, Login l, int policy, bit held_first, bit [15:0] ox_id);
    Xchg x;
    Frame first[$];
    Frame second[$];
    Frame held;
    Frame rejected;
    Frame other[$];
    Xchg b;
    string what = $sformatf(
        "%s, %s",
        policy_name(
            policy
        ),
        held_first ? "held frame before the rejected one" : "rejected frame before the held one"
    );
    open_lane(env, l, ox_id, policy, 1, x);
    open_lane(env, l, ox_id + 1, policy, 1, b);
    env.wait_quiet();
    build_sequence(env, x, 3, 1024, 0, first);
    x.next_offset = first[1].parameter_;
    build_sequence(env, x, 2, 1024, 0, second);
    build_sequence(env, b, 3, env.max_payload, 0, other);
    held = second[0];
    rejected = first[1];
    rejected.crc_good = 1'b0;
    env.send(first[0]);
    if (held_first) begin
      env.send(held);
      env.send(rejected);
    end else begin
      env.send(rejected);
      env.send(held);
    end
    foreach (other[i]) env.send(other[i]);
    env.send(second[1]);
    env.wait_quiet();
    expect_held(env, held, {what, ": first frame of sequence 2"});
    env.check(rejected.drop == `CFX_DROP_CRC, $sformatf(
              "%s: stimulus: the model drops the CRC-bad frame for reason %0d", what, rejected.drop
              ));
    $display("RESULT %s: the first byte at offset %0d written %0d times", what, held.parameter_,
             tb_mem_writes(host_address(x, held.parameter_)));
    env.close_exchange(x);
    env.close_exchange(b);
  endtask

  // A short CRC-bad frame cuts through and the sequence then ends with a
  // shorter frame at the same offset. The bytes past the CRC-bad frame's
  // payload lie outside its expected range, so nothing writes them.
  static task short_rejected(Env env, Login l, bit [15:0] ox_id);
    Xchg   x;
    Frame  first;
    Frame  rejected;
    Frame  last;
    int    written = 0;
    string what = "CRC-bad 512-byte frame cut through, then a 256-byte end frame";
    open_lane(env, l, ox_id, POLICY_PROCESS, 1, x);
    env.wait_quiet();
    first = env.data(x, x.next_seq_id, 16'd0, 0, 1024, 0, 1);
    rejected = env.data(x, x.next_seq_id, 16'd1, 1024, 512, 0, 0);
    rejected.crc_good = 1'b0;
    last = env.data(x, x.next_seq_id, 16'd1, 1024, 256, 1, 0);
    x.next_seq_id++;
    env.send(first);
    env.send(rejected);
    env.send(last);
    env.wait_quiet();
    env.check(
        first.drop == REF_ACCEPT && rejected.drop == `CFX_DROP_CRC &&
                  last.drop == REF_ACCEPT && last.cut_through != 0,
        {what, ": stimulus: the model does not accept the first and last frames"});
    for (int offset = 1024 + 512; offset < 1024 + env.max_payload; offset++)
      if (tb_mem_writes(host_address(x, offset)) != 0) written++;
    env.check(written == 0, $sformatf(
              "%s: %0d bytes from offset 1536 to %0d, past the CRC-bad frame's payload, were written",
              what,
              written,
              1024 + env.max_payload - 1
              ));
    $display("RESULT %s: %0d bytes past its payload written", what, written);
    env.close_exchange(x);
  endtask

  // The first frame of sequence 2 is held while sequence 1 is open and
  // reaches shift bytes into the next frame of sequence 1, which is then held
  // because its range meets those accepted bytes, with one more frame behind
  // it. Both sequences are accepted, so every shared byte must hold the frame
  // that arrived later.
  static task overlap_accepted_case(Env env, Login l, int shift, bit [15:0] ox_id);
    Xchg x;
    Frame first[$];
    Frame second[$];
    Frame held;
    int wrong = 0;
    int shared = 0;
    string what = $sformatf("held frame of sequence 2 from %0d bytes into the next frame of sequence 1",
                            shift);
    open_lane(env, l, ox_id, POLICY_PROCESS, 1, x);
    env.wait_quiet();
    build_sequence(env, x, 3, env.max_payload, 0, first);
    x.next_offset = first[1].parameter_ + shift;
    build_sequence(env, x, 1, env.max_payload, 0, second);
    held = second[0];
    env.send(first[0]);
    env.wait_quiet();
    env.send(held);
    env.send(first[1]);
    env.send(first[2]);
    env.wait_quiet();
    expect_held(env, held, {what, ": first frame of sequence 2"});
    // a frame whose range meets the held frame's accepted bytes is held too
    for (int i = 1; i < 3; i++) begin
      longint start = first[i].parameter_;
      if (start < held.parameter_ + held.payload.size() && held.parameter_ < start + env.max_payload)
        expect_held(env, first[i], $sformatf("%s: frame %0d of sequence 1", what, i + 1));
      else expect_cut(env, first[i], $sformatf("%s: frame %0d of sequence 1", what, i + 1));
    end
    foreach (held.payload[k]) begin
      longint offset = held.parameter_ + k;
      int expected = int'(held.payload[k]);
      for (int i = 1; i < 3; i++) begin
        longint at = offset - first[i].parameter_;
        if (at >= 0 && at < first[i].payload.size()) begin
          expected = int'(first[i].payload[at]);
          shared++;
        end
      end
      if (tb_mem_host_read(host_address(x, offset)) != expected) wrong++;
    end
    env.check(shared > 0, {what, ": stimulus: no byte shared with a later frame"});
    env.check(wrong == 0, $sformatf(
              "%s: %0d of the held frame's %0d bytes do not hold the frame that arrived last",
              what, wrong, held.payload.size()));
    $display("RESULT %s: %0d bytes shared with later frames, %0d bytes not from the last frame",
             what, shared, wrong);
    env.close_exchange(x);
  endtask

  static task overlap(Env env);
    Login l;
    env.start();
    env.mem.b_latency_min = 2;
    env.mem.b_latency_max = 64;
    env.install(1, 24'h6F1001, env.param(.edtov(LongTov)), l);
    overlap_case(env, l, POLICY_PROCESS, 1'b1, 16'h0A00);
    overlap_case(env, l, POLICY_PROCESS, 1'b0, 16'h0A02);
    overlap_case(env, l, POLICY_DISCARD_SEQ, 1'b1, 16'h0A04);
    overlap_case(env, l, POLICY_DISCARD_EXCH, 1'b1, 16'h0A06);
    short_rejected(env, l, 16'h0A08);
    overlap_accepted_case(env, l, 0, 16'h0A0A);
    overlap_accepted_case(env, l, env.max_payload - 32, 16'h0A0C);
    overlap_accepted_case(env, l, 32 - env.max_payload, 16'h0A0E);
    check_bursts(env, "overlap");
    env.check_counters();
  endtask

  // ---- Dispatch -----------------------------------------------------------------------------
  static task run(Env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "order_latency_held_other": latency_held_other(env);
      "order_latency_held_two": latency_held_two(env);
      "order_latency_held_own": latency_held_own(env);
      "order_completions": completions(env);
      "order_completions_random": completions_random(env);
      "order_write_error": write_error(env);
      "order_stop_held": stop_held(env);
      "order_stream_held": stream_held(env);
      "order_latency_stream": latency_stream(env);
      "order_ring_mix": ring_mix(env);
      "order_overlap": overlap(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
