// ============================================================================
// cfx_tb_tests_more.svh : highest SEQ_CNT of a discarding exchange
// ============================================================================

class MoreTests;
  // ---- Helpers ------------------------------------------------------------------------------
  static function Frame frame(Env env, Xchg x, int seq_id, int cnt, longint offset, int length,
                              bit end_seq, bit sof);
    return env.data(x, 8'(seq_id), 16'(cnt), offset, length, end_seq, sof);
  endfunction

  static function string how(bit by_command);
    if (by_command) return "ABORT_EXCHANGE";
    return "ABTS";
  endfunction

  static function int count_entries(Env env, int kind, int rx_id);
    int count = 0;
    foreach (env.host.completions[i])
    if (env.host.completions[i][`CFX_CPL_TYPE] == kind &&
        env.host.completions[i][`CFX_CPL_RX_ID] == rx_id)
      count++;
    return count;
  endfunction

  // Frames of one SEQ_ID, SEQ_CNT first to last, all dropped for the reason
  static task run_frames(Env env, Xchg x, int seq_id, int first, int last, longint offset, bit sof,
                         int reason, string what);
    for (int cnt = first; cnt <= last; cnt++) begin
      Frame f = frame(
          env, x, seq_id, 16'(cnt), offset + 256 * (cnt - first), 256, 0, sof && cnt == first
      );
      TestLib::expect_frame(env, f, reason, $sformatf("%s, SEQ_CNT %04h", what, 16'(cnt)));
    end
  endtask

  // ABTS or ABORT_EXCHANGE, then frames of higher SEQ_CNT while aborting. The
  // scoreboard compares ABORTED with the model, and highest is worked out by
  // hand from the frames counted before the discard.
  static task abort_and_check(Env env, Xchg x, bit by_command, int seq_id, int cnt, int highest,
                              string what);
    int result;
    int index;
    int count;
    if (by_command) begin
      env.exchange_command(`CFX_CMD_ABORT_EXCHANGE, x, result);
      env.check(result == 0, $sformatf("%s: ABORT_EXCHANGE failed with reason %0d", what, result));
    end else begin
      TestLib::expect_frame(env, TestLib::abts(env, x), 0, $sformatf("%s: ABTS", what));
    end
    run_frames(env, x, seq_id, cnt, cnt + 3, 32'h0008_0000, 1'b0, `CFX_DROP_ABORTING, $sformatf(
               "%s: frame after the abort", what));
    env.wait_quiet();

    index = -1;
    foreach (env.host.completions[i])
      if (env.host.completions[i][`CFX_CPL_TYPE] == `CFX_CPL_ABORTED &&
        env.host.completions[i][`CFX_CPL_RX_ID] == x.rx_id)
        index = i;
    count = count_entries(env, `CFX_CPL_ABORTED, x.rx_id);
    env.check(count == 1, $sformatf("%s: %0d ABORTED entries, expected 1", what, count));
    if (index >= 0) begin
      bit [15:0] seen = env.host.completions[index][`CFX_CPL_SEQ_CNT_LAST];
      $display("RESULT aborted_discarding %s: highest SEQ_CNT %04h, expected %04h", what, seen,
               16'(highest));
      env.check(seen == 16'(highest), $sformatf(
                "%s: ABORTED gives highest SEQ_CNT %04h, the frames counted before the discard end at %04h",
                what,
                seen,
                16'(highest)
                ));
    end
    env.close_exchange(x);
  endtask

  // ---- Normal mode --------------------------------------------------------------------------
  // Sequence 1 is open at SEQ_CNT 10 when sequence 2 loses SEQ_CNT 2, so the
  // exchange discards with 10 as its highest. Later frames of both open
  // sequences and of new SEQ_IDs run past it.
  static task normal_two_open(Env env, Login l, bit [15:0] ox_id, bit by_command);
    Xchg   x;
    string what = {"normal mode, two open sequences, ", how(by_command)};
    TestLib::open_posted(env, l, ox_id, POLICY_DISCARD_EXCH, 1 << 20, x);
    env.wait_quiet();
    run_frames(env, x, 1, 0, 10, 0, 1'b1, 0, "sequence 1 open");
    run_frames(env, x, 2, 0, 1, 32'h0004_0000, 1'b1, 0, "sequence 2 open");
    TestLib::expect_frame(env, frame(env, x, 2, 3, 32'h0004_0200, 256, 0, 0), `CFX_DROP_DISCARD,
                          "sequence 2 after its gap");
    run_frames(env, x, 1, 11, 20, 256 * 11, 1'b0, `CFX_DROP_DISCARD,
               "sequence 1, open at the discard");
    run_frames(env, x, 2, 4, 6, 32'h0004_0300, 1'b0, `CFX_DROP_DISCARD,
               "sequence 2, open at the discard");
    run_frames(env, x, 3, 0, 24, 32'h0006_0000, 1'b1, `CFX_DROP_DISCARD, "new SEQ_ID 3");
    TestLib::expect_frame(env, frame(env, x, 4, 0, 32'h0007_0000, 256, 1, 1), `CFX_DROP_DISCARD,
                          "new SEQ_ID 4, single frame");
    run_frames(env, x, 5, 30, 33, 32'h0007_4000, 1'b0, `CFX_DROP_DISCARD,
               "new SEQ_ID 5 without its first frames");
    env.wait_quiet();
    abort_and_check(env, x, by_command, 1, 40, 10, what);
  endtask

  // A rejected frame is counted: its SEQ_CNT 5 discards the exchange
  static task normal_rejected(Env env, Login l, bit [15:0] ox_id, bit by_command);
    Xchg   x;
    string what = {"normal mode, rejected frame, ", how(by_command)};
    TestLib::open_posted(env, l, ox_id, POLICY_DISCARD_EXCH, 1 << 20, x);
    env.wait_quiet();
    run_frames(env, x, 1, 0, 4, 0, 1'b1, 0, "sequence 1 open");
    TestLib::expect_frame(env, frame(env, x, 1, 5, 256 * 5, 512, 0, 0), `CFX_DROP_OVERSIZE,
                          "sequence 1, frame over RX_SIZE");
    run_frames(env, x, 1, 6, 30, 256 * 6, 1'b0, `CFX_DROP_DISCARD,
               "sequence 1, open at the discard");
    run_frames(env, x, 2, 0, 12, 32'h0004_0000, 1'b1, `CFX_DROP_DISCARD, "new SEQ_ID 2");
    env.wait_quiet();
    abort_and_check(env, x, by_command, 1, 50, 5, what);
  endtask

  // ---- Continuously increasing mode ---------------------------------------------------------
  // The command takes SEQ_CNT 0. Sequence 1 runs from 1 to 8 and loses 9, so
  // the frame at 10 discards the exchange and is the highest counted.
  static task ci_gap(Env env, Login l, bit [15:0] ox_id, bit by_command);
    Xchg   x;
    string what = {"continuously increasing mode, gap, ", how(by_command)};
    TestLib::open_posted(env, l, ox_id, POLICY_DISCARD_EXCH, 1 << 20, x);
    env.wait_quiet();
    run_frames(env, x, 1, 1, 8, 0, 1'b1, 0, "sequence 1 open");
    TestLib::expect_frame(env, frame(env, x, 1, 10, 256 * 9, 256, 0, 0), `CFX_DROP_DISCARD,
                          "sequence 1 after its gap");
    run_frames(env, x, 1, 11, 16, 256 * 10, 1'b0, `CFX_DROP_DISCARD,
               "sequence 1, open at the discard");
    run_frames(env, x, 2, 17, 30, 32'h0004_0000, 1'b1, `CFX_DROP_DISCARD, "new SEQ_ID 2");
    run_frames(env, x, 3, 40, 44, 32'h0006_0000, 1'b0, `CFX_DROP_DISCARD,
               "new SEQ_ID 3 without its first frame");
    TestLib::expect_frame(env, frame(env, x, 4, 50, 32'h0007_0000, 256, 1, 1), `CFX_DROP_DISCARD,
                          "new SEQ_ID 4, single frame");
    env.wait_quiet();
    abort_and_check(env, x, by_command, 1, 60, 10, what);
  endtask

  // Two sequences of the exchange end before the third is rejected at
  // SEQ_CNT 14, which is the highest counted
  static task ci_rejected(Env env, Login l, bit [15:0] ox_id, bit by_command);
    Xchg   x;
    string what = {"continuously increasing mode, rejected frame, ", how(by_command)};
    TestLib::open_posted(env, l, ox_id, POLICY_DISCARD_EXCH, 1 << 20, x);
    env.wait_quiet();
    run_frames(env, x, 1, 1, 3, 0, 1'b1, 0, "sequence 1");
    TestLib::expect_frame(env, frame(env, x, 1, 4, 256 * 3, 256, 1, 0), 0, "sequence 1 end");
    run_frames(env, x, 2, 5, 8, 1024, 1'b1, 0, "sequence 2");
    TestLib::expect_frame(env, frame(env, x, 2, 9, 1024 + 256 * 4, 256, 1, 0), 0, "sequence 2 end");
    run_frames(env, x, 3, 10, 13, 2304, 1'b1, 0, "sequence 3 open");
    TestLib::expect_frame(env, frame(env, x, 3, 14, 2304 + 256 * 4, 512, 0, 0), `CFX_DROP_OVERSIZE,
                          "sequence 3, frame over RX_SIZE");
    run_frames(env, x, 3, 15, 40, 2304 + 256 * 5, 1'b0, `CFX_DROP_DISCARD,
               "sequence 3, open at the discard");
    run_frames(env, x, 4, 41, 47, 32'h0004_0000, 1'b1, `CFX_DROP_DISCARD, "new SEQ_ID 4");
    env.wait_quiet();
    abort_and_check(env, x, by_command, 3, 60, 14, what);
  endtask

  static task aborted_discarding(Env env);
    Login normal;
    Login ci;
    env.start();
    env.install(1, 24'h3E0601, env.param(.rx_size(256)), normal);
    env.install(2, 24'h3E0602, env.param(.rx_size(256), .ci(1)), ci);
    normal_two_open(env, normal, 16'h3A00, 1'b0);
    normal_two_open(env, normal, 16'h3A01, 1'b1);
    normal_rejected(env, normal, 16'h3A02, 1'b0);
    normal_rejected(env, normal, 16'h3A03, 1'b1);
    ci_gap(env, ci, 16'h3A10, 1'b0);
    ci_gap(env, ci, 16'h3A11, 1'b1);
    ci_rejected(env, ci, 16'h3A12, 1'b0);
    ci_rejected(env, ci, 16'h3A13, 1'b1);
    env.wait_quiet();
    env.check_counters();
  endtask

  // ---- Write errors on results ----------------------------------------------------------------
  // WRITE_ERROR of the entry of this type, RX_ID and SEQ_ID (any SEQ_ID when
  // seq_id is negative), or -1 when there is none
  static function int write_error_of(Env env, int kind, int rx_id, int seq_id);
    foreach (env.host.completions[i]) begin
      bit [255:0] e = env.host.completions[i];
      if (e[`CFX_CPL_TYPE] != kind || e[`CFX_CPL_RX_ID] != rx_id) continue;
      if (seq_id >= 0 && e[`CFX_CPL_SEQ_ID] != seq_id) continue;
      return int'(e[`CFX_CPL_FLAG_WRITE_ERROR]);
    end
    return -1;
  endfunction

  static function void expect_flag(Env env, Xchg x, int kind, int seq_id, int flag, string what);
    int seen = write_error_of(env, kind, x.rx_id, seq_id);
    env.check(seen == flag, $sformatf(
              "%s: entry type %02h of SEQ_ID %0d has WRITE_ERROR %0d, expected %0d (-1: no entry)",
              what,
              kind,
              seq_id,
              seen,
              flag
              ));
  endfunction

  // Sequence 1 loses SEQ_CNT 4 after a failed write in SEQ_CNT 1, so its
  // SEQ_DISCARDED carries the error and the next sequence does not
  static task error_discard_sequence(Env env, Login l, bit [15:0] ox_id);
    Xchg x;
    TestLib::open_posted(env, l, ox_id, POLICY_DISCARD_SEQ, 65536, x);
    env.wait_quiet();
    env.mem.add_error(x.pages[0] + 256 + 17, x.pages[0] + 256 + 17, 1'b1);
    run_frames(env, x, 1, 0, 3, 0, 1'b1, 0, "sequence 1");
    TestLib::expect_frame(env, frame(env, x, 1, 5, 256 * 5, 256, 0, 0), `CFX_DROP_DISCARD,
                          "sequence 1 after its gap");
    TestLib::expect_frame(env, frame(env, x, 1, 6, 256 * 6, 256, 1, 0), `CFX_DROP_DISCARD,
                          "sequence 1 end");
    run_frames(env, x, 2, 0, 2, 4096, 1'b1, 0, "sequence 2");
    TestLib::expect_frame(env, frame(env, x, 2, 3, 4096 + 768, 256, 1, 0), 0, "sequence 2 end");
    env.wait_quiet();
    env.mem.clear_errors();
    expect_flag(env, x, `CFX_CPL_SEQ_DISCARDED, 1, 1, "Discard Sequence, failed write");
    expect_flag(env, x, `CFX_CPL_SEQ_DELIVERED, 2, 0, "Discard Sequence, next sequence");
    expect_flag(env, x, `CFX_CPL_LOSS, 1, 0, "Discard Sequence, loss");
    env.close_exchange(x);
  endtask

  // Sequence 2 completes and is held behind sequence 1, whose write failed;
  // the gap in sequence 1 discards both
  static task error_discard_exchange(Env env, Login l, bit [15:0] ox_id);
    Xchg x;
    TestLib::open_posted(env, l, ox_id, POLICY_DISCARD_EXCH, 65536, x);
    env.wait_quiet();
    env.mem.add_error(x.pages[0] + 40, x.pages[0] + 40, 1'b1);
    run_frames(env, x, 1, 0, 1, 0, 1'b1, 0, "sequence 1");
    run_frames(env, x, 2, 0, 1, 4096, 1'b1, 0, "sequence 2");
    TestLib::expect_frame(env, frame(env, x, 2, 2, 4096 + 512, 256, 1, 0), 0,
                          "sequence 2 end, held");
    TestLib::expect_frame(env, frame(env, x, 1, 3, 768, 256, 0, 0), `CFX_DROP_DISCARD,
                          "sequence 1 after its gap");
    env.wait_quiet();
    env.mem.clear_errors();
    expect_flag(env, x, `CFX_CPL_SEQ_DISCARDED, 1, 1, "Discard Exchange, failed write");
    expect_flag(env, x, `CFX_CPL_SEQ_DISCARDED, 2, 0, "Discard Exchange, held sequence");
    env.close_exchange(x);
  endtask

  // The write of an open sequence fails and an abort closes it, so ABORTED
  // carries the error; after a delivered sequence reported it, ABORTED does not
  static task error_abort(Env env, Login l, bit [15:0] ox_id, bit delivered);
    Xchg   x;
    string what = delivered ? "ABTS after the delivered sequence" : "ABTS with the sequence open";
    TestLib::open_posted(env, l, ox_id, POLICY_PROCESS, 65536, x);
    env.wait_quiet();
    run_frames(env, x, 1, 0, 1, 0, 1'b1, 0, "sequence 1");
    TestLib::expect_frame(env, frame(env, x, 1, 2, 512, 256, 1, 0), 0, "sequence 1 end");
    env.mem.add_error(x.pages[0] + 1024 + 100, x.pages[0] + 1024 + 100, 1'b1);
    run_frames(env, x, 2, 0, 1, 1024, 1'b1, 0, "sequence 2");
    if (delivered)
      TestLib::expect_frame(env, frame(env, x, 2, 2, 1536, 256, 1, 0), 0, "sequence 2 end");
    env.wait_quiet();
    TestLib::expect_frame(env, TestLib::abts(env, x), 0, {what, ": ABTS"});
    env.wait_quiet();
    env.mem.clear_errors();
    expect_flag(env, x, `CFX_CPL_SEQ_DELIVERED, 1, 0, {what, ", sequence 1"});
    if (delivered) expect_flag(env, x, `CFX_CPL_SEQ_DELIVERED, 2, 1, {what, ", sequence 2"});
    expect_flag(env, x, `CFX_CPL_ABORTED, -1, !delivered, what);
    env.close_exchange(x);
  endtask

  static task write_error_results(Env env);
    Login l;
    env.start();
    env.install(1, 24'h3E0701, env.param(.rx_size(256)), l);
    error_discard_sequence(env, l, 16'h3B00);
    error_discard_exchange(env, l, 16'h3B01);
    error_abort(env, l, 16'h3B02, 1'b0);
    error_abort(env, l, 16'h3B03, 1'b1);
    env.wait_quiet();
    env.check_counters();
  endtask

  // Exchange A has a failed write in its open sequence 2 when exchange B of
  // another login, with the same OX_ID, discards its own sequence 2 after a
  // rejected frame. Only A reports the error.
  static task write_error_exchanges(Env env);
    Login la;
    Login lb;
    Xchg  a;
    Xchg  b;
    env.start();
    env.install(3, 24'h3E0703, env.param(), la);
    env.install(4, 24'h3E0704, env.param(.ci(1)), lb);
    TestLib::open_posted(env, la, 16'h0016, POLICY_DISCARD_SEQ, 8192, a);
    TestLib::open_posted(env, lb, 16'h0016, POLICY_DISCARD_EXCH, 2291, b);
    env.wait_quiet();
    env.mem.add_error(a.pages[0] + 1505 + 20, a.pages[0] + 1505 + 20, 1'b1);
    for (int cnt = 0; cnt < 5; cnt++)
      TestLib::expect_frame(env, frame(
                            env, a, 1, cnt, 335 * cnt, cnt == 4 ? 165 : 335, cnt == 4, cnt == 0), 0,
                            "exchange A, sequence 1");
    TestLib::expect_frame(env, frame(env, a, 2, 0, 1505, 265, 0, 1), 0,
                          "exchange A, sequence 2 first frame, failed write");
    TestLib::expect_frame(env, frame(env, b, 1, 1, 0, 1024, 0, 1), 0, "exchange B, sequence 1");
    TestLib::expect_frame(env, frame(env, b, 1, 2, 1024, 507, 1, 0), 0,
                          "exchange B, sequence 1 end");
    TestLib::expect_frame(env, frame(env, b, 2, 3, 1531, 1024, 0, 1), `CFX_DROP_OVERSIZE,
                          "exchange B, sequence 2 past its buffer");
    env.wait_quiet();
    TestLib::expect_frame(env, frame(env, a, 2, 1, 1770, 265, 1, 0), 0,
                          "exchange A, sequence 2 end");
    env.wait_quiet();
    env.mem.clear_errors();
    expect_flag(env, b, `CFX_CPL_SEQ_DISCARDED, 2, 0, "exchange B, sequence 2");
    expect_flag(env, a, `CFX_CPL_SEQ_DELIVERED, 2, 1, "exchange A, sequence 2");
    env.close_exchange(a);
    env.close_exchange(b);
    env.wait_quiet();
    env.check_counters();
  endtask

  // ---- Dispatch -----------------------------------------------------------------------------
  static task run(Env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "aborted_discarding": aborted_discarding(env);
      "write_error_results": write_error_results(env);
      "write_error_exchanges": write_error_exchanges(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
