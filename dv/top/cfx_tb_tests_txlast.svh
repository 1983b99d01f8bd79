// ============================================================================
// cfx_tb_tests_txlast.svh : receive rate under last-sequence transmit ends
// ============================================================================

class TxLastTests;
  // ---- Load -----------------------------------------------------------------------------
  localparam int TX_EXCHANGES = 160;
  localparam int RX_EXCHANGES = 32;
  localparam int RX_ROUNDS = 12;
  localparam int RX_FRAMES = 4;
  localparam int RX_BUFFER = 256 * 1024;
  localparam int RX_PAGE_SHIFT = 16;
  localparam int TX_LENGTH = 128;
  localparam int TAKEN_BEFORE = 2000;
  localparam int END_MARGIN = 32;
  localparam real RATE_TARGET = 0.99;

  // Exchanges of one login, at most three to a tag set
  static task open_spread(Env env, Login l, bit [15:0] ox_base, int count, int buffer_length,
                          ref int per_set[int], ref Xchg x[$]);
    bit [15:0] ox = ox_base;
    for (int i = 0; i < count; i++) begin
      Xchg one;
      int  result;
      int  set;
      do begin
        set = ref_dpi_tag_set(int'(l.s_id), int'(ox), env.exch_log2);
        ox++;
      end while (per_set.exists(
          set
      ) && per_set[set] >= 3);
      per_set[set] = per_set.exists(set) ? per_set[set] + 1 : 1;
      env.open_exchange(l, ox - 16'd1, POLICY_PROCESS, one);
      if (buffer_length > 0) begin
        env.post_buffer(one, buffer_length, result, RX_PAGE_SHIFT);
        env.check(result == 0, $sformatf(
                  "POST_BUFFER for OX_ID %04h failed (%0d)", one.ox_id, result));
      end
      x.push_back(one);
      if (i % 32 == 31) env.wait_quiet(400000);
    end
    env.wait_quiet(400000);
  endtask

  static function real ratio(int taken, int offered);
    return offered == 0 ? 0.0 : real'(taken) / real'(offered);
  endfunction

  // ---- Receive rate while last sequences end their exchanges ---------------------------
  // Back-to-back 4-frame sequences on login B's exchanges, and once 2,000
  // receive transfers are taken, one SEND_SEQUENCE with LAST_SEQ on each of
  // login A's exchanges, one command after another. The window runs from the
  // first command to 32 cycles after the last transmit frame, which leaves
  // time for the last end to pass the tracker.
  static task rx_rate(Env env);
    Login a;
    Login b;
    Xchg tx[$];
    Xchg rx[$];
    Frame all[$];
    Frame more[$];
    int per_set[int];
    int tags[$];
    int frame_bytes = env.max_payload < 512 ? env.max_payload : 512;
    int offered_at;
    int taken_at;
    int done;
    longint opened_cycle;
    longint posted_cycle;
    longint window_cycles;
    int sent_before;
    real window_rate;
    real whole_rate;

    TbStats::watchdog = 20_000_000;
    TxTests::begin_test(env, 10, 15, 12);
    TxSink::ready_percent = 100;
    env.mac.keep_history  = 1'b0;
    env.mem.r_latency_min = 16;
    env.mem.r_latency_max = 16;
    env.mem.b_latency_min = 60;
    env.mem.b_latency_max = 60;

    env.install(1, 24'h3A0001, env.param(.rx_size(2112)), a);
    env.install(2, 24'h3B0002, env.param(.rx_size(2112)), b);
    open_spread(env, a, 16'h7000, TX_EXCHANGES, 0, per_set, tx);
    open_spread(env, b, 16'h7800, RX_EXCHANGES, RX_BUFFER, per_set, rx);

    // receive load
    for (int round = 0; round < RX_ROUNDS; round++)
      foreach (rx[i]) begin
        env.send_sequence(rx[i], RX_FRAMES * frame_bytes, frame_bytes, more, 1, 1, 0);
        foreach (more[k]) all.push_back(more[k]);
      end
    TbStats::rx_offered = 0;
    TbStats::rx_taken   = 0;
    TbStats::rx_window  = 1'b1;
    foreach (all[i]) env.send(all[i]);
    while (TbStats::rx_taken < TAKEN_BEFORE) @(negedge env.ctrl.clk);

    // last sequences
    sent_before  = TxSink::frames;
    offered_at   = TbStats::rx_offered;
    taken_at     = TbStats::rx_taken;
    opened_cycle = TbStats::cycle;
    foreach (tx[i]) begin
      int tag;
      TxTests::send_sequence(env, tx[i], TX_LENGTH, TxTests::TXF_LAST_SEQ, tag, 0,
                             TxTests::RCTL_RESPONSE);
      tags.push_back(tag);
    end
    posted_cycle = TbStats::cycle;
    while (TxSink::frames < sent_before + TX_EXCHANGES) begin
      @(negedge env.ctrl.clk);
      if (TbStats::cycle - opened_cycle > 400000) env.fatal("transmit frames missing");
    end
    repeat (END_MARGIN) @(negedge env.ctrl.clk);
    window_rate   = ratio(TbStats::rx_taken - taken_at, TbStats::rx_offered - offered_at);
    window_cycles = TbStats::cycle - opened_cycle;
    if (TxSink::log.size() != 0)
      $display(
          "RESULT rx_rate_tx_last: commands posted in %0d cycles, %0d transmit frames from cycle %0d to %0d after the first command",
          posted_cycle - opened_cycle,
          TxSink::log.size(),
          TxSink::log[0].header_cycle - opened_cycle,
          TxSink::log[TxSink::log.size()-1].last_cycle - opened_cycle
      );
    $display(
        "RESULT rx_rate_tx_last: while %0d last sequences end, receive %0.4f (%0d of %0d cycles with s_rx_valid high), %0d cycles",
        tags.size(), window_rate, TbStats::rx_taken - taken_at, TbStats::rx_offered - offered_at,
        window_cycles);
    do begin
      @(negedge env.ctrl.clk);
      done = 0;
      foreach (tags[i]) if (tb_sb_command_result(tags[i]) >= 0) done++;
      if (TbStats::cycle - opened_cycle > 400000) env.fatal("TX_DONE entries missing");
    end while (done < tags.size());
    $display("RESULT rx_rate_tx_last: last TX_DONE %0d cycles after the first command",
             TbStats::cycle - opened_cycle);

    env.wait_done(all[all.size()-1], 8000000);
    TbStats::rx_window = 1'b0;
    whole_rate = ratio(TbStats::rx_taken, TbStats::rx_offered);
    $display("RESULT rx_rate_tx_last: whole receive traffic %0.4f (%0d of %0d), %0d frames",
             whole_rate, TbStats::rx_taken, TbStats::rx_offered, all.size());

    env.check(window_rate >= RATE_TARGET, $sformatf(
              "receive rate %0.4f while last-sequence transmit sequences end, target one transfer per cycle",
              window_rate
              ));
    env.check(whole_rate >= RATE_TARGET, $sformatf(
              "receive rate %0.4f over the whole receive traffic, target one transfer per cycle",
              whole_rate
              ));
    foreach (tags[i])
      TxTests::expect_result(env, tags[i], TxTests::TX_SENT, "SEND_SEQUENCE with LAST_SEQ");
    env.wait_quiet(4000000);
    TxTests::check_registers(env);
    env.check_counters();
  endtask

  static task run(Env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "rx_rate_tx_last": rx_rate(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
