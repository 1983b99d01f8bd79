// ============================================================================
// cfx_tb_tests_discard.svh : Discard Exchange SSBs and flagged first frames
// ============================================================================

class DiscardTests;
  static bit [15:0] filler_ox = 16'h5000;

  // ---- Helpers ------------------------------------------------------------------------------
  static function Frame frame(Env env, Xchg x, int seq_id, int cnt, longint offset, int length,
                              bit end_seq, bit sof);
    return env.data(x, 8'(seq_id), 16'(cnt), offset, length, end_seq, sof);
  endfunction

  static function int find(Env env, int kind, int rx_id, int seq_id = -1, int reason = -1,
                           int from = 0);
    return SeqTests::find(env, kind, rx_id, seq_id, reason, from);
  endfunction

  // Two-frame sequences on one exchange, each taking an SSB from the head of
  // the free list at its first frame and returning it at its end frame
  static task churn(Env env, Xchg x, int sequences);
    Frame frames[$];
    for (int i = 0; i < sequences; i++) begin
      int seq_id = 8'h10 + (i % 200);
      frames.push_back(frame(env, x, seq_id, 0, 32 * i, 16, 0, 1));
      frames.push_back(frame(env, x, seq_id, 1, 32 * i + 16, 16, 1, 0));
    end
    foreach (frames[i]) env.send(frames[i]);
    foreach (frames[i]) env.wait_done(frames[i]);
    env.wait_quiet(200000);
    foreach (frames[i])
      env.expect_drop(frames[i], 0, $sformatf("churn frame %0d of OX_ID %04h", i, x.ox_id));
  endtask

  // ABTS or ABORT_EXCHANGE, then the ABORTED entry against the value worked
  // out from the frames; the scoreboard compares the whole entry with the model
  static task abort_checked(Env env, Xchg x, bit by_command, int highest, string what);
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
      $display("RESULT discard_kept_ssb %s: ABORTED SEQ_ID %02h first %04h last %04h", what,
               e[`CFX_CPL_SEQ_ID], e[`CFX_CPL_SEQ_CNT_FIRST], e[`CFX_CPL_SEQ_CNT_LAST]);
      env.check(
          e[`CFX_CPL_FLAG_SEQ_ID_VALID] && e[`CFX_CPL_SEQ_ID] == 8'h00 &&
                e[`CFX_CPL_SEQ_CNT_FIRST] == 16'h0001 && e[`CFX_CPL_SEQ_CNT_LAST] == 16'(highest),
          $sformatf(
          "%s: ABORTED gives SEQ_ID %02h first %04h last %04h, expected SEQ_ID 00 first 0001 last %04h",
          what,
          e[`CFX_CPL_SEQ_ID],
          e[`CFX_CPL_SEQ_CNT_FIRST],
          e[`CFX_CPL_SEQ_CNT_LAST],
          16'(highest)
          ));
    end
    env.close_exchange(x);
    env.wait_quiet(20000);
  endtask

  // ---- Discard that leaves an SSB unread ------------------------------------------------------
  // The command takes SEQ_ID 0 and leaves its ended record in slot 0, so the
  // sequence that opens first takes slot 1. The leading sequence runs to
  // SEQ_CNT 5 in middle frames, which write only its SSB, and a gap in the
  // other sequence discards the exchange without reading that SSB. Sending
  // more sequences than there are SSBs on another exchange takes every SSB
  // that was free at the discard, so the abort finds the leading row only if
  // it was kept.
  static task gap_case(Env env, Login l, Xchg busy, bit [15:0] ox_id, bit leader_first,
                       bit by_command);
    Xchg   x;
    int    leader = leader_first ? 1 : 2;
    int    other = leader_first ? 2 : 1;
    string what = "gap discards, leading sequence in slot ";
    if (leader_first) what = {what, "1, "};
    else what = {what, "0, "};
    if (by_command) what = {what, "ABORT_EXCHANGE"};
    else what = {what, "ABTS"};
    TestLib::open_posted(env, l, ox_id, POLICY_DISCARD_EXCH, 65536, x);
    env.wait_quiet(20000);
    if (leader_first) begin
      TestLib::expect_frame(env, frame(env, x, leader, 0, 0, 64, 0, 1), 0, {what, ": leader first"
                            });
      TestLib::expect_frame(env, frame(env, x, other, 0, 16'h4000, 64, 0, 1), 0, {
                            what, ": other first"});
    end else begin
      TestLib::expect_frame(env, frame(env, x, other, 0, 16'h4000, 64, 0, 1), 0, {
                            what, ": other first"});
      TestLib::expect_frame(env, frame(env, x, leader, 0, 0, 64, 0, 1), 0, {what, ": leader first"
                            });
    end
    for (int cnt = 1; cnt <= 5; cnt++)
      TestLib::expect_frame(env, frame(env, x, leader, cnt, 64 * cnt, 64, 0, 0), 0, $sformatf(
                            "%s: leader SEQ_CNT %0d", what, cnt));
    TestLib::expect_frame(env, frame(env, x, other, 2, 16'h4000 + 128, 64, 0, 0), `CFX_DROP_DISCARD,
                          {what, ": other SEQ_CNT 2 after a gap"});
    env.wait_quiet(20000);
    churn(env, busy, env.seq_count + 2);
    abort_checked(env, x, by_command, 5, what);
  endtask

  // The other sequence opens first and times out while the leading one is
  // still open. E_D_TOV is below 64 ticks, so the leading sequence is first
  // checked at its own deadline, after the discard.
  static task timeout_case(Env env, Login l, Xchg busy, bit [15:0] ox_id);
    Xchg   x;
    string what = "timeout discards, leading sequence in slot 0, ABTS";
    TestLib::open_posted(env, l, ox_id, POLICY_DISCARD_EXCH, 65536, x);
    env.wait_quiet(20000);
    TestLib::expect_frame(env, frame(env, x, 2, 0, 16'h4000, 64, 0, 1), 0, {what, ": other first"});
    repeat (100) @(negedge env.ctrl.clk);
    TestLib::expect_frame(env, frame(env, x, 1, 0, 0, 64, 0, 1), 0, {what, ": leader first"});
    for (int cnt = 1; cnt <= 5; cnt++)
      TestLib::expect_frame(env, frame(env, x, 1, cnt, 64 * cnt, 64, 0, 0), 0, $sformatf(
                            "%s: leader SEQ_CNT %0d", what, cnt));
    env.wait_quiet(20000);
    repeat (2000) @(negedge env.ctrl.clk);
    env.wait_quiet(20000);
    env.check(find(env, `CFX_CPL_LOSS, x.rx_id, 2, 4) >= 0, $sformatf(
              "%s: no LOSS reason 4 (timeout) for SEQ_ID 02", what));
    churn(env, busy, env.seq_count + 2);
    abort_checked(env, x, 1'b0, 5, what);
  endtask

  // A third sequence meets the limit of two, which discards the exchange with
  // both open sequences unread.
  static task limit_case(Env env, Login l, Xchg busy, bit [15:0] ox_id);
    Xchg   x;
    string what = "limit discards, both sequences unread, ABORT_EXCHANGE";
    TestLib::open_posted(env, l, ox_id, POLICY_DISCARD_EXCH, 65536, x);
    env.wait_quiet(20000);
    TestLib::expect_frame(env, frame(env, x, 1, 0, 0, 64, 0, 1), 0, {what, ": sequence 1 first"});
    TestLib::expect_frame(env, frame(env, x, 2, 0, 16'h4000, 64, 0, 1), 0, {
                          what, ": sequence 2 first"});
    for (int cnt = 1; cnt <= 3; cnt++)
      TestLib::expect_frame(env, frame(env, x, 1, cnt, 64 * cnt, 64, 0, 0), 0, $sformatf(
                            "%s: sequence 1 SEQ_CNT %0d", what, cnt));
    for (int cnt = 1; cnt <= 5; cnt++)
      TestLib::expect_frame(env, frame(env, x, 2, cnt, 16'h4000 + 64 * cnt, 64, 0, 0), 0, $sformatf(
                            "%s: sequence 2 SEQ_CNT %0d", what, cnt));
    TestLib::expect_frame(env, frame(env, x, 3, 0, 16'h8000, 64, 0, 1), `CFX_DROP_LIMIT, {
                          what, ": sequence 3 first at the limit"});
    env.wait_quiet(20000);
    churn(env, busy, env.seq_count + 2);
    abort_checked(env, x, 1'b1, 5, what);
  endtask

  // ---- Free SSBs while a discarded exchange keeps its unread ones ----------------------------
  // Opens exchanges that each hold one open sequence until one is refused;
  // gives the number opened.
  static task fill(Env env, Login l, ref Xchg fillers[$], output int opened);
    opened = 0;
    forever begin
      Frame f = env.command_frame(l, filler_ox, POLICY_PROCESS, 16);
      Xchg  x;
      f.flags[FL_END_SEQ] = 1'b0;
      filler_ox++;
      env.send(f);
      env.wait_modeled(f);
      if (f.opened == 0 || opened > env.seq_count) break;
      x = new(l, f.ox_id, POLICY_PROCESS);
      x.exch = f.exch;
      fillers.push_back(x);
      opened++;
    end
    env.wait_quiet(200000);
    foreach (fillers[i]) if (fillers[i].rx_id < 0) env.wait_bound(fillers[i]);
  endtask

  // Discard Exchange with one sequence kept (a gap in the other) or two (a
  // third sequence at the limit); returns the exchange still discarding
  static task discarded(Env env, Login l, bit [15:0] ox_id, int kept, output Xchg x);
    string what = $sformatf("exchange %04h keeping %0d SSBs", ox_id, kept);
    TestLib::open_posted(env, l, ox_id, POLICY_DISCARD_EXCH, 65536, x);
    env.wait_quiet(20000);
    TestLib::expect_frame(env, frame(env, x, 1, 0, 0, 64, 0, 1), 0, {what, ": sequence 1 first"});
    TestLib::expect_frame(env, frame(env, x, 2, 0, 16'h4000, 64, 0, 1), 0, {
                          what, ": sequence 2 first"});
    TestLib::expect_frame(env, frame(env, x, 1, 1, 64, 64, 0, 0), 0, {what, ": sequence 1 middle"});
    if (kept == 1)
      TestLib::expect_frame(env, frame(env, x, 2, 2, 16'h4000 + 128, 64, 0, 0), `CFX_DROP_DISCARD, {
                            what, ": sequence 2 after a gap"});
    else
      TestLib::expect_frame(env, frame(env, x, 3, 0, 16'h8000, 64, 0, 1), `CFX_DROP_LIMIT, {
                            what, ": sequence 3 at the limit"});
    env.wait_quiet(20000);
  endtask

  static task pool_case(Env env, Login filler_login, Login l, Login removed);
    Xchg x;
    Xchg y;
    Xchg fillers[$];
    int  opened;
    int  code;
    discarded(env, l, 16'h4A00, 1, x);
    discarded(env, removed, 16'h4A01, 2, y);
    fill(env, filler_login, fillers, opened);
    $display("RESULT discard_kept_ssb: %0d sequences opened beside 3 kept SSBs of %0d", opened,
             env.seq_count);
    env.check(opened == env.seq_count - 3, $sformatf(
              "%0d sequences opened while two discarded exchanges keep 3 SSBs, expected %0d",
              opened,
              env.seq_count - 3
              ));

    // the close and the termination return the kept SSBs
    env.close_exchange(x);
    env.login_command(`CFX_LOGIN_OP_REMOVE, removed.slot, removed.s_id, 64'h0, code);
    env.wait_quiet(20000);
    env.check(find(env, `CFX_CPL_TERMINATED, y.rx_id) >= 0, $sformatf(
              "exchange %04h of the removed login: no TERMINATED entry", y.ox_id));
    fill(env, filler_login, fillers, opened);
    $display(
        "RESULT discard_kept_ssb: %0d more sequences opened after the close and the termination",
        opened);
    env.check(opened == 3, $sformatf(
              "%0d more sequences opened after the close and the termination, expected 3", opened));
    foreach (fillers[i]) env.close_exchange(fillers[i]);
    env.close_exchange(y);
    env.wait_quiet(20000);
  endtask

  static task discard_kept_ssb(Env env);
    Login l;
    Login timed;
    Login churner;
    Login removed;
    Xchg  busy;
    Xchg  fillers [$];
    int   opened;
    TestLib::timed_start(env);
    env.install(1, 24'h3F1101, env.param(.edtov(30000)), l);
    env.install(2, 24'h3F1102, env.param(.edtov(50)), timed);
    env.install(3, 24'h3F1103, env.param(.edtov(30000)), churner);
    env.install(4, 24'h3F1104, env.param(.edtov(30000)), removed);
    TestLib::open_posted(env, churner, 16'h4B00, POLICY_PROCESS, 65536, busy);
    env.wait_quiet(20000);

    gap_case(env, l, busy, 16'h4B10, 1'b1, 1'b0);
    gap_case(env, l, busy, 16'h4B11, 1'b1, 1'b1);
    gap_case(env, l, busy, 16'h4B12, 1'b0, 1'b0);
    gap_case(env, l, busy, 16'h4B13, 1'b0, 1'b1);
    timeout_case(env, timed, busy, 16'h4B20);
    limit_case(env, l, busy, 16'h4B30);
    env.close_exchange(busy);
    env.wait_quiet(20000);

    // every SSB is free again after the aborts
    pool_case(env, churner, l, removed);
    fill(env, churner, fillers, opened);
    env.check(
        opened == env.seq_count, $sformatf(
        "%0d sequences opened with no exchange discarding, expected %0d", opened, env.seq_count));
    foreach (fillers[i]) env.close_exchange(fillers[i]);
    env.wait_quiet(20000);
    env.check_counters();
  endtask

  // ---- Flagged first frame past SEQ_CNT 0 in normal mode --------------------------------------
  // The start flag marks the frame as the first one received, so SEQ_CNTs 0
  // to 2 are a gap (reason 1) under every policy, never first frames missing.
  static task flagged_gap_case(Env env, Login l, bit [15:0] ox_id, int policy, string name);
    Xchg x;
    int mark;
    int loss;
    int accepted = policy == POLICY_PROCESS ? 0 : `CFX_DROP_DISCARD;
    string what = {name, ", flagged first frame at SEQ_CNT 3"};
    TestLib::open_posted(env, l, ox_id, policy, 65536, x);
    env.wait_quiet(20000);
    mark = env.host.completions.size();
    TestLib::expect_frame(env, frame(env, x, 1, 3, 0, 64, 0, 1), accepted, {what, ": first frame"});
    TestLib::expect_frame(env, frame(env, x, 1, 4, 64, 64, 1, 0), accepted, {what, ": end frame"});
    env.wait_quiet(20000);
    loss = find(env, `CFX_CPL_LOSS, x.rx_id, 1, -1, mark);
    if (loss < 0) begin
      env.error($sformatf("%s: no LOSS entry for SEQ_ID 01", what));
    end else begin
      bit [255:0] e = env.host.completions[loss];
      $display("RESULT seq_flagged_first_gap %s: LOSS reason %0d, %04h..%04h", what,
               e[`CFX_CPL_REASON], e[`CFX_CPL_SEQ_CNT_FIRST], e[`CFX_CPL_SEQ_CNT_LAST]);
      env.check(
          e[`CFX_CPL_REASON] == 8'd1 && e[`CFX_CPL_SEQ_CNT_FIRST] == 16'h0000 &&
                    e[`CFX_CPL_SEQ_CNT_LAST] == 16'h0002,
          $sformatf(
          "%s: LOSS reason %0d range %04h..%04h, expected reason 1 (gap) range 0000..0002",
          what,
          e[`CFX_CPL_REASON],
          e[`CFX_CPL_SEQ_CNT_FIRST],
          e[`CFX_CPL_SEQ_CNT_LAST]
          ));
    end
    if (policy == POLICY_PROCESS) begin
      int delivered = find(env, `CFX_CPL_SEQ_DELIVERED, x.rx_id, 1, -1, mark);
      if (delivered < 0) begin
        env.error($sformatf("%s: no SEQ_DELIVERED for SEQ_ID 01", what));
      end else begin
        bit [255:0] e = env.host.completions[delivered];
        env.check(
            e[`CFX_CPL_FLAG_LOSS] && e[`CFX_CPL_SEQ_CNT_FIRST] == 16'h0000 &&
                      e[`CFX_CPL_SEQ_CNT_LAST] == 16'h0004,
            $sformatf(
            "%s: SEQ_DELIVERED %04h..%04h LOSS %0d, expected 0000..0004 with LOSS",
            what,
            e[`CFX_CPL_SEQ_CNT_FIRST],
            e[`CFX_CPL_SEQ_CNT_LAST],
            e[`CFX_CPL_FLAG_LOSS]
            ));
      end
    end else begin
      env.check(find(env, `CFX_CPL_SEQ_DISCARDED, x.rx_id, 1, -1, mark) >= 0, $sformatf(
                "%s: no SEQ_DISCARDED for SEQ_ID 01", what));
    end
    env.close_exchange(x);
    env.wait_quiet(20000);
  endtask

  static task seq_flagged_first_gap(Env env);
    Login l;
    env.start();
    env.install(1, 24'h3F1201, env.param(), l);
    flagged_gap_case(env, l, 16'h4C00, POLICY_PROCESS, "Process");
    flagged_gap_case(env, l, 16'h4C01, POLICY_DISCARD_SEQ, "Discard Sequence");
    flagged_gap_case(env, l, 16'h4C02, POLICY_DISCARD_EXCH, "Discard Exchange");
    env.check_counters();
  endtask

  // ---- Dispatch -----------------------------------------------------------------------------
  static task run(Env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "discard_kept_ssb": discard_kept_ssb(env);
      "seq_flagged_first_gap": seq_flagged_first_gap(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
