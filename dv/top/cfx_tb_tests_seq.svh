// ============================================================================
// cfx_tb_tests_seq.svh : sequence tracker ordering and reporting tests
// ============================================================================

class SeqTests;
  // ---- Helpers ------------------------------------------------------------------------------
  static function Frame frame(Env env, Xchg x, int seq_id, int cnt, longint offset, int length,
                              bit end_seq, bit sof);
    return env.data(x, 8'(seq_id), 16'(cnt), offset, length, end_seq, sof);
  endfunction

  // Index in the host's list of the first entry of this type and RX_ID at or
  // after from (any SEQ_ID or reason when negative), or -1
  static function int find(Env env, int kind, int rx_id, int seq_id = -1, int reason = -1,
                           int from = 0);
    for (int i = from; i < env.host.completions.size(); i++) begin
      bit [255:0] e = env.host.completions[i];
      if (e[`CFX_CPL_TYPE] != kind || e[`CFX_CPL_RX_ID] != rx_id) continue;
      if (seq_id >= 0 && e[`CFX_CPL_SEQ_ID] != seq_id) continue;
      if (reason >= 0 && e[`CFX_CPL_REASON] != reason) continue;
      return i;
    end
    return -1;
  endfunction

  static function int count(Env env, int kind, int rx_id, int seq_id = -1, int from = 0);
    int total = 0;
    for (int i = from; i < env.host.completions.size(); i++) begin
      bit [255:0] e = env.host.completions[i];
      if (e[`CFX_CPL_TYPE] == kind && e[`CFX_CPL_RX_ID] == rx_id &&
          (seq_id < 0 || e[`CFX_CPL_SEQ_ID] == seq_id))
        total++;
    end
    return total;
  endfunction

  static task read_drop(Env env, int reason, output int value);
    bit [31:0] data;
    env.reg_read(12'(`CFX_REG_DROP_BASE + 4 * reason), data);
    value = int'(data);
  endtask

  static task read_rx_frames(Env env, output int value);
    bit [31:0] data;
    env.reg_read(`CFX_REG_RX_FRAMES, data);
    value = int'(data);
  endtask

  // Exchange opened by a command that keeps its sequence open, so it holds
  // one of the login's open sequences until release_held
  static task open_holding(Env env, Login l, bit [15:0] ox_id, output Xchg x);
    Frame f = env.command_frame(l, ox_id, POLICY_PROCESS, 16);
    f.flags[FL_END_SEQ] = 1'b0;
    x = new(l, ox_id, POLICY_PROCESS);
    TestLib::opener(env, x, f);
    x.next_seq_id = 8'h00;
    x.next_cnt = 16'h0001;
    env.wait_quiet(20000);
  endtask

  static task release_held(Env env, Xchg x);
    Frame f = env.data(x, 8'h00, x.next_cnt, 0, 16, 1, 0, 1, 0);
    TestLib::expect_frame(env, f, 0, "end frame of the sequence held open");
  endtask

  // ---- Discard Exchange order of a single-frame sequence ------------------------------------
  // Sequence B opens before A and completes, so it is delivered. C then opens
  // and completes in one frame while A is open, so C is younger than A and
  // waits for it: delivered right after A, or discarded when A is lost. With
  // the last-sequence flag on C the exchange ends at C, so A's later frames
  // are dropped and A ends by its timeout.
  static task single_order_case(Env env, Login l, bit [15:0] ox_id, bit c_last, bit a_completes);
    Xchg   x;
    Frame  c;
    int    a_index;
    int    c_index;
    string with_flag = "without";
    string a_fate = "lost";
    string what;
    if (c_last) with_flag = "with";
    if (a_completes) a_fate = "completing later";
    what = $sformatf("C %s the last-sequence flag, A %s", with_flag, a_fate);
    TestLib::open_posted(env, l, ox_id, POLICY_DISCARD_EXCH, 65536, x);
    env.wait_quiet(20000);

    TestLib::expect_frame(env, frame(env, x, 2, 0, 16'h1000, 96, 0, 1), 0, {what, ": B first"});
    TestLib::expect_frame(env, frame(env, x, 1, 0, 0, 96, 0, 1), 0, {what, ": A first"});
    TestLib::expect_frame(env, frame(env, x, 2, 1, 16'h1000 + 96, 96, 1, 0), 0, {what, ": B end"});
    c = frame(env, x, 3, 0, 16'h2000, 96, 1, 1);
    c.flags[FL_LAST_SEQ] = c_last;
    TestLib::expect_frame(env, c, 0, {what, ": C single frame"});
    env.wait_quiet(20000);
    env.check(count(env, `CFX_CPL_SEQ_DELIVERED, x.rx_id, 3) == 0, $sformatf(
              "%s: SEQ_DELIVERED of C (SEQ_ID 03) while the older A (SEQ_ID 01) is open", what));

    if (a_completes)
      TestLib::expect_frame(env, frame(env, x, 1, 1, 96, 96, 1, 0), c_last ? `CFX_DROP_DISCARD : 0,
                            {what, ": A end"});
    env.wait_quiet(20000);
    repeat (3000) @(negedge env.ctrl.clk);
    env.wait_quiet(20000);

    a_index = find(env, `CFX_CPL_SEQ_DELIVERED, x.rx_id, 1);
    c_index = find(env, `CFX_CPL_SEQ_DELIVERED, x.rx_id, 3);
    if (a_completes && !c_last) begin
      env.check(a_index >= 0, $sformatf("%s: A not delivered", what));
      env.check(
          c_index > a_index, $sformatf(
          "%s: C delivered at entry %0d, A at entry %0d; C must follow A", what, c_index, a_index));
    end else begin
      env.check(c_index < 0, $sformatf("%s: C delivered although A was lost", what));
      env.check(find(env, `CFX_CPL_SEQ_DISCARDED, x.rx_id, 3) >= 0, $sformatf(
                "%s: no SEQ_DISCARDED of C after A was lost", what));
    end
    env.close_exchange(x);
    env.wait_quiet(20000);
  endtask

  static task discard_exch_single_order(Env env);
    Login l;
    TestLib::timed_start(env);
    env.install(1, 24'h3F0101, env.param(.edtov(100)), l);
    single_order_case(env, l, 16'h4100, 1'b0, 1'b1);
    single_order_case(env, l, 16'h4101, 1'b1, 1'b1);
    single_order_case(env, l, 16'h4102, 1'b0, 1'b0);
    single_order_case(env, l, 16'h4103, 1'b1, 1'b0);
    env.check_counters();
  endtask

  // ---- Highest SEQ_CNT of ABORTED -------------------------------------------------------------
  // The scoreboard compares the whole entry with the model; the highest
  // SEQ_CNT is also checked against the value worked out from the frames.
  static task abort_checked(Env env, Xchg x, bit by_command, int seq_id, int first, int highest,
                            string what);
    int result;
    int index;
    if (by_command) begin
      env.exchange_command(`CFX_CMD_ABORT_EXCHANGE, x, result);
      env.check(result == 0, $sformatf("%s: ABORT_EXCHANGE failed with reason %0d", what, result));
    end else begin
      TestLib::expect_frame(env, TestLib::abts(env, x, 1'b0), 0, {what, ": ABTS by key"});
    end
    env.wait_quiet(20000);
    index = find(env, `CFX_CPL_ABORTED, x.rx_id);
    if (index < 0) begin
      env.error($sformatf("%s: no ABORTED entry", what));
    end else begin
      bit [255:0] e = env.host.completions[index];
      $display("RESULT aborted_highest_two_leading %s: SEQ_ID %02h first %04h last %04h", what,
               e[`CFX_CPL_SEQ_ID], e[`CFX_CPL_SEQ_CNT_FIRST], e[`CFX_CPL_SEQ_CNT_LAST]);
      env.check(
          e[`CFX_CPL_FLAG_SEQ_ID_VALID] && e[`CFX_CPL_SEQ_ID] == seq_id &&
                e[`CFX_CPL_SEQ_CNT_FIRST] == first && e[`CFX_CPL_SEQ_CNT_LAST] == highest,
          $sformatf(
          "%s: ABORTED gives SEQ_ID %02h first %04h last %04h, expected SEQ_ID %02h first %04h last %04h",
          what,
          e[`CFX_CPL_SEQ_ID],
          e[`CFX_CPL_SEQ_CNT_FIRST],
          e[`CFX_CPL_SEQ_CNT_LAST],
          seq_id,
          first,
          highest
          ));
    end
    env.close_exchange(x);
  endtask

  // Normal mode, Process: two sequences lead in turn. Sequence 1 reaches
  // SEQ_CNT 4 before sequence 2 ends at 2, so 4 is the highest counted.
  static task two_leading(Env env, Login l, bit [15:0] ox_id, bit by_command);
    Xchg   x;
    string what = "two leading sequences, ABTS";
    if (by_command) what = "two leading sequences, ABORT_EXCHANGE";
    TestLib::open_posted(env, l, ox_id, POLICY_PROCESS, 65536, x);
    env.wait_quiet(20000);
    for (int cnt = 0; cnt < 4; cnt++)
      TestLib::expect_frame(env, frame(env, x, 1, cnt, 64 * cnt, 64, 0, cnt == 0), 0, $sformatf(
                            "%s: sequence 1 SEQ_CNT %0d", what, cnt));
    for (int cnt = 0; cnt < 2; cnt++)
      TestLib::expect_frame(env, frame(env, x, 2, cnt, 16'h4000 + 64 * cnt, 64, 0, cnt == 0), 0,
                            $sformatf("%s: sequence 2 SEQ_CNT %0d", what, cnt));
    TestLib::expect_frame(env, frame(env, x, 1, 4, 256, 64, 1, 0), 0, {what, ": sequence 1 end"});
    TestLib::expect_frame(env, frame(env, x, 2, 2, 16'h4000 + 128, 64, 1, 0), 0, {
                          what, ": sequence 2 end"});
    env.wait_quiet(20000);
    abort_checked(env, x, by_command, 2, 3, 4, what);
  endtask

  // Continuously increasing mode, Discard Exchange: the command takes SEQ_CNT
  // 0, sequence 1 opens at 1, and the start of sequence 2 at 4 ends it with
  // a loss and discards the exchange. That start is the highest counted.
  static task start_discards(Env env, Login l, bit [15:0] ox_id, bit by_command);
    Xchg   x;
    string what = "start that discards the exchange, ABTS";
    if (by_command) what = "start that discards the exchange, ABORT_EXCHANGE";
    TestLib::open_posted(env, l, ox_id, POLICY_DISCARD_EXCH, 65536, x);
    env.wait_quiet(20000);
    TestLib::expect_frame(env, frame(env, x, 1, 1, 0, 64, 0, 1), 0, {what, ": sequence 1 first"});
    TestLib::expect_frame(env, frame(env, x, 2, 4, 16'h4000, 64, 0, 1), `CFX_DROP_DISCARD, {
                          what, ": sequence 2 first at SEQ_CNT 4"});
    env.wait_quiet(20000);
    abort_checked(env, x, by_command, 0, 1, 4, what);
  endtask

  static task aborted_highest_two_leading(Env env);
    Login normal;
    Login ci;
    env.start();
    env.install(1, 24'h3F0201, env.param(), normal);
    env.install(2, 24'h3F0202, env.param(.ci(1)), ci);
    two_leading(env, normal, 16'h4200, 1'b0);
    two_leading(env, normal, 16'h4201, 1'b1);
    start_discards(env, ci, 16'h4210, 1'b0);
    start_discards(env, ci, 16'h4211, 1'b1);
    env.wait_quiet(20000);
    env.check_counters();
  endtask

  // ---- Discard Exchange opener with its first frames missing at the limit -------------------
  // The login allows one open sequence. The unflagged frame is refused at
  // the limit, so under Discard Exchange its FIRST_MISSING loss discards the
  // exchange and no LIMIT is written.
  static function void expect_missing_first(Env env, Xchg x, int seq_id, int first, int last,
                                            int mark, bit limit_expected, string what);
    int loss = find(env, `CFX_CPL_LOSS, x.rx_id, seq_id, 6, mark);
    int limit = find(env, `CFX_CPL_LIMIT, x.rx_id, -1, -1, mark);
    if (loss < 0) begin
      env.error($sformatf(
                "%s: no LOSS reason 6 (first frames missing) for SEQ_ID %02h", what, seq_id));
    end else begin
      bit [255:0] e = env.host.completions[loss];
      env.check(e[`CFX_CPL_SEQ_CNT_FIRST] == 16'(first) && e[`CFX_CPL_SEQ_CNT_LAST] == 16'(last),
                $sformatf(
                "%s: FIRST_MISSING range %04h..%04h, expected %04h..%04h",
                what,
                e[`CFX_CPL_SEQ_CNT_FIRST],
                e[`CFX_CPL_SEQ_CNT_LAST],
                16'(first),
                16'(last)
                ));
    end
    if (limit_expected) begin
      env.check(limit >= 0, $sformatf("%s: no LIMIT entry", what));
      env.check(loss < 0 || limit < 0 || loss < limit, $sformatf(
                "%s: LIMIT at entry %0d before FIRST_MISSING at entry %0d", what, limit, loss));
    end else begin
      env.check(limit < 0, $sformatf("%s: LIMIT written under Discard Exchange", what));
    end
  endfunction

  static task discard_exch_missing_first_limit(Env env);
    Login l;
    Xchg x;
    Xchg y;
    Xchg holder;
    int mark;
    int limit_before;
    int limit_after;
    string what;
    env.start();
    env.install(1, 24'h3F0301, env.param(.concurrent(1), .edtov(30000)), l);

    // the one sequence of the login is held by another exchange
    what = "sequence held by another exchange";
    TestLib::open_posted(env, l, 16'h4300, POLICY_DISCARD_EXCH, 65536, x);
    open_holding(env, l, 16'h4301, holder);
    mark = env.host.completions.size();
    read_drop(env, `CFX_DROP_LIMIT, limit_before);
    TestLib::expect_frame(env, frame(env, x, 1, 1, 0, 64, 0, 0), `CFX_DROP_DISCARD, {
                          what, ": SEQ_CNT 1 without the start flag"});
    TestLib::expect_frame(env, frame(env, x, 1, 2, 64, 64, 0, 0), `CFX_DROP_DISCARD, {
                          what, ": next frame of the exchange"});
    env.wait_quiet(20000);
    read_drop(env, `CFX_DROP_LIMIT, limit_after);
    env.check(limit_after == limit_before, $sformatf(
              "%s: %0d frames counted LIMIT", what, limit_after - limit_before));
    expect_missing_first(env, x, 1, 0, 0, mark, 1'b0, what);
    release_held(env, holder);
    env.close_exchange(holder);
    env.close_exchange(x);
    env.wait_quiet(20000);

    // the exchange's own open sequence is the login's one
    what = "sequence open in the same exchange";
    TestLib::open_posted(env, l, 16'h4302, POLICY_DISCARD_EXCH, 65536, y);
    TestLib::expect_frame(env, frame(env, y, 1, 0, 0, 64, 0, 1), 0, {what, ": sequence 1 first"});
    env.wait_quiet(20000);
    mark = env.host.completions.size();
    read_drop(env, `CFX_DROP_LIMIT, limit_before);
    TestLib::expect_frame(env, frame(env, y, 2, 1, 16'h4000, 64, 0, 0), `CFX_DROP_DISCARD, {
                          what, ": sequence 2 SEQ_CNT 1 without the start flag"});
    env.wait_quiet(20000);
    read_drop(env, `CFX_DROP_LIMIT, limit_after);
    env.check(limit_after == limit_before, $sformatf(
              "%s: %0d frames counted LIMIT", what, limit_after - limit_before));
    expect_missing_first(env, y, 2, 0, 0, mark, 1'b0, what);
    env.check(find(env, `CFX_CPL_SEQ_DISCARDED, y.rx_id, 1, -1, mark) >= 0, $sformatf(
              "%s: no SEQ_DISCARDED of the open sequence 1", what));
    env.check(count(env, `CFX_CPL_SEQ_DISCARDED, y.rx_id, 2, mark) == 0, $sformatf(
              "%s: SEQ_DISCARDED of the refused sequence 2", what));
    env.close_exchange(y);
    env.wait_quiet(20000);
    env.check_counters();
  endtask

  // ---- Continuously increasing SEQ_CNT: unflagged opener at the next SEQ_CNT ----------------
  // The frame misses only its start flag, so its FIRST_MISSING range is
  // empty (0001..0000). It is written before the limit outcome, under every
  // policy, and under Discard Exchange it takes the place of LIMIT.
  static task ci_first_missing_limit(Env env);
    Login l;
    Xchg x[3];
    Xchg holder;
    int policies[3] = '{POLICY_PROCESS, POLICY_DISCARD_SEQ, POLICY_DISCARD_EXCH};
    string names[3] = '{"Process", "Discard Sequence", "Discard Exchange"};
    env.start();
    env.install(1, 24'h3F0401, env.param(.concurrent(1), .ci(1), .edtov(30000)), l);
    foreach (x[i]) TestLib::open_posted(env, l, 16'h4400 + 16'(i), policies[i], 65536, x[i]);
    open_holding(env, l, 16'h4410, holder);
    foreach (x[i]) begin
      int mark = env.host.completions.size();
      bit de = policies[i] == POLICY_DISCARD_EXCH;
      string what = {names[i], ", SEQ_CNT 1 without the start flag at the limit"};
      TestLib::expect_frame(env, frame(env, x[i], 1, 1, 0, 64, 0, 0),
                            de ? `CFX_DROP_DISCARD : `CFX_DROP_LIMIT, what);
      env.wait_quiet(20000);
      expect_missing_first(env, x[i], 1, 1, 0, mark, !de, what);
    end
    release_held(env, holder);
    env.close_exchange(holder);
    foreach (x[i]) env.close_exchange(x[i]);
    env.wait_quiet(20000);
    env.check_counters();
  endtask

  // ---- Initiative from an end frame that is not accepted ------------------------------------
  // The command opens the exchange without the initiative. The end frame of
  // the next sequence carries end of sequence and sequence initiative but is
  // not accepted, so a SEND_SEQUENCE finds no initiative.
  static task rejected_end_case(Env env, Login l, bit [15:0] ox_id, int variant);
    Frame  opening;
    Frame  last;
    Xchg   x;
    int    policy = variant == 2 ? POLICY_DISCARD_SEQ : POLICY_PROCESS;
    int    result;
    int    tag;
    int    drop;
    string what;
    opening = env.command_frame(l, ox_id, policy);
    opening.flags[FL_SEQ_INIT] = 1'b0;
    x = new(l, ox_id, policy);
    TestLib::opener(env, x, opening);
    x.next_seq_id = 8'h01;
    env.post_buffer(x, 65536, result);
    env.check(result == 0, $sformatf("POST_BUFFER for OX_ID %04h failed (%0d)", ox_id, result));
    env.wait_quiet(20000);

    TestLib::expect_frame(env, frame(env, x, 1, 0, 0, 256, 0, 1), 0, "sequence 1 first frame");
    case (variant)
      0: begin
        what = "end frame longer than RX_SIZE";
        last = frame(env, x, 1, 1, 256, 512, 1, 0);
        drop = `CFX_DROP_OVERSIZE;
      end
      1: begin
        what = "end frame at the wrong offset";
        last = frame(env, x, 1, 1, 1000, 256, 1, 0);
        drop = `CFX_DROP_OFFSET;
      end
      3: begin
        what = "accepted end frame";
        last = frame(env, x, 1, 1, 256, 256, 1, 0);
        drop = 0;
      end
      default: begin
        what = "end frame that reveals a gap under Discard Sequence";
        last = frame(env, x, 1, 2, 512, 256, 1, 0);
        drop = `CFX_DROP_DISCARD;
      end
    endcase
    last.flags[FL_SEQ_INIT] = 1'b1;
    TestLib::expect_frame(env, last, drop, what);
    env.wait_quiet(20000);
    TxTests::send_sequence(env, x, 64, 0, tag);
    if (variant == 3) TxTests::expect_result(env, tag, TxTests::TX_SENT, what);
    else TxTests::expect_result(env, tag, TxTests::ERR_INITIATIVE, {what, ", then SEND_SEQUENCE"});
    env.wait_quiet(20000);
    env.close_exchange(x);
  endtask

  static task initiative_rejected_end(Env env);
    Login l;
    TxTests::begin_test(env);
    TxSink::ready_percent = 100;
    env.install(1, 24'h3F0501, env.param(.rx_size(256)), l);
    rejected_end_case(env, l, 16'h4500, 0);
    rejected_end_case(env, l, 16'h4501, 1);
    rejected_end_case(env, l, 16'h4502, 2);
    rejected_end_case(env, l, 16'h4503, 3);
    TxTests::check_registers(env);
    env.check_counters();
  endtask

  // ---- ABTS naming no exchange while its login goes stale --------------------------------------
  // The MAC holds the payload after the header while a remove of the login
  // runs to DONE, so the ABTS's login is stale at its end pass.
  static task stale_abts_case(Env env, Login l, bit by_rx_id, string what);
    Frame f = new();
    int code;
    int no_login;
    int frames;
    int no_login_after;
    int frames_after;
    bit [31:0] producer;
    bit [31:0] producer_after;
    f.r_ctl = `CFX_RCTL_ABTS;
    f.type_ = 8'h00;
    f.d_id = env.port_id;
    f.s_id = l.s_id;
    f.ox_id = 16'h4601;
    f.rx_id = by_rx_id ? 16'h0005 : 16'hFFFF;
    f.seq_id = 8'h01;
    f.flags = '0;
    f.flags[FL_END_SEQ] = 1'b1;
    f.flags[FL_SEQ_INIT] = 1'b1;
    f.sof = 1'b1;
    f.fill_payload(32, env.payload_seed++);
    f.stall_after = 0;

    env.wait_quiet(20000);
    read_drop(env, `CFX_DROP_NO_LOGIN, no_login);
    read_rx_frames(env, frames);
    env.reg_read(`CFX_REG_UNS_PRODUCER, producer);
    env.send(f);
    while (!f.stalled) @(negedge env.ctrl.clk);
    env.login_command(`CFX_LOGIN_OP_REMOVE, l.slot, l.s_id, 64'h0, code);
    repeat (4) @(negedge env.ctrl.clk);
    f.resume = 1'b1;
    env.wait_done(f);
    env.wait_quiet(20000);
    env.expect_drop(f, `CFX_DROP_NO_LOGIN, what);
    read_drop(env, `CFX_DROP_NO_LOGIN, no_login_after);
    read_rx_frames(env, frames_after);
    env.reg_read(`CFX_REG_UNS_PRODUCER, producer_after);
    $display("RESULT abts_stale_login %s: NO_LOGIN +%0d, RX_FRAMES +%0d, UNS_PRODUCER %0d to %0d",
             what, no_login_after - no_login, frames_after - frames, producer, producer_after);
    env.check(no_login_after - no_login == 1, $sformatf(
              "%s: NO_LOGIN counted %0d times, expected once", what, no_login_after - no_login));
    env.check(frames_after == frames, $sformatf(
              "%s: counted in RX_FRAMES (+%0d)", what, frames_after - frames));
    env.check(
        producer_after == producer, $sformatf(
        "%s: unsolicited slot written (UNS_PRODUCER %0d to %0d)", what, producer, producer_after));
  endtask

  static task abts_stale_login(Env env);
    Login l;
    env.start();
    env.install(1, 24'h3F0601, env.param(), l);
    stale_abts_case(env, l, 1'b0, "ABTS by key with no exchange");
    env.install(1, 24'h3F0601, env.param(), l);
    stale_abts_case(env, l, 1'b1, "ABTS with an RX_ID of no exchange");
    env.wait_quiet(20000);
    env.check_counters();
  endtask

  // ---- First-sequence frame against the transmit end of its key -----------------------------
  // The port sends a 20-byte sequence with LAST_SEQ, which ends the exchange
  // and deletes its tag. A first-sequence frame of the same key arrives
  // around the header of that transmit frame. It is delivered in the old
  // exchange when it comes before the end and opens a new exchange when it
  // comes after; it is never dropped. The block's order is learned from the
  // counters and a probe while the model waits, and the model then takes the
  // frame and the transmit end in that order.
  static longint sweep_latency;

  static function Frame key_frame(Env env, Login l, bit [15:0] ox_id, bit [7:0] seq_id,
                                  bit first_seq);
    Frame f = new();
    f.r_ctl = RCTL_DATA;
    f.d_id = env.port_id;
    f.s_id = l.s_id;
    f.type_ = TYPE_FCP;
    f.seq_id = seq_id;
    f.seq_cnt = 16'h0;
    f.ox_id = ox_id;
    f.rx_id = 16'hFFFF;
    f.flags = '0;
    f.flags[FL_FIRST_SEQ] = first_seq;
    f.flags[FL_END_SEQ] = 1'b1;
    f.flags[FL_SEQ_INIT] = 1'b1;
    f.flags[8:7] = 2'(POLICY_PROCESS);
    f.sof = 1'b1;
    f.fill_payload(4, env.payload_seed++);
    return f;
  endfunction

  static task wait_tx_idle(Env env);
    bit [31:0] status;
    longint started = TbStats::cycle;
    do begin
      env.reg_read(TxTests::REG_TX_STATUS, status);
      if (TbStats::cycle - started > 20000) begin
        env.error("TX_STATUS still shows a started SEQUENCE after 20,000 cycles");
        return;
      end
    end while (status[21:16] != 0 || status[13:8] != 0);
  endtask

  // Outcome: 0 delivered in the old exchange, 1 opened a new exchange,
  // 2 dropped (DISCARD), -1 none of these
  static task key_sweep_case(Env env, Login l, bit [15:0] ox_id, int delay, output int offset,
                             output int outcome);
    Xchg x;
    Xchg y;
    Frame f;
    Frame probe;
    int tag;
    int base[3];
    int now[3];
    int probe_base[3];
    int probe_now[3];
    longint submitted;
    longint tx_header = -1;
    string seen;

    TxTests::open_tx(env, l, ox_id, x);
    env.wait_quiet(20000);
    read_rx_frames(env, base[0]);
    read_drop(env, `CFX_DROP_DISCARD, base[1]);
    read_drop(env, `CFX_DROP_NO_EXCHANGE, base[2]);

    // the block writes nothing and the model sees no transmit frame until
    // the order is known
    env.mem.aw_ready_percent = 0;
    TxSink::hold_model = 1'b1;
    f = key_frame(env, l, ox_id, 8'h20, 1'b1);
    TxTests::send_sequence(env, x, 20, TxTests::TXF_LAST_SEQ, tag);
    submitted = TbStats::cycle;
    repeat (delay > 0 ? delay : 1) @(negedge env.ctrl.clk);
    Rx2Tests::drive_unmodeled(env, f);
    repeat (200) @(negedge env.ctrl.clk);
    foreach (TxSink::log[i])
      if (TxSink::log[i].rx_id == 16'(x.rx_id)) tx_header = TxSink::log[i].header_cycle;
    if (tx_header < 0) env.error($sformatf("OX_ID %04h: no transmit frame seen", ox_id));
    if (sweep_latency < 0) sweep_latency = tx_header - submitted;
    offset = int'(f.header_cycle - tx_header);

    read_rx_frames(env, now[0]);
    read_drop(env, `CFX_DROP_DISCARD, now[1]);
    read_drop(env, `CFX_DROP_NO_EXCHANGE, now[2]);
    wait_tx_idle(env);
    outcome = -1;
    if (now[0] - base[0] == 1 && now[1] == base[1] && now[2] == base[2]) begin
      // a frame without the first-sequence flag finds the new exchange, or
      // no exchange once the old one has ended
      probe = key_frame(env, l, ox_id, 8'h21, 1'b0);
      probe_base = now;
      @(negedge env.ctrl.clk);
      Rx2Tests::drive_unmodeled(env, probe);
      repeat (100) @(negedge env.ctrl.clk);
      read_rx_frames(env, probe_now[0]);
      read_drop(env, `CFX_DROP_DISCARD, probe_now[1]);
      read_drop(env, `CFX_DROP_NO_EXCHANGE, probe_now[2]);
      if (probe_now[2] - probe_base[2] == 1 && probe_now[0] == probe_base[0]) outcome = 0;
      else if (probe_now[0] - probe_base[0] == 1 && probe_now[2] == probe_base[2]) outcome = 1;
    end else if (now[1] - base[1] == 1 && now[0] == base[0] && now[2] == base[2]) begin
      outcome = 2;
    end

    // the model takes the frame and the transmit end in the block's order
    if (outcome == 0) begin
      Rx2Tests::model_whole(f, env.mac);
      TxSink::release_model();
    end else if (outcome == 2) begin
      env.mac.model_begin(f);
      TxSink::release_model();
      env.mac.model_end(f);
      ref_dpi_frame_taken(TbStats::cycle);
    end else begin
      TxSink::release_model();
      Rx2Tests::model_whole(f, env.mac);
    end
    if (probe != null) Rx2Tests::model_whole(probe, env.mac);
    env.mem.aw_ready_percent = 100;
    env.wait_quiet(20000);

    case (outcome)
      0: seen = "delivered in the old exchange";
      1: seen = "opened a new exchange";
      2: seen = "dropped (DISCARD)";
      default: seen = "no outcome";
    endcase
    $display("RESULT last_seq_tx_key_sweep: frame header %0d cycles from the transmit header: %s",
             offset, seen);
    if (outcome == 2)
      env.error($sformatf(
                "first-sequence frame %0d cycles from the header of the LAST_SEQ transmit frame dropped (DISCARD), neither delivered in the old exchange nor opening a new one",
                offset
                ));
    else if (outcome < 0)
      env.error($sformatf(
                "first-sequence frame %0d cycles from the transmit header: RX_FRAMES +%0d, DISCARD +%0d, NO_EXCHANGE +%0d",
                offset,
                now[0] - base[0],
                now[1] - base[1],
                now[2] - base[2]
                ));
    if (f.opened != 0) begin
      y = new(l, ox_id, POLICY_PROCESS);
      y.exch = f.exch;
      env.wait_bound(y);
      env.close_exchange(y);
    end
    env.close_exchange(x);
    env.wait_quiet(20000);
  endtask

  static task last_seq_tx_key_sweep(Env env);
    Login l;
    int outcomes[int];
    int offset;
    int outcome;
    int old_seen = 0;
    int new_seen = 0;
    bit [15:0] ox_id = 16'h4700;
    TxTests::begin_test(env);
    TxSink::ready_percent = 100;
    env.mem.r_latency_min = 8;
    env.mem.r_latency_max = 8;
    env.install(1, 24'h3F0701, env.param(), l);

    // transmit header latency from the command, with the frame well after it
    sweep_latency = -1;
    key_sweep_case(env, l, ox_id++, 400, offset, outcome);
    $display("RESULT last_seq_tx_key_sweep: transmit header %0d cycles after the command",
             sweep_latency);
    if (sweep_latency < 0 || sweep_latency > 300) begin
      env.error($sformatf("transmit header latency %0d cycles is outside the sweep", sweep_latency
                ));
      return;
    end

    // header offsets from 6 before to 8 after, each reached at least once
    for (int target = -8; target <= 10; target++) begin
      int delay = int'(sweep_latency) + target;
      for (int attempt = 0; attempt < 3; attempt++) begin
        key_sweep_case(env, l, ox_id++, delay, offset, outcome);
        outcomes[offset] = outcome;
        if (outcome == 0) old_seen++;
        if (outcome == 1) new_seen++;
        if (offset == target) break;
        delay += target - offset;
      end
    end
    for (int want = -6; want <= 8; want++)
      env.check(outcomes.exists(want), $sformatf(
                "no case put the frame header %0d cycles from the transmit header", want));
    env.check(old_seen != 0 && new_seen != 0, $sformatf(
              "the sweep saw %0d deliveries in the old exchange and %0d new exchanges, expected both",
              old_seen,
              new_seen
              ));
    TxTests::check_registers(env);
    env.check_counters();
  endtask

  // ---- Dispatch -----------------------------------------------------------------------------
  static task run(Env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "discard_exch_single_order": discard_exch_single_order(env);
      "aborted_highest_two_leading": aborted_highest_two_leading(env);
      "discard_exch_missing_first_limit": discard_exch_missing_first_limit(env);
      "ci_first_missing_limit": ci_first_missing_limit(env);
      "initiative_rejected_end": initiative_rejected_end(env);
      "abts_stale_login": abts_stale_login(env);
      "last_seq_tx_key_sweep": last_seq_tx_key_sweep(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
