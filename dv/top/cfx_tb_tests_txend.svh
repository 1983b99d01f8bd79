// ============================================================================
// cfx_tb_tests_txend.svh : transmit ends against receive rate and SEQ_CNT
// ============================================================================

class TxEndTests;
  static bit [15:0] ox_next = 16'h7000;

  // ---- Helpers ------------------------------------------------------------------------------
  static function Frame frame(Env env, Xchg x, int seq_id, int cnt, longint offset, int length,
                              bit end_seq, bit sof);
    return env.data(x, 8'(seq_id), 16'(cnt), offset, length, end_seq, sof);
  endfunction

  static function string policy_name(int policy);
    if (policy == POLICY_PROCESS) return "Process";
    if (policy == POLICY_DISCARD_SEQ) return "Discard Sequence";
    return "Discard Exchange";
  endfunction

  static function real ratio(longint taken, longint offered);
    return offered <= 0 ? 0.0 : real'(taken) / real'(offered);
  endfunction

  // Exchange opened by a command that keeps the initiative with the peer
  static task open_peer_initiative(Env env, Login l, bit [15:0] ox_id, int length, output Xchg x);
    Frame f = env.command_frame(l, ox_id, POLICY_PROCESS, 16);
    int   result;
    f.flags[FL_SEQ_INIT] = 1'b0;
    x = new(l, ox_id, POLICY_PROCESS);
    TestLib::opener(env, x, f);
    if (x.exch < 0) return;
    x.next_seq_id = 8'h01;
    x.next_cnt = 16'h0001;
    env.post_buffer(x, length, result);
    env.check(result == 0, $sformatf(
              "POST_BUFFER for OX_ID %04h failed with reason %0d", ox_id, result));
  endtask

  // TX_DONE of the command with this tag, or -1
  static function int tx_done_of(Env env, int tag);
    foreach (env.host.completions[i]) begin
      bit [255:0] e = env.host.completions[i];
      if (e[`CFX_CPL_TYPE] == `CFX_CPL_TX_DONE && e[`CFX_CPL_CMD_TAG] == 32'(tag)) return i;
    end
    return -1;
  endfunction

  static task wait_tx_started(Env env, string what);
    bit [31:0] status;
    longint started = TbStats::cycle;
    do begin
      env.reg_read(TxTests::REG_TX_STATUS, status);
      if (TbStats::cycle - started > 20000) begin
        env.error({what, ": the SEND_SEQUENCE did not start within 20,000 cycles"});
        return;
      end
    end while (status[21:16] == 0);
  endtask

  static task wait_results(Env env, int tags[$], int limit = 400000);
    longint started = TbStats::cycle;
    foreach (tags[i]) begin
      while (tb_sb_command_result(
          tags[i]
      ) < 0) begin
        @(negedge env.ctrl.clk);
        if (TbStats::cycle - started > limit) return;
      end
    end
  endtask

  // ============================================================================
  // Receive rate while last-sequence transmit ends run
  // ============================================================================
  localparam int RateRounds = 12;
  localparam int RateSenders = 160;
  localparam int RateReceivers = 32;
  localparam int RateBuffer = 256 * 1024;
  localparam int RatePageShift = 16;
  localparam int RateTrigger = 2000;
  // Commands are posted 6 cycles apart, so that the transmit sequences end
  // about every 8 cycles once the command intake and reads have filled.
  localparam int RateSpacing = 6;
  localparam int RateCommand = 128;

  static task open_senders(Env env, Login l, ref Xchg senders[$]);
    senders.delete();
    for (int i = 0; i < RateSenders; i++) begin
      Xchg one;
      TxTests::open_tx(env, l, ox_next++, one);
      senders.push_back(one);
    end
  endtask

  // Receive sequences queued back to back; after RateTrigger transfers one
  // SEND_SEQUENCE per sender, RateSpacing cycles apart. The transmit window
  // runs from the first transmit transfer to the last TX_DONE written.
  // Plusargs rate_by_key (frames name their exchange by key) and
  // rate_spacing=<cycles> change the load for a sweep.
  static task rate_phase(Env env, Xchg senders[$], Xchg receivers[$], int flags, string label);
    Frame   all            [$];
    Frame   more           [$];
    int     tags           [$];
    int     frame_bytes;
    bit     by_rx_id;
    longint transfers_base;
    longint window_offered;
    longint window_taken;
    longint window_start;
    longint window_end;
    longint submit_start;
    longint submit_end;
    real    window_rate;
    real    total_rate;

    frame_bytes = env.max_payload < 512 ? env.max_payload : 512;
    by_rx_id = !$test$plusargs("rate_by_key");
    for (int round = 0; round < RateRounds; round++) begin
      foreach (receivers[i]) begin
        env.send_sequence(receivers[i], 4 * frame_bytes, frame_bytes, more, by_rx_id, 1, 0);
        foreach (more[k]) all.push_back(more[k]);
      end
    end

    TbStats::rx_offered = 0;
    TbStats::rx_taken   = 0;
    TbStats::rx_window  = 1'b1;
    foreach (all[i]) env.send(all[i]);
    while (TbStats::rx_taken < RateTrigger) @(negedge env.ctrl.clk);

    transfers_base = TxSink::transfers;
    submit_start   = TbStats::cycle;
    fork
      begin
        int spacing = RateSpacing;
        void'($value$plusargs("rate_spacing=%d", spacing));
        foreach (senders[i]) begin
          int tag;
          while (TbStats::cycle < submit_start + spacing * i) @(negedge env.ctrl.clk);
          TxTests::send_sequence(env, senders[i], RateCommand, flags, tag);
          tags.push_back(tag);
        end
        submit_end = TbStats::cycle;
      end
      begin
        while (TxSink::transfers == transfers_base) @(negedge env.ctrl.clk);
        window_start   = TbStats::cycle;
        window_offered = TbStats::rx_offered;
        window_taken   = TbStats::rx_taken;
      end
    join
    wait_results(env, tags);
    window_end     = TbStats::cycle;
    window_offered = TbStats::rx_offered - window_offered;
    window_taken   = TbStats::rx_taken - window_taken;
    env.wait_done(all[all.size()-1], 4000000);
    TbStats::rx_window = 1'b0;

    window_rate = ratio(window_taken, window_offered);
    total_rate = ratio(TbStats::rx_taken, TbStats::rx_offered);
    $display(
        "RESULT rx_rate_last_seq %s: transmit window %0.4f (%0d transfers in %0d cycles with s_rx_valid high, %0d cycles from the first transmit transfer to the last TX_DONE), whole traffic %0.4f (%0d in %0d), %0d receive frames, %0d commands over %0d cycles, first transmit transfer %0d cycles after the first command",
        label, window_rate, window_taken, window_offered, window_end - window_start, total_rate,
        TbStats::rx_taken, TbStats::rx_offered, all.size(), tags.size(), submit_end - submit_start,
        window_start - submit_start);
    env.check(window_taken == window_offered, $sformatf(
              "%s: receive rate %0.4f while the transmit sequences run (%0d transfers in %0d cycles), target 1",
              label,
              window_rate,
              window_taken,
              window_offered
              ));
    env.check(TbStats::rx_taken == TbStats::rx_offered, $sformatf(
              "%s: receive rate %0.4f over the whole receive traffic (%0d transfers in %0d cycles), target 1",
              label,
              total_rate,
              TbStats::rx_taken,
              TbStats::rx_offered
              ));

    foreach (tags[i]) TxTests::expect_result(env, tags[i], TxTests::TX_SENT, label, 400000);
    env.wait_quiet(400000);
    foreach (all[i])
      env.check(all[i].drop == REF_ACCEPT, $sformatf(
                "%s: the model drops receive frame %0d (%s)", label, i, all[i].describe()));
    foreach (tags[i]) begin
      int index = tx_done_of(env, tags[i]);
      bit ended = 1'b0;
      if (index >= 0) ended = env.host.completions[index][`CFX_CPL_FLAG_EXCH_ENDED];
      env.check(index >= 0 && ended == ((flags & TxTests::TXF_LAST_SEQ) != 0), $sformatf(
                "%s: TX_DONE of OX_ID %04h %s, EXCH_ENDED %0d",
                label,
                senders[i].ox_id,
                index >= 0 ? "seen" : "missing",
                ended
                ));
    end
  endtask

  static task rx_rate_last_seq(Env env);
    Login sender;
    Login receiver;
    Xchg senders[$];
    Xchg receivers[$];
    int frame_bytes = env.max_payload < 512 ? env.max_payload : 512;
    TbStats::watchdog = 20_000_000;
    TxTests::begin_test(env);
    TxSink::ready_percent = 100;
    TxSink::keep_log = 1'b0;
    env.mac.keep_history = 1'b0;
    env.mem.r_latency_min = 16;
    env.mem.r_latency_max = 16;
    env.mem.b_latency_min = 60;
    env.mem.b_latency_max = 60;
    env.install(1, 24'h3C0001, env.param(), sender);
    env.install(2, 24'h3C0002, env.param(), receiver);
    for (int i = 0; i < RateReceivers; i++) begin
      Xchg one;
      TestLib::open_posted(env, receiver, ox_next++, POLICY_PROCESS, RateBuffer, one,
                           RatePageShift);
      receivers.push_back(one);
    end
    env.wait_quiet();

    open_senders(env, sender, senders);
    rate_phase(env, senders, receivers, TxTests::TXF_LAST_SEQ, $sformatf(
               "%0d-byte frames, SEND_SEQUENCE with LAST_SEQ", frame_bytes));

    // ended exchanges are closed, so the smallest build has room for new ones
    foreach (senders[i]) env.close_exchange(senders[i]);
    env.wait_quiet();
    open_senders(env, sender, senders);
    rate_phase(env, senders, receivers, 0, $sformatf(
               "%0d-byte frames, SEND_SEQUENCE flags clear", frame_bytes));

    foreach (senders[i]) env.close_exchange(senders[i]);
    foreach (receivers[i]) env.close_exchange(receivers[i]);
    TxTests::check_registers(env);
    env.check_counters();
  endtask

  // ============================================================================
  // Next SEQ_CNT after a transmit end
  // ============================================================================
  // Continuously increasing SEQ_CNT, CONCURRENT_SEQ 1, OPEN_PER_EXCH 2. A's
  // open sequence makes X's SEQ_ID 1 a refused sequence, and the transmit end
  // on X sets the next SEQ_CNT to 5 before that sequence opens.
  static task stale_setup(Env env, int slot, int policy, output Login l, output Xchg a,
                          output Xchg x);
    bit [23:0] s_id = 24'h3C1000 + 24'(slot);
    env.install(slot, s_id, env.param(
                .rx_size(env.max_payload), .concurrent(1), .per_exch(2), .ci(1)), l);
    open_peer_initiative(env, l, ox_next++, 65536, a);
    TestLib::open_posted(env, l, ox_next++, policy, 65536, x);
    x.next_cnt = 16'h0001;
    env.wait_quiet(20000);
  endtask

  // Step 3: three frames from SEQ_CNT 2
  static task check_tx_done(Env env, Xchg x, int tag, string what);
    int index = tx_done_of(env, tag);
    if (index < 0) begin
      env.error({what, ": no TX_DONE"});
    end else begin
      bit [255:0] e = env.host.completions[index];
      $display("RESULT %s: TX_DONE SEQ_CNT %04h..%04h", what, e[`CFX_CPL_SEQ_CNT_FIRST],
               e[`CFX_CPL_SEQ_CNT_LAST]);
      env.check(e[`CFX_CPL_SEQ_CNT_FIRST] == 16'h0002 && e[`CFX_CPL_SEQ_CNT_LAST] == 16'h0004,
                $sformatf(
                "%s: TX_DONE SEQ_CNT %04h..%04h, expected 0002..0004",
                what,
                e[`CFX_CPL_SEQ_CNT_FIRST],
                e[`CFX_CPL_SEQ_CNT_LAST]
                ));
    end
  endtask

  // Step 5 outcome of the refused SEQ_ID 1, printed; the scoreboard holds
  // the entry to the model
  static function void show_sequence(Env env, Xchg x, int mark, string what);
    int delivered = SeqTests::find(env, `CFX_CPL_SEQ_DELIVERED, x.rx_id, 1, -1, mark);
    int discarded = SeqTests::find(env, `CFX_CPL_SEQ_DISCARDED, x.rx_id, 1, -1, mark);
    if (delivered >= 0) begin
      bit [255:0] e = env.host.completions[delivered];
      $display("RESULT %s: SEQ_DELIVERED SEQ_ID 01 %04h..%04h LOSS %0d", what,
               e[`CFX_CPL_SEQ_CNT_FIRST], e[`CFX_CPL_SEQ_CNT_LAST], e[`CFX_CPL_FLAG_LOSS]);
    end else if (discarded >= 0) begin
      bit [255:0] e = env.host.completions[discarded];
      $display("RESULT %s: SEQ_DISCARDED SEQ_ID 01 %04h..%04h", what, e[`CFX_CPL_SEQ_CNT_FIRST],
               e[`CFX_CPL_SEQ_CNT_LAST]);
    end else begin
      $display("RESULT %s: no SEQ_DELIVERED or SEQ_DISCARDED of SEQ_ID 01", what);
    end
  endfunction

  // Step 6: SEQ_ID 2, SEQ_CNT 4 with the start and end flags at offset 4,096
  // of X's buffer, dropped with reason and never written. The frame carries
  // 8 bytes, not 64, because the scoreboard prints one error per byte written
  // and a known failure must print every error it counts.
  localparam int LastBytes = 8;

  static task last_frame(Env env, Xchg x, int mark, int reason, string what);
    Frame f = frame(env, x, 2, 4, 4096, LastBytes, 1, 1);
    int count_before;
    int count_after;
    int index;
    int written = 0;
    string reason_name = reason == `CFX_DROP_STALE ? "STALE" : "DISCARD";
    SeqTests::read_drop(env, reason, count_before);
    TestLib::expect_frame(env, f, reason, {what, ": SEQ_ID 2 SEQ_CNT 4"});
    env.wait_quiet(20000);
    SeqTests::read_drop(env, reason, count_after);
    for (int i = 0; i < LastBytes; i++) written += tb_mem_writes(x.pages[1] + i) != 0;
    index = SeqTests::find(env, `CFX_CPL_SEQ_DELIVERED, x.rx_id, 2, -1, mark);
    $display("RESULT %s: SEQ_ID 2 SEQ_CNT 4: DROP_COUNT[%s] +%0d, %0d bytes written, %s", what,
             reason_name, count_after - count_before, written,
             index < 0 ? "no SEQ_DELIVERED" : "SEQ_DELIVERED");
    env.check(count_after - count_before == 1, $sformatf(
              "%s: SEQ_ID 2 SEQ_CNT 4 moved DROP_COUNT[%s] by %0d, expected 1",
              what,
              reason_name,
              count_after - count_before
              ));
    if (index >= 0) begin
      bit [255:0] e = env.host.completions[index];
      env.error($sformatf(
                "%s: SEQ_DELIVERED SEQ_ID 02 %04h..%04h, expected the frame dropped (%s)",
                what,
                e[`CFX_CPL_SEQ_CNT_FIRST],
                e[`CFX_CPL_SEQ_CNT_LAST],
                reason_name
                ));
    end
    env.check(written == 0, $sformatf(
              "%s: %0d bytes of SEQ_ID 2 SEQ_CNT 4 written, expected none", what, written));
  endtask

  // A frame of the refused SEQ_ID 1; reason -1 leaves the drop to the model
  static task send_refused(Env env, Xchg x, int cnt, longint offset, bit end_seq, int reason,
                           string what);
    Frame f = frame(env, x, 1, cnt, offset, 64, end_seq, 0);
    env.send_wait(f);
    if (reason >= 0) env.expect_drop(f, reason, what);
    else $display("RESULT %s: model drop reason %0d", what, f.drop);
  endtask

  // Steps 1 to 6 of the order: A opens, X refused, transmit end, A ends, the
  // refused sequence opens and ends, then the stale frame
  static task stale_case(Env env, int slot, int policy);
    Login  l;
    Xchg   a;
    Xchg   x;
    int    tag;
    int    mark;
    int    step5 = policy == POLICY_PROCESS ? 0 : -1;
    string what = {"refused sequence after a transmit end, ", policy_name(policy)};
    stale_setup(env, slot, policy, l, a, x);
    mark = env.host.completions.size();

    TestLib::expect_frame(env, frame(env, a, 1, 1, 0, 64, 0, 1), 0, {what, ": step 1, A opens"});
    TestLib::expect_frame(env, frame(env, x, 1, 1, 0, 64, 0, 1), `CFX_DROP_LIMIT, {
                          what, ": step 2, X SEQ_ID 1 at the limit"});
    env.wait_quiet(20000);
    TxTests::send_sequence(env, x, 3 * env.max_payload - 100, 0, tag);
    TxTests::expect_result(env, tag, TxTests::TX_SENT, {what, ": step 3"});
    env.wait_quiet(20000);
    check_tx_done(env, x, tag, {what, ": step 3"});
    TestLib::expect_frame(env, frame(env, a, 1, 2, 64, 64, 1, 0), 0, {what, ": step 4, A ends"});
    send_refused(env, x, 2, 64, 0, step5, {what, ": step 5, SEQ_CNT 2"});
    send_refused(env, x, 3, 128, 1, step5, {what, ": step 5, SEQ_CNT 3"});
    env.wait_quiet(20000);
    show_sequence(env, x, mark, what);
    last_frame(env, x, mark, `CFX_DROP_STALE, what);
    env.close_exchange(a);
    env.close_exchange(x);
    env.wait_quiet(20000);
  endtask

  static task seqcnt_tx_end_stale(Env env);
    TxTests::begin_test(env);
    TxSink::ready_percent = 100;
    stale_case(env, 1, POLICY_PROCESS);
    stale_case(env, 2, POLICY_DISCARD_SEQ);
    TxTests::check_registers(env);
    env.check_counters();
  endtask

  // ---- Further orders -------------------------------------------------------------------------
  // The transmit sequence starts before the refused sequence opens and is held
  // at the MAC, so its end falls between the two frames of that sequence.
  static task between_case(Env env, int slot, int policy);
    Login l;
    Xchg a;
    Xchg x;
    int tag;
    int mark;
    int step5 = policy == POLICY_PROCESS ? 0 : -1;
    string what = {
      "transmit end between two frames of the refused sequence, ", policy_name(policy)
    };
    stale_setup(env, slot, policy, l, a, x);
    mark = env.host.completions.size();

    TestLib::expect_frame(env, frame(env, a, 1, 1, 0, 64, 0, 1), 0, {what, ": A opens"});
    TestLib::expect_frame(env, frame(env, x, 1, 1, 0, 64, 0, 1), `CFX_DROP_LIMIT, {
                          what, ": X SEQ_ID 1 at the limit"});
    env.wait_quiet(20000);
    TxSink::ready_percent = 0;
    TxTests::send_sequence(env, x, 3 * env.max_payload - 100, 0, tag);
    wait_tx_started(env, what);
    TestLib::expect_frame(env, frame(env, a, 1, 2, 64, 64, 1, 0), 0, {what, ": A ends"});
    send_refused(env, x, 2, 64, 0, step5, {what, ": SEQ_CNT 2 before the transmit end"});
    repeat (100) @(negedge env.ctrl.clk);
    TxSink::ready_percent = 100;
    TxTests::expect_result(env, tag, TxTests::TX_SENT, {what, ": transmit sequence"});
    env.wait_quiet(20000);
    check_tx_done(env, x, tag, what);
    send_refused(env, x, 3, 128, 1, step5, {what, ": SEQ_CNT 3 after the transmit end"});
    env.wait_quiet(20000);
    show_sequence(env, x, mark, what);
    last_frame(env, x, mark, `CFX_DROP_STALE, what);
    env.close_exchange(a);
    env.close_exchange(x);
    env.wait_quiet(20000);
  endtask

  // Under Discard Exchange the refusal discards X, so the SEND_SEQUENCE fails
  // (STATE) and every later frame of X is dropped (DISCARD).
  static task discard_exchange_case(Env env, int slot);
    Login  l;
    Xchg   a;
    Xchg   x;
    int    tag;
    int    mark;
    string what = "refused sequence under Discard Exchange";
    stale_setup(env, slot, POLICY_DISCARD_EXCH, l, a, x);
    mark = env.host.completions.size();

    TestLib::expect_frame(env, frame(env, a, 1, 1, 0, 64, 0, 1), 0, {what, ": step 1, A opens"});
    TestLib::expect_frame(env, frame(env, x, 1, 1, 0, 64, 0, 1), `CFX_DROP_LIMIT, {
                          what, ": step 2, X SEQ_ID 1 at the limit"});
    env.wait_quiet(20000);
    TxTests::send_sequence(env, x, 3 * env.max_payload - 100, 0, tag);
    TxTests::expect_result(env, tag, TxTests::ERR_STATE, {what, ": step 3"});
    TestLib::expect_frame(env, frame(env, a, 1, 2, 64, 64, 1, 0), 0, {what, ": step 4, A ends"});
    send_refused(env, x, 2, 64, 0, `CFX_DROP_DISCARD, {what, ": step 5, SEQ_CNT 2"});
    send_refused(env, x, 3, 128, 1, `CFX_DROP_DISCARD, {what, ": step 5, SEQ_CNT 3"});
    env.wait_quiet(20000);
    env.check(SeqTests::find(env, `CFX_CPL_SEQ_DELIVERED, x.rx_id, 1, -1, mark) < 0, {
              what, ": SEQ_DELIVERED of SEQ_ID 01 on a discarding exchange"});
    last_frame(env, x, mark, `CFX_DROP_DISCARD, what);
    env.close_exchange(a);
    env.close_exchange(x);
    env.wait_quiet(20000);
  endtask

  static task seqcnt_tx_end_orders(Env env);
    TxTests::begin_test(env);
    TxSink::ready_percent = 100;
    between_case(env, 1, POLICY_PROCESS);
    between_case(env, 2, POLICY_DISCARD_SEQ);
    discard_exchange_case(env, 3);
    TxTests::check_registers(env);
    env.check_counters();
  endtask

  // ---- Dispatch -----------------------------------------------------------------------------
  static task run(Env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "rx_rate_last_seq": rx_rate_last_seq(env);
      "seqcnt_tx_end_stale": seqcnt_tx_end_stale(env);
      "seqcnt_tx_end_orders": seqcnt_tx_end_orders(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
