// ============================================================================
// cfx_tb_tests_park.svh : parked opening of a sequence, directed tests
// ============================================================================

// Sequences of the worked cases, continuously increasing SEQ_CNT: A (SEQ_ID 1,
// SEQ_CNT 0 to 3) opens the exchange and goes to the unsolicited ring, B (2, 4
// to 6) and C (3, 7 to 8) go to the posted buffer.
class ParkTests;
  static function string policy_name(int policy);
    case (policy)
      POLICY_DISCARD_EXCH: return "Discard Exchange";
      POLICY_DISCARD_SEQ:  return "Discard Sequence";
      default:             return "Process";
    endcase
  endfunction

  // ---- Stimulus ------------------------------------------------------------------------------
  // Opens the exchange with frame 0 of A and delivers the frames after it up
  // to frame 2
  static task open_a(Env env, Login l, bit [15:0] ox_id, int policy, output Xchg x,
                     output Frame a[$], input int delivered = 3);
    int result;
    a.delete();
    x = new(l, ox_id, policy);
    for (int i = 0; i < 4; i++) begin
      Frame f = env.data(x, 8'h01, 16'(i), 256 * i, 256, i == 3, i == 0, 0);
      f.flags[FL_FIRST_SEQ] = 1'b1;
      a.push_back(f);
    end
    TestLib::opener(env, x, a[0]);
    if (x.exch < 0) return;
    env.post_buffer(x, 65536, result);
    env.check(result == 0, $sformatf(
              "POST_BUFFER for OX_ID %04h failed with reason %0d", ox_id, result));
    for (int i = 1; i < delivered; i++)
      TestLib::expect_frame(env, a[i], 0, $sformatf("A, frame %0d", i));
  endtask

  // Frame of B (SEQ_ID 2) or C (SEQ_ID 3) at its SEQ_CNT
  static function Frame seq_frame(Env env, Xchg x, bit [7:0] seq_id, bit [15:0] cnt,
                                  bit end_seq = 0, bit sof = 0);
    int first = seq_id == 8'h02 ? 4 : 7;
    return env.data(x, seq_id, cnt, 4096 * seq_id + 256 * (int'(cnt) - first), 256, end_seq, sof);
  endfunction

  static function int drop_of(int policy, int process_drop, int discard_seq_drop,
                              int discard_exch_drop);
    case (policy)
      POLICY_DISCARD_EXCH: return discard_exch_drop;
      POLICY_DISCARD_SEQ:  return discard_seq_drop;
      default:             return process_drop;
    endcase
  endfunction

  // ---- Checks --------------------------------------------------------------------------------
  // Accepted frames against the access table, every frame against the limit of three
  static function void check_frames(Env env, Frame frames[$], string what);
    if (!TbStats::tracker_observed) begin
      env.error(
          "the sequence tracker monitor is not present in this build, context accesses cannot be counted");
      return;
    end
    foreach (frames[i]) begin
      int n = frames[i].number;
      TestLib::check_accesses(env, frames[i], what);
      if (n >= 0 && TbStats::context_total.exists(n))
        env.check(TbStats::context_total[n] <= 3, $sformatf(
                  "%s: frame %0d (drop %0d) made %0d context accesses (%s)",
                  what,
                  n,
                  frames[i].drop,
                  TbStats::context_total[n],
                  frames[i].describe()
                  ));
    end
  endfunction

  static function void check_class(Env env, Frame f, int frame_class, string what);
    env.check(f.frame_class == frame_class, $sformatf(
              "%s: model gives frame class %0d, test expects %0d (%s)",
              what,
              f.frame_class,
              frame_class,
              f.describe()
              ));
  endfunction

  // With no sequence open anywhere the wheel is empty, so no check is sent
  // in a full revolution (64 ticks) and a margin.
  static task check_wheel_empty(Env env, int tick, string what);
    bit [31:0] checks_before;
    bit [31:0] checks_after;
    env.wait_quiet();
    env.check(ref_dpi_open_sequences() == 0, $sformatf(
              "%s: the model still has %0d open sequences", what, ref_dpi_open_sequences()));
    env.reg_read(`CFX_REG_TIMER_CHECKS, checks_before);
    TestLib::wait_cycles(env, 72 * tick);
    env.reg_read(`CFX_REG_TIMER_CHECKS, checks_after);
    env.check(checks_after == checks_before, $sformatf(
              "%s: TIMER_CHECKS moved from %0d to %0d with no sequence open",
              what,
              checks_before,
              checks_after
              ));
  endtask

  // ---- Last frame of A lost ------------------------------------------------------------------
  static task park_last_lost(Env env);
    Login ci;
    Xchg x;
    Frame a[$];
    Frame checked[$];
    env.start();
    env.install(1, 24'h5A0001, env.param(.ci(1)), ci);
    for (int policy = 0; policy < 3; policy++) begin
      string name = policy_name(policy);
      Frame  b4;
      Frame  b5;
      Frame  b6;
      open_a(env, ci, 16'h2000 + 16'(policy), policy, x, a);
      b4 = seq_frame(env, x, 2, 4, 0, 1);
      b5 = seq_frame(env, x, 2, 5);
      b6 = seq_frame(env, x, 2, 6, 1);
      TestLib::expect_frame(env, b4, drop_of(policy, 0, 0, 12), {name, ", B frame 4 ends A"});
      TestLib::expect_frame(env, b5, drop_of(policy, 0, 0, 12), {name, ", B frame 5, parked"});
      TestLib::expect_frame(env, b6, drop_of(policy, 0, 0, 12), {name, ", B frame 6"});
      if (policy != POLICY_DISCARD_EXCH) begin
        check_class(env, b4, REF_FC_START_ENDS, {name, ", B frame 4"});
        check_class(env, b5, REF_FC_PARKED_MIDDLE, {name, ", B frame 5"});
        check_class(env, b6, REF_FC_CLOSE_SEQ, {name, ", B frame 6"});
      end
      TestLib::expect_frame(env, a[3], drop_of(policy, 10, 10, 12), {
                            name, ", frame 3 of A after B started"});
      env.wait_quiet();
      checked = '{b4, b5, b6, a[3]};
      check_frames(env, checked, {"last frame of A lost, ", name});
      env.check_counters();
      env.close_exchange(x);

      // B a single frame: it ends A, and nothing is parked
      open_a(env, ci, 16'h2010 + 16'(policy), policy, x, a);
      b4 = seq_frame(env, x, 2, 4, 1, 1);
      TestLib::expect_frame(env, b4, drop_of(policy, 0, 0, 12), {name, ", single-frame B"});
      if (policy != POLICY_DISCARD_EXCH) check_class(env, b4, REF_FC_START_ENDS, name);
      b5 = seq_frame(env, x, 3, 5, 0, 1);
      TestLib::expect_frame(env, b5, drop_of(policy, 0, 0, 12), {name, ", next sequence opens"});
      if (policy != POLICY_DISCARD_EXCH) check_class(env, b5, REF_FC_OPEN_SEQ, name);
      env.wait_quiet();
      checked = '{b4, b5};
      check_frames(env, checked, {"last frame of A lost, single-frame B, ", name});
      env.check_counters();
      env.close_exchange(x);
    end
  endtask

  // ---- Frames 3 and 4 lost -------------------------------------------------------------------
  static task park_boundary_lost(Env env);
    Login ci;
    Xchg x;
    Frame a[$];
    Frame checked[$];
    Frame b3;
    Frame b4;
    env.start();
    env.install(1, 24'h5A0002, env.param(.ci(1)), ci);
    for (int policy = 0; policy < 3; policy++) begin
      string name = policy_name(policy);
      int    losses;
      Frame  b5;
      Frame  b6;
      open_a(env, ci, 16'h2100 + 16'(policy), policy, x, a);
      losses = env.host.count_entries(`CFX_CPL_LOSS, x.rx_id);
      b5 = seq_frame(env, x, 2, 5);
      b6 = seq_frame(env, x, 2, 6, 1);
      TestLib::expect_frame(env, b5, drop_of(policy, 0, 12, 12), {
                            name, ", unflagged B frame 5 ends A"});
      TestLib::expect_frame(env, b6, drop_of(policy, 0, 12, 12), {name, ", B frame 6"});
      if (policy == POLICY_PROCESS) begin
        check_class(env, b5, REF_FC_START_ENDS, {name, ", B frame 5"});
        check_class(env, b6, REF_FC_PARKED_CLOSE, {name, ", B frame 6"});
      end
      env.wait_quiet();
      checked = '{b5, b6};
      check_frames(env, checked, {"frames 3 and 4 lost, ", name});
      losses = env.host.count_entries(`CFX_CPL_LOSS, x.rx_id) - losses;
      env.check(losses == (policy == POLICY_DISCARD_EXCH ? 1 : 2), $sformatf(
                "%s: %0d LOSS entries for the boundary", name, losses));
      env.check_counters();
      env.close_exchange(x);
    end

    // the range charged to a discarding sequence is still reported: frame 1
    // rejected, 3 to 5 lost, 5 the first frame of SEQ_ID 3
    begin
      Frame rejected;
      Frame dropped;
      Frame b6;
      Frame b7;
      int   losses;
      open_a(env, ci, 16'h2120, POLICY_DISCARD_SEQ, x, a, 1);
      losses = env.host.count_entries(`CFX_CPL_LOSS, x.rx_id);
      rejected = env.data(x, 1, 1, 256, 2200, 0, 0);
      rejected.flags[FL_FIRST_SEQ] = 1'b1;
      dropped = env.data(x, 1, 2, 512, 256, 0, 0);
      dropped.flags[FL_FIRST_SEQ] = 1'b1;
      b6 = env.data(x, 3, 6, 12288, 256);
      b7 = env.data(x, 3, 7, 12544, 256, 1);
      TestLib::expect_frame(env, rejected, 8, "A frame 1 too long");
      TestLib::expect_frame(env, dropped, 12, "A frame 2 of a discarding sequence");
      TestLib::expect_frame(env, b6, 12, "unflagged frame 6 ends the discarding A");
      TestLib::expect_frame(env, b7, 12, "frame 7 of the discarding sequence");
      env.wait_quiet();
      checked = '{rejected, dropped, b6, b7};
      check_frames(env, checked, "frames 3 and 4 lost, discarding A");
      losses = env.host.count_entries(`CFX_CPL_LOSS, x.rx_id) - losses;
      env.check(losses == 3, $sformatf("discarding A: %0d LOSS entries, expected 3", losses));
      env.check_counters();
      env.close_exchange(x);
    end

    // an unflagged start with no SEQ_CNT missing: both ranges empty
    open_a(env, ci, 16'h2110, POLICY_PROCESS, x, a);
    b3 = env.data(x, 2, 3, 8192, 256);
    b4 = env.data(x, 2, 4, 8448, 256, 1);
    TestLib::expect_frame(env, b3, 0, "unflagged start with no SEQ_CNT missing");
    TestLib::expect_frame(env, b4, 0, "its sequence ends");
    check_class(env, b3, REF_FC_START_ENDS, "unflagged start with no SEQ_CNT missing");
    check_class(env, b4, REF_FC_PARKED_CLOSE, "its sequence ends");
    env.wait_quiet();
    checked = '{b3, b4};
    check_frames(env, checked, "frames 3 and 4 lost, empty ranges");
    env.check_counters();
    env.close_exchange(x);
  endtask

  // ---- Timeout of a parked sequence ----------------------------------------------------------
  static task park_timeout(Env env);
    Login ci;
    Xchg x;
    Frame a[$];
    Frame checked[$];
    TestLib::timeout_start(env, 64);
    env.install(1, 24'h5A0003, env.param(.ci(1), .edtov(10)), ci);
    for (int variant = 0; variant < 4; variant++) begin
      int    policy = variant % 2 == 0 ? POLICY_PROCESS : POLICY_DISCARD_SEQ;
      bit    flagged = variant < 2;
      string name = {policy_name(policy), flagged ? ", flagged B" : ", unflagged B"};
      int    delivered;
      Frame  opener_frame;
      Frame  late;
      Frame  c7;
      Frame  c8;
      open_a(env, ci, 16'h2200 + 16'(variant), policy, x, a);
      delivered = env.host.count_entries(`CFX_CPL_SEQ_DELIVERED, x.rx_id);
      opener_frame = flagged ? seq_frame(env, x, 2, 4, 0, 1) : seq_frame(env, x, 2, 5);
      late = seq_frame(env, x, 2, flagged ? 5 : 6);
      TestLib::expect_frame(env, opener_frame, policy == POLICY_DISCARD_SEQ && !flagged ? 12 : 0, {
                            name, " ends A and is parked"});
      TestLib::wait_expired(env, x);
      env.wait_quiet();
      TestLib::expect_frame(env, late, 10, {name, ", late frame after the timeout"});
      c7 = seq_frame(env, x, 3, 7, 0, 1);
      c8 = seq_frame(env, x, 3, 8, 1);
      TestLib::expect_frame(env, c7, 0, {name, ", C opens"});
      TestLib::expect_frame(env, c8, 0, {name, ", C ends"});
      check_class(env, c7, REF_FC_OPEN_SEQ, {name, ", C frame 7"});
      env.wait_quiet();
      checked = '{opener_frame, late, c7, c8};
      check_frames(env, checked, {"parked timeout, ", name});
      delivered = env.host.count_entries(`CFX_CPL_SEQ_DELIVERED, x.rx_id) - delivered;
      env.check(delivered == (policy == POLICY_PROCESS ? 3 : 1), $sformatf(
                "%s: %0d SEQ_DELIVERED entries", name, delivered));
      env.check_counters();
      env.close_exchange(x);
    end
  endtask

  // ---- Discard Exchange with a held delivery -------------------------------------------------
  static task park_held(Env env);
    Login normal;
    Login ci;
    Xchg x;
    Frame a[$];
    Frame checked[$];
    Frame f;
    TestLib::timeout_start(env, 64);
    env.install(1, 24'h5A0004, env.param(.edtov(10)), normal);
    env.install(2, 24'h5A0014, env.param(.ci(1), .edtov(10)), ci);

    // normal mode: B completes behind A and is held until A times out
    for (int refused = 0; refused < 2; refused++) begin
      Frame older[$];
      Frame younger[$];
      int discarded;
      int delivered;
      TestLib::open_posted(env, normal, 16'h2300 + 16'(refused), POLICY_DISCARD_EXCH, 65536, x);
      env.wait_quiet();
      discarded = env.host.count_entries(`CFX_CPL_SEQ_DISCARDED, x.rx_id);
      delivered = env.host.count_entries(`CFX_CPL_SEQ_DELIVERED, x.rx_id);
      for (int i = 0; i < 3; i++)
      older.push_back(env.data(x, 1, 16'(i), 256 * i, 256, i == 2, i == 0));
      for (int i = 0; i < 2; i++)
      younger.push_back(env.data(x, 2, 16'(i), 4096 + 256 * i, 256, i == 1, i == 0));
      TestLib::expect_frame(env, older[0], 0, "A opens");
      TestLib::expect_frame(env, older[1], 0, "A continues");
      TestLib::expect_frame(env, younger[0], 0, "B opens beside A");
      TestLib::expect_frame(env, younger[1], 0, "B completes and is held");
      check_class(env, younger[0], REF_FC_OPEN_SEQ, "B opens beside A");
      check_class(env, younger[1], REF_FC_CLOSE_SEQ, "B completes");
      if (refused) begin
        f = env.data(x, 3, 0, 8192, 256, 1, 1);
        TestLib::expect_frame(env, f, 11, "C refused at the limit of two");
      end else begin
        TestLib::wait_expired(env, x);
      end
      env.wait_quiet();
      TestLib::expect_frame(env, older[2], 12, "last frame of A after the discard");
      env.wait_quiet();
      env.check(env.host.count_entries(`CFX_CPL_SEQ_DISCARDED, x.rx_id) == discarded + 2,
                "A and the held B are not both discarded");
      env.check(env.host.count_entries(`CFX_CPL_SEQ_DELIVERED, x.rx_id) == delivered,
                "a sequence was delivered after the opening command");
      checked = '{older[0], older[1], younger[0], younger[1], older[2]};
      check_frames(env, checked, "held delivery, normal mode");
      env.check_counters();
      env.close_exchange(x);
    end

    // continuously increasing mode: B's first frame discards the exchange
    open_a(env, ci, 16'h2310, POLICY_DISCARD_EXCH, x, a);
    f = seq_frame(env, x, 2, 4, 0, 1);
    TestLib::expect_frame(env, f, 12, "B frame 4 finds the gap");
    env.wait_quiet();
    checked = '{f};
    check_frames(env, checked, "held delivery, continuously increasing");
    env.check(ref_dpi_open_sequences() == 0, "the model keeps a sequence open");
    env.check_counters();
    env.close_exchange(x);
  endtask

  // ---- Close, abort and terminate of a parked sequence ---------------------------------------
  // Each ending releases the parked sequence: the login's count, the SSB and
  // the wheel are free again.
  static task park_close(Env env);
    Login two;
    Xchg x;
    Xchg y;
    Xchg z;
    Frame a[$];
    Frame checked[$];
    Frame frames[$];
    Frame f;
    int result;
    int code;
    TestLib::timeout_start(env, 16);
    env.install(1, 24'h5A0005, env.param(.ci(1), .concurrent(2), .edtov(200)), two);
    for (int ending = 0; ending < 5; ending++) begin
      int    policy = ending == 1 ? POLICY_DISCARD_SEQ : POLICY_PROCESS;
      string name;
      case (ending)
        0: name = "close, Process";
        1: name = "close, Discard Sequence, B discarding";
        2: name = "ABORT_EXCHANGE";
        3: name = "ABTS";
        default: name = "re-login";
      endcase
      open_a(env, two, 16'h2400 + 16'(ending), policy, x, a);
      f = ending == 1 ? seq_frame(env, x, 2, 5) : seq_frame(env, x, 2, 4, 0, 1);
      TestLib::expect_frame(env, f, ending == 1 ? 12 : 0, {name, ": B ends A and is parked"});
      env.wait_quiet();
      case (ending)
        0, 1: env.close_exchange(x);
        2: begin
          env.exchange_command(`CFX_CMD_ABORT_EXCHANGE, x, result);
          env.wait_quiet();
          env.close_exchange(x);
        end
        3: begin
          TestLib::expect_frame(env, TestLib::abts(env, x), 0, {name, " of the exchange"});
          env.wait_quiet();
          env.close_exchange(x);
        end
        default: begin
          env.login_command(`CFX_LOGIN_OP_RELOGIN, 1, 24'h0, 0, code);
          env.wait_quiet();
          env.close_exchange(x);
        end
      endcase
      checked = '{f};
      check_frames(env, checked, {"parked release, ", name});
      check_wheel_empty(env, 16, {"parked release, ", name});

      // both of the login's sequences are free again
      TestLib::open_posted(env, two, 16'h2410 + 16'(ending), POLICY_PROCESS, 65536, y);
      TestLib::open_posted(env, two, 16'h2420 + 16'(ending), POLICY_PROCESS, 65536, z);
      env.send_sequence(y, 1024, 512, frames, 1, 1, 0);
      TestLib::expect_frame(env, frames[0], 0, {name, ": first sequence of the login after it"});
      env.send_sequence(z, 1024, 512, frames, 1, 1, 0);
      TestLib::expect_frame(env, frames[0], 0, {name, ": second sequence of the login after it"});
      env.wait_quiet();
      env.check_counters();
      env.close_exchange(y);
      env.close_exchange(z);
    end
  endtask

  // ---- CRC-bad frame in the middle -----------------------------------------------------------
  static task park_crc(Env env);
    Login ci;
    Xchg x;
    Frame a[$];
    Frame checked[$];
    env.start();
    env.install(1, 24'h5A0006, env.param(.ci(1)), ci);
    for (int variant = 0; variant < 4; variant++) begin
      int    policy = variant % 2 == 0 ? POLICY_PROCESS : POLICY_DISCARD_SEQ;
      int    field = variant < 2 ? 99 : 1;
      string name = {policy_name(policy), field == 1 ? ", SEQ_CNT corrupt" : ", payload corrupt"};
      Frame  b4;
      Frame  bad;
      Frame  b6;
      open_a(env, ci, 16'h2500 + 16'(variant), policy, x, a);
      b4  = seq_frame(env, x, 2, 4, 0, 1);
      bad = TestLib::corrupt(seq_frame(env, x, 2, 5), field);
      b6  = seq_frame(env, x, 2, 6, 1);
      TestLib::expect_frame(env, b4, 0, {name, ", B frame 4 ends A"});
      TestLib::expect_frame(env, bad, 7, {name, ", B frame 5 with a bad CRC"});
      TestLib::expect_frame(env, b6, drop_of(policy, 0, 12, 12), {name, ", B frame 6"});
      if (policy == POLICY_PROCESS)
        check_class(env, b6, REF_FC_PARKED_CLOSE, {name, ", B frame 6"});
      env.wait_quiet();
      checked = '{b4, bad, b6};
      check_frames(env, checked, {"CRC-bad middle frame, ", name});
      env.check_counters();
      env.close_exchange(x);
    end
  endtask

  // ---- Second boundary loss while parked -----------------------------------------------------
  static task park_second_loss(Env env);
    Login ci;
    Xchg x;
    Frame a[$];
    Frame checked[$];
    env.start();
    env.install(1, 24'h5A0007, env.param(.ci(1)), ci);
    for (int variant = 0; variant < 4; variant++) begin
      int    policy = variant % 2 == 0 ? POLICY_PROCESS : POLICY_DISCARD_SEQ;
      bit    flagged = variant < 2;
      string name = {policy_name(policy), flagged ? ", flagged B" : ", unflagged B"};
      Frame  b;
      Frame  c7;
      Frame  c8;
      open_a(env, ci, 16'h2600 + 16'(variant), policy, x, a);
      b  = flagged ? seq_frame(env, x, 2, 4, 0, 1) : seq_frame(env, x, 2, 5);
      c7 = seq_frame(env, x, 3, 7, 0, 1);
      c8 = seq_frame(env, x, 3, 8, 1);
      TestLib::expect_frame(env, b, policy == POLICY_DISCARD_SEQ && !flagged ? 12 : 0, {
                            name, " ends A and is parked"});
      TestLib::expect_frame(env, c7, 0, {name, ", C frame 7 ends B"});
      TestLib::expect_frame(env, c8, 0, {name, ", C frame 8"});
      check_class(env, c7, REF_FC_START_ENDS_PARKED, {name, ", C frame 7"});
      check_class(env, c8, REF_FC_PARKED_CLOSE, {name, ", C frame 8"});
      env.wait_quiet();
      checked = '{b, c7, c8};
      check_frames(env, checked, {"second boundary loss, ", name});
      env.check_counters();
      env.close_exchange(x);
    end
  endtask

  // ---- Limits of a parked opening ------------------------------------------------------------
  // The sequence that the frame ends gives up its place in every limit, so
  // the opening is never refused.
  static task park_limit(Env env);
    Login one;
    Xchg x;
    Xchg filler;
    Frame a[$];
    Frame checked[$];
    Frame b4;
    Frame c7;
    Frame c8;
    env.start();
    env.install(1, 24'h5A0008, env.param(.ci(1), .concurrent(1), .per_exch(1)), one);

    // the login's CONCURRENT_SEQ and the exchange's limit, both one
    open_a(env, one, 16'h2700, POLICY_PROCESS, x, a);
    b4 = seq_frame(env, x, 2, 4, 0, 1);
    c7 = seq_frame(env, x, 3, 7, 0, 1);
    c8 = seq_frame(env, x, 3, 8, 1);
    TestLib::expect_frame(env, b4, 0, "B ends A at the limits");
    TestLib::expect_frame(env, c7, 0, "C ends parked B at the limits");
    TestLib::expect_frame(env, c8, 0, "C ends");
    env.wait_quiet();
    checked = '{b4, c7, c8};
    check_frames(env, checked, "limits of one");
    env.check_counters();
    env.close_exchange(x);

    // no free SSB
    open_a(env, one, 16'h2701, POLICY_PROCESS, x, a);
    TestLib::fill_sequences(env, 0, filler);
    b4 = seq_frame(env, x, 2, 4, 0, 1);
    c7 = seq_frame(env, x, 3, 7, 0, 1);
    c8 = seq_frame(env, x, 3, 8, 1);
    TestLib::expect_frame(env, b4, 0, "B ends A with no free SSB");
    TestLib::expect_frame(env, c7, 0, "C ends parked B with no free SSB");
    TestLib::expect_frame(env, c8, 0, "C ends");
    env.wait_quiet();
    checked = '{b4, c7, c8};
    check_frames(env, checked, "no free SSB");
    env.check_counters();
    env.close_exchange(x);
  endtask

  // ---- Dispatch ------------------------------------------------------------------------------
  static task run(Env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "park_last_lost": park_last_lost(env);
      "park_boundary_lost": park_boundary_lost(env);
      "park_timeout": park_timeout(env);
      "park_held": park_held(env);
      "park_close": park_close(env);
      "park_crc": park_crc(env);
      "park_second_loss": park_second_loss(env);
      "park_limit": park_limit(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
