// ============================================================================
// cfx_tb_tests_rx2.svh : discarding timeouts, aborts and reclaim at logins
// ============================================================================

class Rx2Tests;
  // ---- Completion lookups -----------------------------------------------------------
  // Exchange entries of one RX_ID from completion index from, in ring order
  static function void entries_of(Env env, int rx_id, int from, int kind, ref bit [255:0] list[$]);
    list.delete();
    for (int i = from; i < env.host.completions.size(); i++) begin
      bit [255:0] entry = env.host.completions[i];
      if (entry[`CFX_CPL_TYPE] >= `CFX_CPL_NEW_EXCHANGE &&
          entry[`CFX_CPL_TYPE] <= `CFX_CPL_TERMINATED && int'(entry[`CFX_CPL_RX_ID]) == rx_id &&
          (kind < 0 || int'(entry[`CFX_CPL_TYPE]) == kind))
        list.push_back(entry);
    end
  endfunction

  static function int count_of(Env env, int rx_id, int from, int kind);
    bit [255:0] list[$];
    entries_of(env, rx_id, from, kind, list);
    return list.size();
  endfunction

  // LOSS entries against a list of reason, first and last SEQ_CNT and SEQ_ID
  // (-1 for any), and no SEQ_CNT named by two entries
  static function void expect_losses(Env env, string label, int rx_id, int from, int want[$]);
    bit [255:0] got[$];
    int seen[int];
    entries_of(env, rx_id, from, `CFX_CPL_LOSS, got);
    env.check(got.size() == want.size() / 4, $sformatf(
              "%s: %0d LOSS entries, expected %0d", label, got.size(), want.size() / 4));
    foreach (got[i]) begin
      int reason = int'(got[i][`CFX_CPL_REASON]);
      int first = int'(got[i][`CFX_CPL_SEQ_CNT_FIRST]);
      int last = int'(got[i][`CFX_CPL_SEQ_CNT_LAST]);
      int count = (last - first + 1) & 16'hFFFF;
      if (4 * i + 3 < want.size())
        env.check(
            reason == want[4*i] && first == want[4*i+1] && last == want[4*i+2] &&
                (want[4*i+3] < 0 || int'(got[i][`CFX_CPL_SEQ_ID]) == want[4*i+3]),
            $sformatf(
            "%s: LOSS %0d is reason %0d SEQ_ID %02h SEQ_CNT %04h-%04h, expected reason %0d SEQ_CNT %04h-%04h",
            label,
            i,
            reason,
            got[i][`CFX_CPL_SEQ_ID],
            first,
            last,
            want[4*i],
            want[4*i+1],
            want[4*i+2]
            ));
      if (count > 32768) count = 0;
      for (int k = 0; k < count; k++) begin
        int cnt = (first + k) & 16'hFFFF;
        env.check(!seen.exists(cnt), $sformatf("%s: SEQ_CNT %04h reported twice", label, cnt));
        seen[cnt] = 1;
      end
    end
  endfunction

  // ---- Timeout of a discarding sequence -------------------------------------------------
  // One sequence of count frames, of which those listed in skip are never sent
  static task partial_sequence(Env env, Xchg x, int count, int skip[$], ref Frame frames[$],
                               ref Frame kept[$]);
    env.send_sequence(x, count * 512, 512, frames, 1, 1, 0);
    kept.delete();
    foreach (frames[i]) begin
      bit skipped = 1'b0;
      foreach (skip[k]) if (skip[k] == i) skipped = 1'b1;
      if (!skipped) kept.push_back(frames[i]);
    end
  endtask

  static task expect_sent(Env env, Frame f, int reason, string what);
    env.send_wait(f);
    env.wait_modeled(f);
    env.expect_drop(f, reason, what);
  endtask

  static task timeout_discarding(Env env);
    Login normal;
    Login ci;
    Xchg x;
    Frame frames[$];
    Frame kept[$];
    Frame lost[$];
    int mark;
    int want[$];

    TestLib::timeout_start(env, 8);
    env.install(20, 24'h5D0014, env.param(.edtov(20)), normal);
    env.install(21, 24'h5D0015, env.param(.ci(1), .edtov(20)), ci);

    // normal mode: gap, discarding, then the timeout writes its own LOSS
    TestLib::open_posted(env, normal, 16'h0D00, POLICY_DISCARD_SEQ, 65536, x);
    env.wait_quiet();
    mark = env.host.completions.size();
    partial_sequence(env, x, 5, '{2}, frames, kept);
    expect_sent(env, kept[0], 0, "first frame");
    expect_sent(env, kept[1], 0, "second frame");
    expect_sent(env, kept[2], `CFX_DROP_DISCARD, "frame after the gap");
    TestLib::wait_expired(env, x);
    env.wait_quiet();
    expect_sent(env, kept[3], `CFX_DROP_STALE, "end frame after the timeout");
    env.send_sequence(x, 2 * 512, 512, frames);
    TestLib::wait_all(env, frames);
    env.wait_quiet();
    expect_losses(env, "normal mode", x.rx_id, mark, '{1, 2, 2, 1, 4, 4, 4, 1});
    env.check(count_of(env, x.rx_id, mark, `CFX_CPL_SEQ_DISCARDED) == 1,
              "normal mode: one SEQ_DISCARDED expected");
    env.check(count_of(env, x.rx_id, mark, `CFX_CPL_SEQ_DELIVERED) == 1,
              "normal mode: the next sequence is delivered");
    env.close_exchange(x);

    // continuously increasing mode: the timeout LOSS covers the sequence lost
    // whole after it, so the next flagged frame reports no gap
    TestLib::open_posted(env, ci, 16'h0D10, POLICY_DISCARD_SEQ, 65536, x);
    env.wait_quiet();
    mark = env.host.completions.size();
    partial_sequence(env, x, 5, '{2}, frames, kept);
    expect_sent(env, kept[0], 0, "CI first frame");
    expect_sent(env, kept[1], 0, "CI second frame");
    expect_sent(env, kept[2], `CFX_DROP_DISCARD, "CI frame after the gap");
    TestLib::wait_expired(env, x);
    env.wait_quiet();
    expect_sent(env, kept[3], `CFX_DROP_STALE, "CI end frame after the timeout");
    env.send_sequence(x, 3 * 512, 512, lost, 1, 1, 0);
    env.send_sequence(x, 2 * 512, 512, frames);
    TestLib::wait_all(env, frames);
    foreach (frames[i]) env.expect_drop(frames[i], 0, "CI sequence after one lost whole");
    x.next_cnt += 2;
    x.next_seq_id++;
    env.send_sequence(x, 2 * 512, 512, frames);
    TestLib::wait_all(env, frames);
    env.wait_quiet();
    expect_losses(env, "CI discarding", x.rx_id, mark, '{1, 3, 3, 1, 4, 5, 5, 1, 1, 11, 12, -1});
    env.check(count_of(env, x.rx_id, mark, `CFX_CPL_SEQ_DISCARDED) == 1,
              "CI discarding: one SEQ_DISCARDED expected");
    env.check(count_of(env, x.rx_id, mark, `CFX_CPL_SEQ_DELIVERED) == 2,
              "CI discarding: two later sequences delivered");
    env.close_exchange(x);

    // the same with a sequence that has no loss before its timeout
    TestLib::open_posted(env, ci, 16'h0D20, POLICY_DISCARD_SEQ, 65536, x);
    env.wait_quiet();
    mark = env.host.completions.size();
    partial_sequence(env, x, 3, '{2}, frames, kept);
    expect_sent(env, kept[0], 0, "CI clean first frame");
    expect_sent(env, kept[1], 0, "CI clean second frame");
    TestLib::wait_expired(env, x);
    env.wait_quiet();
    env.send_sequence(x, 2 * 512, 512, lost, 1, 1, 0);
    env.send_sequence(x, 2 * 512, 512, frames);
    TestLib::wait_all(env, frames);
    env.wait_quiet();
    expect_losses(env, "CI clean", x.rx_id, mark, '{4, 3, 3, 1});
    env.check(count_of(env, x.rx_id, mark, `CFX_CPL_SEQ_DISCARDED) == 1,
              "CI clean: one SEQ_DISCARDED expected");
    env.close_exchange(x);

    // a discarding sequence ended by the next start, then a timeout of the new one
    TestLib::open_posted(env, ci, 16'h0D30, POLICY_DISCARD_SEQ, 65536, x);
    env.wait_quiet();
    mark = env.host.completions.size();
    partial_sequence(env, x, 4, '{1}, frames, kept);
    expect_sent(env, kept[0], 0, "CI first frame of the ended sequence");
    expect_sent(env, kept[1], `CFX_DROP_DISCARD, "CI frame after its gap");
    partial_sequence(env, x, 4, '{2, 3}, frames, kept);
    expect_sent(env, kept[0], 0, "CI start that ends the discarding sequence");
    expect_sent(env, kept[1], 0, "CI second frame of the new sequence");
    TestLib::wait_expired(env, x);
    env.wait_quiet();
    env.send_sequence(x, 2 * 512, 512, frames);
    TestLib::wait_all(env, frames);
    env.wait_quiet();
    expect_losses(env, "CI start after discarding", x.rx_id, mark,
                  '{1, 2, 2, 1, 1, 4, 4, 1, 4, 7, 7, 2});
    env.close_exchange(x);

    env.wait_quiet();
    env.check_counters();
  endtask

  // ---- Termination of an aborting exchange ----------------------------------------------
  // Bits of kind: 0 selects ABTS over ABORT_EXCHANGE, 1 re-login over remove,
  // 2 a login command after ABORTED is written
  static task abort_case(Env env, int kind);
    Login l;
    Xchg x;
    Xchg y;
    Frame frames[$];
    Frame f;
    int slot = 10 + kind;
    int result;
    int code;
    int mark;
    longint done_cycle;
    bit relogin = kind[1];
    bit late = kind[2];
    string label;
    bit [255:0] list[$];
    int aborted_at[$];
    int terminated_at[$];

    label = kind[0] ? "ABTS" : "ABORT_EXCHANGE";
    label = {label, relogin ? " then re-login" : " then remove"};
    if (late) label = {label, " after ABORTED"};
    env.mem.b_latency_min = 20;
    env.mem.b_latency_max = 60;
    env.install(slot, 24'h5E0000 + 24'(slot), env.param(), l);
    TestLib::open_posted(env, l, 16'h0E00 + 16'(kind), POLICY_PROCESS, 65536, x);
    TestLib::open_posted(env, l, 16'h0E40 + 16'(kind), POLICY_PROCESS, 65536, y);
    env.wait_quiet();
    mark = env.host.completions.size();

    // accepted frames whose write responses are still outstanding
    env.mem.b_latency_min = 2500;
    env.mem.b_latency_max = 2500;
    env.send_sequence(x, 4 * 1024, 1024, frames, 1, 1, 0);
    for (int i = 0; i < 3; i++) env.send(frames[i]);
    for (int i = 0; i < 3; i++) env.wait_done(frames[i]);
    repeat (40) @(negedge env.ctrl.clk);
    if (kind[0]) begin
      f = TestLib::abts(env, x);
      env.send_wait(f);
      env.expect_drop(f, 0, {label, ": ABTS"});
    end else begin
      env.exchange_command(`CFX_CMD_ABORT_EXCHANGE, x, result, 0);
      ReclaimTests::wait_consumed(env);
    end
    repeat (100) @(negedge env.ctrl.clk);
    env.mem.b_latency_min = 20;
    env.mem.b_latency_max = 60;
    if (late) begin
      longint started = TbStats::cycle;
      int written = 0;
      while (written == 0 && TbStats::cycle - started < 20000) begin
        @(negedge env.ctrl.clk);
        written = count_of(env, x.rx_id, mark, `CFX_CPL_ABORTED);
      end
      env.check(written == 1, {label, ": ABORTED not written before the login command"});
    end else begin
      env.check(count_of(env, x.rx_id, mark, `CFX_CPL_ABORTED) == 0, {
                label, ": ABORTED written before the data responses returned"});
    end

    // the login goes while the exchange is aborting
    ReclaimTests::login_op(env, relogin ? `CFX_LOGIN_OP_RELOGIN : `CFX_LOGIN_OP_REMOVE, slot, 0,
                           code, done_cycle);
    if (!late)
      env.check(env.mem.data_in_flight > 0, {
                label, ": write responses returned before the pass, so the case is not exercised"});
    env.wait_quiet(40000);

    // ABORTED, then TERMINATED, each once
    entries_of(env, x.rx_id, mark, -1, list);
    foreach (list[i]) begin
      if (list[i][`CFX_CPL_TYPE] == `CFX_CPL_ABORTED) aborted_at.push_back(i);
      if (list[i][`CFX_CPL_TYPE] == `CFX_CPL_TERMINATED) terminated_at.push_back(i);
    end
    env.check(
        aborted_at.size() == 1, $sformatf(
        "%s: %0d ABORTED entries for RX_ID %04h, expected 1", label, aborted_at.size(), x.rx_id));
    env.check(terminated_at.size() == 1, $sformatf(
              "%s: %0d TERMINATED entries for RX_ID %04h, expected 1",
              label,
              terminated_at.size(),
              x.rx_id
              ));
    if (aborted_at.size() == 1 && terminated_at.size() == 1)
      env.check(aborted_at[0] < terminated_at[0] && terminated_at[0] == list.size() - 1, $sformatf(
                "%s: entry %0d is ABORTED and entry %0d TERMINATED of %0d for RX_ID %04h, expected ABORTED then TERMINATED last",
                label,
                aborted_at[0],
                terminated_at[0],
                list.size(),
                x.rx_id
                ));
    env.check(count_of(env, y.rx_id, mark, `CFX_CPL_TERMINATED) == 1, {
              label, ": the other exchange of the login is not terminated once"});
    env.check(count_of(env, y.rx_id, mark, `CFX_CPL_ABORTED) == 0, {
              label, ": the other exchange of the login is reported ABORTED"});

    // frames of the old login after the pass
    f = env.data(x, x.next_seq_id, 16'h0, 0, 64, 1, 1);
    expect_sent(env, f, `CFX_DROP_NO_LOGIN, {label, ": frame of the old login"});
    env.close_exchange(x);
    env.close_exchange(y);
    env.wait_quiet();
    env.check_counters();
  endtask

  static task abort_terminate(Env env);
    env.reclaim_built = 1;
    env.start();
    for (int kind = 0; kind < 4; kind++) abort_case(env, kind);
    abort_case(env, 4 + 2);
    abort_case(env, 4 + 1);
    env.wait_quiet();
    env.check_counters();
  endtask

  // ---- CONCURRENT_SEQ at a re-login ------------------------------------------------------
  // Command frame that opens an exchange whose first sequence goes on
  static function Frame open_frame(Env env, Login l, bit [15:0] ox_id);
    Frame f = env.command_frame(l, ox_id, POLICY_PROCESS, 32);
    f.flags[FL_END_SEQ] = 1'b0;
    return f;
  endfunction

  static task reclaim_concurrent(Env env);
    localparam int Limit = 4;
    localparam int Filler = 1500;
    Login l;
    Xchg open_old[$];
    Xchg open_new[$];
    Xchg x;
    Frame burst[$];
    Frame f;
    int code;
    longint done_cycle;
    longint last_frame;

    env.reclaim_built = 1;
    env.start();
    env.install(5, 24'h5F0005, env.param(.concurrent(Limit)), l);

    // exchanges of the slot with no open sequence, so the pass runs long
    for (int i = 0; i < Filler; i++) env.send(env.command_frame(l, 16'h1000 + 16'(i), 0, 16));
    env.wait_quiet(400000);

    // the old login at its limit
    for (int i = 0; i < Limit; i++) begin
      x = new(l, 16'h0F00 + 16'(i), POLICY_PROCESS);
      TestLib::opener(env, x, open_frame(env, l, x.ox_id));
      x.next_seq_id = 8'h00;
      x.next_cnt = 16'h1;
      open_old.push_back(x);
    end
    f = open_frame(env, l, 16'h0F10);
    expect_sent(env, f, `CFX_DROP_REFUSED, "old login, one sequence over its limit");
    env.wait_quiet();

    // frames of the new login soon after the acceptance. The command can be
    // accepted some cycles after its register write, so the frames leave a
    // margin to be sure they follow it.
    fork
      ReclaimTests::login_op(env, `CFX_LOGIN_OP_RELOGIN, 5, 0, code, done_cycle);
      begin
        while (!ReclaimTests::go_written) @(negedge env.ctrl.clk);
        repeat (16) @(negedge env.ctrl.clk);
        for (int i = 0; i <= Limit; i++) begin
          f = open_frame(env, l, 16'h0F20 + 16'(i));
          burst.push_back(f);
          env.send(f);
        end
        f = env.data(open_old[0], 8'h00, 16'h1, 0, 64, 1, 0, 1, 0);
        burst.push_back(f);
        env.send(f);
        TestLib::wait_all(env, burst);
        last_frame = TbStats::cycle;
      end
    join
    env.check(last_frame + 60 < done_cycle, $sformatf(
              "the pass ended at cycle %0d, before the frames of the new login were in (cycle %0d)",
              done_cycle,
              last_frame
              ));
    $display("RESULT reclaim concurrent: DONE read %0d cycles after GO, frames in by %0d",
             done_cycle - ReclaimTests::go_cycle, last_frame - ReclaimTests::go_cycle);
    for (int i = 0; i < Limit; i++) begin
      env.check(burst[i].drop == 0 && burst[i].opened != 0, $sformatf(
                "new login, sequence %0d of %0d: the model does not open it", i + 1, Limit));
      x = new(l, burst[i].ox_id, POLICY_PROCESS);
      x.exch = burst[i].exch;
      x.next_seq_id = 8'h00;
      x.next_cnt = 16'h1;
      open_new.push_back(x);
    end
    env.expect_drop(burst[Limit], `CFX_DROP_REFUSED, "new login, one sequence over its limit");
    env.expect_drop(burst[Limit+1], `CFX_DROP_NO_LOGIN, "frame of the old login");
    env.wait_quiet(20000);
    if (tb_sb_errors() != 0) return;
    foreach (open_new[i]) env.wait_bound(open_new[i]);

    // an ended sequence makes room for exactly one more
    f = env.data(open_new[0], 8'h00, 16'h1, 0, 64, 1, 0, 1, 0);
    expect_sent(env, f, 0, "end of a sequence of the new login");
    f = open_frame(env, l, 16'h0F30);
    expect_sent(env, f, 0, "sequence in the place freed");
    f = open_frame(env, l, 16'h0F31);
    expect_sent(env, f, `CFX_DROP_REFUSED, "new login at its limit again");
    env.wait_quiet(400000);
    env.check_counters();
  endtask

  // ---- Exchange opening at a login command -------------------------------------------------
  // Drives f on the MAC port without the model, which takes it later in the
  // order the block showed
  static task drive_unmodeled(Env env, Frame f);
    int beats = (f.payload.size() + 31) / 32;
    bit ok;
    env.mac.transfer(f, 1'b1, -1, beats, ok);
    f.header_cycle = TbStats::cycle;
    for (int beat = 0; beat < beats; beat++) env.mac.transfer(f, 1'b0, beat, beats, ok);
    f.last_cycle = TbStats::cycle;
    env.mac.idle();
    f.done = 1'b1;
  endtask

  static function void model_whole(Frame f, MacDriver mac);
    mac.model_begin(f);
    mac.model_end(f);
    ref_dpi_frame_taken(TbStats::cycle);
  endfunction

  static task read_counts(Env env, output int no_login, output int no_exchange, output int taken);
    bit [31:0] value;
    env.reg_read(12'(`CFX_REG_DROP_BASE + 4 * `CFX_DROP_NO_LOGIN), value);
    no_login = int'(value);
    env.reg_read(12'(`CFX_REG_DROP_BASE + 4 * `CFX_DROP_NO_EXCHANGE), value);
    no_exchange = int'(value);
    env.reg_read(`CFX_REG_RX_FRAMES, value);
    taken = int'(value);
  endtask

  // Waits until the counters moved by one frame in all
  static task wait_counted(Env env, int base[3], output int delta[3]);
    longint started = TbStats::cycle;
    forever begin
      int now[3];
      read_counts(env, now[0], now[1], now[2]);
      foreach (delta[i]) delta[i] = now[i] - base[i];
      if (delta[0] + delta[1] + delta[2] != 0 || TbStats::cycle - started > 3000) break;
    end
  endtask

  // Outcome rank: 0 the frame saw the new state, 1 dropped in its window, 2
  // opened with the old generation and terminated
  static task open_window_case(Env env, Login l, bit relogin, int target, bit [15:0] ox_id,
                               output int offset, output int rank);
    Frame f;
    Frame probe;
    Xchg x;
    bit [31:0] status;
    bit [31:0] rdata;
    bit slverr;
    bit ok;
    int base[3];
    int delta[3];
    int probe_delta[3];
    int code;
    int expected;
    int op = relogin ? `CFX_LOGIN_OP_RELOGIN : `CFX_LOGIN_OP_REMOVE;
    int go_wait = target >= 2 ? target - 2 : 0;
    int frame_wait = target >= 2 ? 0 : 2 - target;
    int mark;
    longint go_cycle;
    longint started;
    string label;

    env.wait_quiet();
    env.host.polling = 1'b0;
    repeat (40) @(negedge env.ctrl.clk);
    mark = env.host.completions.size();
    read_counts(env, base[0], base[1], base[2]);
    env.reg_write(`CFX_REG_LOGIN_S_ID, 32'h0);
    env.reg_write(`CFX_REG_LOGIN_PARAM_LO, 32'h0);
    env.reg_write(`CFX_REG_LOGIN_PARAM_HI, 32'h0);

    // the block writes nothing until the model has the order
    env.mem.aw_ready_percent = 0;
    f = env.command_frame(l, ox_id, POLICY_PROCESS);
    @(negedge env.ctrl.clk);
    fork
      begin
        repeat (go_wait) @(negedge env.ctrl.clk);
        env.apb.access(1'b1, `CFX_REG_LOGIN_CMD,
                       (32'h1 << `CFX_LOGIN_CMD_GO) | (32'(l.slot) << 16) | 32'(op), rdata, slverr,
                       ok);
        go_cycle = TbStats::cycle;
      end
      begin
        repeat (frame_wait) @(negedge env.ctrl.clk);
        drive_unmodeled(env, f);
      end
    join
    offset = int'(go_cycle - f.header_cycle);
    label = relogin ? "re-login" : "remove";
    label = {
      label,
      $sformatf(
          " accepted %0d cycles from the header transfer (last transfer %0d)",
          offset,
          f.last_cycle - f.header_cycle
      )
    };
    started = TbStats::cycle;
    do begin
      env.reg_read(`CFX_REG_LOGIN_STATUS, status);
      if (TbStats::cycle - started > 50000) env.fatal({label, ": login command never done"});
    end while (status[`CFX_LOGIN_STATUS_BUSY] || !status[`CFX_LOGIN_STATUS_DONE]);
    wait_counted(env, base, delta);

    // a frame without the first sequence flag tells the old exchange from the new
    if (relogin && delta[2] == 1) begin
      int after[3];
      probe = env.command_frame(l, ox_id, POLICY_PROCESS, 0);
      probe.flags[FL_FIRST_SEQ] = 1'b0;
      probe.seq_id = 8'h01;
      probe.seq_cnt = 16'h0;
      read_counts(env, after[0], after[1], after[2]);
      @(negedge env.ctrl.clk);
      drive_unmodeled(env, probe);
      wait_counted(env, after, probe_delta);
    end

    // after a remove the window and a later header pass look alike and
    // leave the same state, so both count as not opened
    if (delta[0] == 1 && delta[1] == 0 && delta[2] == 0) rank = relogin ? 1 : 0;
    else if (delta[2] == 1 && delta[0] == 0 && delta[1] == 0 && !relogin) rank = 2;
    else if (delta[2] == 1 && probe_delta[1] == 1) rank = 2;
    else if (delta[2] == 1 && probe_delta[2] == 1) rank = 0;
    else begin
      rank = -1;
      env.error($sformatf(
                "%s: no outcome of the specification (NO_LOGIN %0d, NO_EXCHANGE %0d, frames %0d; probe NO_LOGIN %0d NO_EXCHANGE %0d frames %0d)",
                label,
                delta[0],
                delta[1],
                delta[2],
                probe_delta[0],
                probe_delta[1],
                probe_delta[2]
                ));
    end

    // the model takes the frame and the command in that order
    if (rank == 2) model_whole(f, env.mac);
    else if (rank == 1 || (rank == 0 && !relogin && offset >= 0)) env.mac.model_begin(f);
    expected = ref_dpi_login_command(op, l.slot, 0, 0);
    if (rank == 1 || (rank == 0 && !relogin && offset >= 0)) begin
      env.mac.model_end(f);
      ref_dpi_frame_taken(TbStats::cycle);
    end else if (rank != 2) begin
      model_whole(f, env.mac);
    end
    if (probe != null) model_whole(probe, env.mac);
    code = int'(status[`CFX_LOGIN_STATUS_ERROR]);
    env.check(code == expected, $sformatf("%s: login error %0d, expected %0d", label, code, expected
              ));

    env.mem.aw_ready_percent = 100;
    env.host.polling = 1'b1;
    env.wait_quiet();
    if (rank == 2 || (rank == 0 && relogin)) begin
      env.check(f.opened != 0, {label, ": the model opens no exchange"});
      x = new(l, ox_id, POLICY_PROCESS);
      x.exch = f.exch;
      env.wait_bound(x);
      if (rank == 2)
        env.check(count_of(env, x.rx_id, mark, `CFX_CPL_TERMINATED) == 1, {
                  label, ": old exchange not terminated once"});
      else
        env.check(count_of(env, x.rx_id, mark, `CFX_CPL_TERMINATED) == 0, {
                  label, ": exchange of the new login terminated"});
      env.close_exchange(x);
    end
    env.wait_quiet();
    $display("RESULT open window: %s: outcome %0d", label, rank);
  endtask

  // Outcomes by offset, in increasing order of the offset
  static function void check_order(Env env, string label, int ranks[int]);
    int last = 0;
    int offsets[$];
    bit old_seen = 1'b0;
    for (int offset = -64; offset <= 256; offset++)
    if (ranks.exists(offset)) offsets.push_back(offset);
    foreach (offsets[i]) begin
      int offset = offsets[i];
      int rank = ranks[offset];
      if (rank < 0) continue;
      env.check(rank >= last, $sformatf(
                "%s: outcome %0d at offset %0d after outcome %0d at an earlier offset",
                label,
                rank,
                offset,
                last
                ));
      if (rank > last) last = rank;
      if (rank == 2) old_seen = 1'b1;
    end
    env.check(offsets.size() != 0 && ranks[offsets[0]] == 0, $sformatf(
              "%s: a command accepted 12 cycles before the header is not seen by the frame", label
              ));
    env.check(old_seen, $sformatf("%s: no offset opened the exchange with the old generation", label
              ));
  endfunction

  static task reclaim_open_window(Env env);
    Login l;
    int   relogin_ranks[int];
    int   remove_ranks [int];
    env.reclaim_built = 1;
    env.start();
    env.install(6, 24'h600006, env.param(), l);
    for (int relogin = 1; relogin >= 0; relogin--) begin
      for (int target = -12; target <= 40; target++) begin
        int offset;
        int rank;
        open_window_case(env, l, relogin[0], target, 16'h2000 + 16'(relogin * 64 + target + 12),
                         offset, rank);
        if (relogin != 0) begin
          if (relogin_ranks.exists(offset) && relogin_ranks[offset] != rank)
            env.error(
                $sformatf(
                "re-login at offset %0d: outcomes %0d and %0d", offset, relogin_ranks[offset], rank
                ));
          relogin_ranks[offset] = rank;
        end else begin
          if (remove_ranks.exists(offset) && remove_ranks[offset] != rank)
            env.error(
                $sformatf(
                "remove at offset %0d: outcomes %0d and %0d", offset, remove_ranks[offset], rank));
          remove_ranks[offset] = rank;
          env.install(6, 24'h600006, env.param(), l);
        end
      end
    end
    check_order(env, "re-login", relogin_ranks);
    check_order(env, "remove", remove_ranks);
    env.wait_quiet();
    env.check_counters();
  endtask

  // ---- Reclaim pass time under map updates -------------------------------------------------
  static int rx_transfers;
  static bit counting;

  static task count_transfers(Env env);
    forever begin
      @(posedge env.ctrl.clk);
      if (counting && env.rx.valid === 1'b1 && env.rx.ready === 1'b1) rx_transfers++;
    end
  endtask

  // Re-login with DONE timed at the irq pin
  static task timed_relogin(Env env, int slot, output longint go_cycle, output longint done_cycle);
    int expected;
    longint started;
    env.reg_write(`CFX_REG_IRQ_MASK, 32'h1 << `CFX_IRQ_LOGIN_DONE);
    env.reg_write(`CFX_REG_IRQ_STATUS, 32'h1 << `CFX_IRQ_LOGIN_DONE);
    env.reg_write(`CFX_REG_LOGIN_S_ID, 32'h0);
    env.reg_write(`CFX_REG_LOGIN_PARAM_LO, 32'h0);
    env.reg_write(`CFX_REG_LOGIN_PARAM_HI, 32'h0);
    expected = ref_dpi_login_command(`CFX_LOGIN_OP_RELOGIN, slot, 0, 0);
    env.reg_write(`CFX_REG_LOGIN_CMD,
                  (32'h1 << `CFX_LOGIN_CMD_GO) | (32'(slot) << 16) | `CFX_LOGIN_OP_RELOGIN);
    go_cycle = TbStats::cycle;
    started  = TbStats::cycle;
    while (env.apb_if.irq !== 1'b1) begin
      @(posedge env.ctrl.clk);
      if (TbStats::cycle - started > 100000) env.fatal("login done interrupt never raised");
    end
    done_cycle = TbStats::cycle;
    env.reg_write(`CFX_REG_IRQ_STATUS, 32'h1 << `CFX_IRQ_LOGIN_DONE);
    env.reg_write(`CFX_REG_IRQ_MASK, 32'h0);
    if (expected != 0)
      env.error($sformatf("re-login of slot %0d: model error %0d", slot, expected));
  endtask

  static task reclaim_updates(Env env);
    localparam int Requests = 96;
    localparam int Pool = 600;
    localparam int Fixed = 50;
    Login quiet;
    Login walked;
    Login busy;
    Login other;
    Xchg pool[$];
    Xchg x;
    Frame opens[$];
    Frame f;
    int close_tags[$];
    longint close_cycles[$];
    bit close_done_at_go[$];
    longint go_cycle;
    longint done_cycle;
    int bound;
    int updates;
    int closes;
    int opened;
    bit stop;

    env.reclaim_built = 1;
    env.start();
    fork
      count_transfers(env);
    join_none
    env.install(7, 24'h610007, env.param(), quiet);
    env.install(9, 24'h610009, env.param(), walked);
    env.install(8, 24'h610008, env.param(), other);
    env.install(10, 24'h61000A, env.param(), busy);

    // exchanges of the quiet slot and of another one spread over the rows
    for (int i = 0; i < Requests; i++) begin
      env.send(env.command_frame(quiet, 16'h3000 + 16'(i), POLICY_PROCESS, 0));
      env.send(env.command_frame(busy, 16'h3000 + 16'(i), POLICY_PROCESS, 0));
      for (int k = 0; k < Pool / Requests + 1; k++) begin
        if (pool.size() == Pool) break;
        f = env.command_frame(other, 16'h4000 + 16'(pool.size()), POLICY_PROCESS, 0);
        x = new(other, f.ox_id, POLICY_PROCESS);
        env.send(f);
        env.wait_modeled(f);
        x.exch = f.exch;
        pool.push_back(x);
      end
    end
    env.wait_quiet(400000);
    foreach (pool[i]) env.wait_bound(pool[i]);
    pool.sort() with (item.rx_id);

    // a pass with no traffic
    timed_relogin(env, 7, go_cycle, done_cycle);
    bound = Fixed + env.exch_count / 16 + 16 + Requests;
    $display(
        "RESULT reclaim updates: quiet pass, %0d requests, DONE %0d cycles after GO, bound %0d",
        Requests, done_cycle - go_cycle, bound);
    env.check(done_cycle - go_cycle <= bound, $sformatf(
              "quiet pass with %0d requests: DONE %0d cycles after GO, bound %0d",
              Requests,
              done_cycle - go_cycle,
              bound
              ));
    env.wait_quiet(100000);

    // a pass with neither requests nor updates
    timed_relogin(env, 9, go_cycle, done_cycle);
    bound = Fixed + env.exch_count / 16 + 16;
    $display("RESULT reclaim updates: empty pass, DONE %0d cycles after GO, bound %0d",
             done_cycle - go_cycle, bound);
    env.check(done_cycle - go_cycle <= bound, $sformatf(
              "empty pass: DONE %0d cycles after GO, bound %0d", done_cycle - go_cycle, bound));
    env.wait_quiet(100000);

    // closes timed to meet the walk of a pass that sends no request: one
    // exchange in every third row, in row order, posted with the command
    begin
      Xchg kept[$];
      int aligned = 0;
      int row = -3;
      int size = 1 << env.host.cmd_log2;
      longint list;
      foreach (pool[i]) begin
        if (pool[i].rx_id / 16 >= row + 3 && aligned < 24) begin
          longint entry = CMD_BASE + 64 * env.host.cmd_producer;
          longint none[$];
          row = pool[i].rx_id / 16;
          for (int b = 0; b < 64; b++) tb_mem_host_write(entry + b, 0);
          env.host.write_bytes(entry + 0, `CFX_CMD_CLOSE_EXCHANGE, 1);
          env.host.write_bytes(entry + 2, pool[i].rx_id, 2);
          env.host.write_bytes(entry + 4, env.tag_next, 4);
          list = env.host.alloc_list(0);
          env.host.write_bytes(entry + 20, list, 8);
          env.host.model_command(`CFX_CMD_CLOSE_EXCHANGE, pool[i].rx_id, env.tag_next++, 0, 0, 0, 0,
                                 none, list, 1'b0, 1'b0);
          env.host.cmd_producer = (env.host.cmd_producer + 1) % size;
          aligned++;
        end else begin
          kept.push_back(pool[i]);
        end
      end
      pool = kept;
      env.reg_write(`CFX_REG_CMD_PRODUCER, 32'(env.host.cmd_producer));
      timed_relogin(env, 9, go_cycle, done_cycle);
      bound = Fixed + env.exch_count / 16 + 16 + 2 * aligned;
      $display(
          "RESULT reclaim updates: %0d closes in every third row at the pass start, DONE %0d cycles after GO, bound %0d",
          aligned, done_cycle - go_cycle, bound);
      env.check(done_cycle - go_cycle <= bound, $sformatf(
                "pass with %0d closes at its start and no request: DONE %0d cycles after GO, bound %0d",
                aligned,
                done_cycle - go_cycle,
                bound
                ));
      env.wait_quiet(100000);
    end

    // opens and closes of another slot during a pass that sends no request,
    // at the rate the ports allow
    stop = 1'b0;
    rx_transfers = 0;
    counting = 1'b1;
    fork
      begin
        for (int i = 0; !stop && i < 1200; i++) begin
          f = env.command_frame(other, 16'h6000 + 16'(i), POLICY_PROCESS, 0);
          opens.push_back(f);
          env.send(f);
          while (env.mac.queue.num() > 4) @(negedge env.ctrl.clk);
        end
      end
      begin
        foreach (pool[i]) begin
          longint none[$];
          if (stop) break;
          close_tags.push_back(env.tag_next);
          close_done_at_go.push_back(1'b0);
          env.host.submit(`CFX_CMD_CLOSE_EXCHANGE, pool[i].rx_id, env.tag_next++, 0, 0, 0, 0, none);
          close_cycles.push_back(TbStats::cycle);
        end
      end
      begin
        repeat (300) @(negedge env.ctrl.clk);
        foreach (close_tags[i]) close_done_at_go[i] = tb_sb_command_result(close_tags[i]) >= 0;
        timed_relogin(env, 9, go_cycle, done_cycle);
        stop = 1'b1;
      end
    join
    counting = 1'b0;
    env.wait_quiet(400000);

    // updates offered during the pass, counted from the ports with a margin
    opened = 0;
    foreach (opens[i])
      if (opens[i].opened != 0 && opens[i].header_cycle != 0 &&
        opens[i].header_cycle + 64 >= go_cycle && opens[i].header_cycle <= done_cycle)
        opened++;
    closes = 0;
    foreach (close_tags[i]) if (!close_done_at_go[i] && close_cycles[i] <= done_cycle) closes++;
    updates = opened + closes;
    bound   = Fixed + env.exch_count / 16 + 16 + 2 * updates;
    $display(
        "RESULT reclaim updates: %0d opens and %0d closes offered, no request, %0d receive transfers; DONE %0d cycles after GO, bound %0d",
        opened, closes, rx_transfers, done_cycle - go_cycle, bound);
    env.check(opened + closes > 0, "no map update was offered during the pass");
    env.check(done_cycle - go_cycle <= bound, $sformatf(
              "pass with %0d map updates and no request: DONE %0d cycles after GO, bound %0d",
              updates,
              done_cycle - go_cycle,
              bound
              ));

    // the same traffic with requests: the time the context pipeline holds a
    // request has no bound of its own, so this pass is only measured
    stop = 1'b0;
    opens.delete();
    fork
      begin
        for (int i = 0; !stop && i < 1200; i++) begin
          f = env.command_frame(other, 16'h8000 + 16'(i), POLICY_PROCESS, 0);
          opens.push_back(f);
          env.send(f);
          while (env.mac.queue.num() > 4) @(negedge env.ctrl.clk);
        end
      end
      begin
        repeat (300) @(negedge env.ctrl.clk);
        timed_relogin(env, 10, go_cycle, done_cycle);
        stop = 1'b1;
      end
    join
    env.wait_quiet(400000);
    opened = 0;
    foreach (opens[i])
      if (opens[i].opened != 0 && opens[i].header_cycle != 0 &&
        opens[i].header_cycle + 64 >= go_cycle && opens[i].header_cycle <= done_cycle)
        opened++;
    $display("RESULT reclaim updates: %0d opens offered, %0d requests; DONE %0d cycles after GO",
             opened, Requests, done_cycle - go_cycle);
    env.check_counters();
  endtask

  // ---- Dispatch ---------------------------------------------------------------------------
  static task run(Env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "timeout_discarding": timeout_discarding(env);
      "abort_terminate": abort_terminate(env);
      "reclaim_concurrent": reclaim_concurrent(env);
      "reclaim_open_window": reclaim_open_window(env);
      "reclaim_updates": reclaim_updates(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
