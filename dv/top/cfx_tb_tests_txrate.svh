// ============================================================================
// cfx_tb_tests_txrate.svh : transmit rate and read-ahead order tests
// ============================================================================

class TxRateTests;
  // ---- Shared state ---------------------------------------------------------------------
  static bit     [15:0] ox_next            = 16'h6000;
  static int            cases;

  // Transmit read bursts, for the read-ahead note of each case
  static longint        read_cycle    [$];
  static longint        read_first    [$];
  static longint        read_last     [$];
  static bit            read_watching;

  // ---- Helpers --------------------------------------------------------------------------
  static function int segment_of(Env env, Login l);
    int size = l.rx_size() & ~3;
    return size < env.max_payload ? size : env.max_payload;
  endfunction

  // Transfers to the MAC of one sequence, header transfers included
  static function int transfers_of(Env env, Login l, int length);
    int segment = segment_of(env, l);
    int count = 0;
    for (int left = length; left > 0; left -= segment) begin
      int bytes = left < segment ? left : segment;
      count += 1 + (bytes + 31) / 32;
    end
    return count;
  endfunction

  // Host address that the next TxTests::send_sequence will use
  static function longint next_address(int align);
    return ((TxTests::buffer_next + 63) & ~64'd63) + longint'(align);
  endfunction

  static function void clear_read_errors(Env env);
    env.mem.clear_errors();
    ref_dpi_tx_clear_read_errors();
  endfunction

  // A SEND_SEQUENCE whose payload read fails in frame error_frame (none when
  // negative). The failing byte is 40 bytes into that frame, so the beat it
  // lies in holds no byte of the frame before.
  static task send_failing(Env env, Xchg x, int length, int flags, int error_frame, output int tag,
                           input int align = 0);
    if (error_frame >= 0) begin
      longint at = next_address(align) + longint'(error_frame) * segment_of(env, x.login) + 40;
      env.mem.add_error(at, at, 1'b0);
      ref_dpi_tx_read_error(at, at);
    end
    TxTests::send_sequence(env, x, length, flags, tag, align);
  endtask

  static task watch_reads(Env env);
    read_cycle.delete();
    read_first.delete();
    read_last.delete();
    if (read_watching) return;
    read_watching = 1'b1;
    fork
      forever begin
        @(posedge env.axi.clk);
        if (env.axi.arvalid === 1'b1 && env.axi.arready === 1'b1 &&
            env.axi.arid == `CFX_AXI_ID_TRANSMIT) begin
          longint first = longint'(env.axi.araddr) & ~64'd31;
          read_cycle.push_back(TbStats::cycle);
          read_first.push_back(first);
          read_last.push_back(first + 32 * (longint'(env.axi.arlen) + 1) - 1);
        end
      end
    join_none
  endtask

  static function bit read_before(longint lo, longint hi, longint cycle);
    foreach (read_cycle[i])
    if (read_cycle[i] <= cycle && read_first[i] <= hi && read_last[i] >= lo) return 1;
    return 0;
  endfunction

  static function string result_name(int result);
    if (result == TxTests::TX_SENT) return "TX_DONE reason 0";
    if (result == TxTests::TX_READ_ERROR) return "TX_DONE reason 1";
    if (result == TxTests::TX_STOPPED) return "TX_DONE reason 2";
    if (result == TxTests::ERR_INITIATIVE) return "COMMAND_ERROR INITIATIVE";
    if (result == TxTests::ERR_STATE) return "COMMAND_ERROR STATE";
    if (result == TxTests::ERR_TERMINATED) return "COMMAND_ERROR TERMINATED";
    if (result == TxTests::ERR_BUSY) return "COMMAND_ERROR BUSY";
    return TxTests::result_text(result);
  endfunction

  // ============================================================================
  // Transmit rate
  // ============================================================================
  // Transfers per cycle to the MAC with m_tx_ready high, from the 17th frame
  // to the 17th from the end (as top_tx_rate_256) and over the middle half
  // of the frames (steady state).
  localparam real RATE_TARGET = 0.999;
  localparam int RX_FRAME = 2048;
  localparam int RX_BUFFER = 512 * 1024;

  static task rate_setup(Env env);
    TbStats::watchdog = 20_000_000;
    TxTests::begin_test(env, 10, 14, 8);
    TxSink::ready_percent = 100;
    TxSink::keep_log = 1'b0;
    env.mac.keep_history = 1'b0;
  endtask

  static function void read_latency(Env env, int cycles);
    env.mem.r_latency_min = cycles;
    env.mem.r_latency_max = cycles;
  endfunction

  static task open_many(Env env, Login l, bit [15:0] first, int count, ref Xchg x[$]);
    for (int i = 0; i < count; i++) begin
      Xchg one;
      TxTests::open_tx(env, l, first + 16'(i), one);
      x.push_back(one);
    end
  endtask

  // Exchanges of their own for receive traffic, with large buffers
  static task open_receive(Env env, int slot, ref Xchg rx[$]);
    Login l;
    env.install(slot, 24'h3F0F00 + 24'(slot), env.param(.rx_size(2112)), l);
    for (int i = 0; i < 16; i++) begin
      Xchg one;
      TxTests::open_tx(env, l, 16'h5F00 + 16'(i), one, POLICY_PROCESS, RX_BUFFER);
      rx.push_back(one);
    end
  endtask

  // The same length for every exchange, round by round
  static function void plan_even(int exchanges, int sequences, int length, ref int order[$],
                                 ref int lengths[$]);
    for (int s = 0; s < sequences; s++) begin
      for (int i = 0; i < exchanges; i++) begin
        order.push_back(i);
        lengths.push_back(length);
      end
    end
  endfunction

  // AXI read beats of one sequence at its least: its payload as one
  // contiguous range, and the two beats of its command entry
  static function int read_beats_of(int length, int align);
    return ((align % 32) + length + 31) / 32 + 2;
  endfunction

  static function real ratio(longint transfers, longint cycles);
    return cycles <= 0 ? 0.0 : real'(transfers) / real'(cycles);
  endfunction

  // One phase: the commands are queued before the ring is fetched, and
  // receive traffic, when asked for, lasts the whole window.
  static task rate_phase(Env env, Xchg x[$], int order[$], int lengths[$], int align, Xchg rx[$],
                         string label);
    Frame all[$];
    Frame more[$];
    int tags[$];
    int total = 0;
    int transfers = 0;
    int at[4];
    longint cycle_at[4];
    longint sent_at[4];
    int beats = 0;
    real start_rate;
    real steady_rate;
    real rx_rate;

    // The read channel carries one beat per cycle, so a load that needs more
    // read beats than transfers cannot reach the target, whatever the design.
    foreach (order[c]) begin
      transfers += transfers_of(env, x[order[c]].login, lengths[c]);
      beats += read_beats_of(lengths[c], align);
    end
    if (beats > transfers)
      env.error($sformatf(
                "%s: the load needs %0d read beats for %0d transfers, beyond the AXI read channel",
                label,
                beats,
                transfers
                ));

    // receive sequences, 2,048-byte frames
    if (rx.size() != 0) begin
      int left;
      int turn = 0;
      left = transfers / 65 + 32;
      while (left > 0) begin
        int  count = left < 8 ? left : 8;
        Xchg one = rx[turn%rx.size()];
        if (one.next_offset + count * RX_FRAME > RX_BUFFER)
          env.fatal($sformatf("%s: receive buffer of OX_ID %04h used up", label, one.ox_id));
        env.send_sequence(one, count * RX_FRAME, RX_FRAME, more, 1, 1, 0);
        foreach (more[k]) all.push_back(more[k]);
        left -= count;
        turn++;
      end
    end

    // transmit commands
    env.reg_write(`CFX_REG_CONTROL, 32'h1);
    foreach (order[c]) begin
      int tag;
      TxTests::send_sequence(env, x[order[c]], lengths[c], TxTests::TXF_RO, tag, align);
      tags.push_back(tag);
      total += TxTests::frames_of(env, x[order[c]].login, lengths[c]);
    end
    TbStats::rx_offered = 0;
    TbStats::rx_taken   = 0;
    foreach (all[i]) env.send(all[i]);
    env.reg_write(`CFX_REG_CONTROL, 32'h3);

    // window points
    at[0] = TxSink::frames + 16;
    at[1] = TxSink::frames + total / 4;
    at[2] = TxSink::frames + 3 * total / 4;
    at[3] = TxSink::frames + total - 16;
    for (int p = 0; p < 4; p++) begin
      while (TxSink::frames < at[p]) @(negedge env.ctrl.clk);
      cycle_at[p] = TbStats::cycle;
      sent_at[p]  = TxSink::transfers;
      if (p == 0) TbStats::rx_window = rx.size() != 0;
    end
    TbStats::rx_window = 1'b0;
    start_rate = ratio(sent_at[3] - sent_at[0], cycle_at[3] - cycle_at[0]);
    steady_rate = ratio(sent_at[2] - sent_at[1], cycle_at[2] - cycle_at[1]);
    rx_rate = ratio(TbStats::rx_taken, TbStats::rx_offered);
    $display(
        "RESULT tx_rate %s: from the start %0.4f (%0d in %0d cycles), steady state %0.4f (%0d in %0d cycles), receive %0.4f, %0d frames, %0d read beats for %0d transfers",
        label, start_rate, sent_at[3] - sent_at[0], cycle_at[3] - cycle_at[0], steady_rate,
        sent_at[2] - sent_at[1], cycle_at[2] - cycle_at[1], rx_rate, total, beats, transfers);
    env.check(start_rate >= RATE_TARGET, $sformatf(
              "%s, from the start: transmit rate %0.4f transfers per cycle (%0d in %0d cycles), target 1",
              label,
              start_rate,
              sent_at[3] - sent_at[0],
              cycle_at[3] - cycle_at[0]
              ));
    env.check(steady_rate >= RATE_TARGET, $sformatf(
              "%s, steady state: transmit rate %0.4f transfers per cycle (%0d in %0d cycles), target 1",
              label,
              steady_rate,
              sent_at[2] - sent_at[1],
              cycle_at[2] - cycle_at[1]
              ));
    foreach (tags[i]) TxTests::expect_result(env, tags[i], TxTests::TX_SENT, label, 4000000);
    env.wait_quiet(4000000);
  endtask

  // 512-byte frames, four to a sequence, six sequences per exchange
  static task rate_512(Env env);
    Login l;
    Xchg x[$];
    Xchg rx[$];
    Xchg none[$];
    int order[$];
    int lengths[$];
    rate_setup(env);
    env.install(1, 24'h3F2001, env.param(.rx_size(512)), l);
    open_many(env, l, 16'h6200, 16, x);
    open_receive(env, 2, rx);
    plan_even(16, 6, 4 * 512, order, lengths);
    read_latency(env, 128);
    rate_phase(env, x, order, lengths, 0, none, "512-byte frames, reads at 128 cycles, aligned");
    rate_phase(env, x, order, lengths, 13, none, "512-byte frames, reads at 128 cycles, offset 13");
    rate_phase(env, x, order, lengths, 0, rx,
               "512-byte frames, reads at 128 cycles, aligned, full receive rate");
    read_latency(env, 2);
    rate_phase(env, x, order, lengths, 0, none, "512-byte frames, reads at 2 cycles, aligned");
    rate_phase(env, x, order, lengths, 13, rx,
               "512-byte frames, reads at 2 cycles, offset 13, full receive rate");
    TxTests::check_registers(env);
  endtask

  // 2,112-byte frames, three to a sequence, four sequences per exchange
  static task rate_2112(Env env);
    Login l;
    Xchg x[$];
    Xchg rx[$];
    Xchg none[$];
    int order[$];
    int lengths[$];
    rate_setup(env);
    env.install(1, 24'h3F2101, env.param(.rx_size(2112)), l);
    open_many(env, l, 16'h6300, 16, x);
    open_receive(env, 2, rx);
    plan_even(16, 4, 3 * 2112, order, lengths);
    read_latency(env, 128);
    rate_phase(env, x, order, lengths, 0, none, "2112-byte frames, reads at 128 cycles, aligned");
    rate_phase(env, x, order, lengths, 13, none,
               "2112-byte frames, reads at 128 cycles, offset 13");
    rate_phase(env, x, order, lengths, 0, rx,
               "2112-byte frames, reads at 128 cycles, aligned, full receive rate");
    read_latency(env, 2);
    rate_phase(env, x, order, lengths, 0, none, "2112-byte frames, reads at 2 cycles, aligned");
    TxTests::check_registers(env);
  endtask

  // Segments of 256 to 2,112 bytes by login (RX_SIZE 1,000 puts frame starts
  // inside host beats), three to five frames to a sequence, the last frame
  // 128 bytes or more
  static task rate_mixed(Env env);
    Login l[5];
    Xchg x[$];
    Xchg rx[$];
    Xchg none[$];
    int order[$];
    int lengths[$];
    int sizes[5] = '{256, 512, 1000, 1024, 2112};
    rate_setup(env);
    for (int k = 0; k < 5; k++) begin
      env.install(1 + k, 24'h3F2201 + 24'(k), env.param(.rx_size(sizes[k])), l[k]);
      open_many(env, l[k], 16'h6400 + 16'(16 * k), 4, x);
    end
    open_receive(env, 8, rx);
    for (int s = 0; s < 5; s++) begin
      foreach (x[i]) begin
        int segment = segment_of(env, x[i].login);
        int frames = $urandom_range(5, 3);
        order.push_back(i);
        lengths.push_back((frames - 1) * segment + $urandom_range(segment, 128));
      end
    end
    read_latency(env, 128);
    rate_phase(env, x, order, lengths, 0, none,
               "segments of 256 to 2112 bytes, reads at 128 cycles");
    rate_phase(env, x, order, lengths, 0, rx,
               "segments of 256 to 2112 bytes, reads at 128 cycles, full receive rate");
    rate_phase(env, x, order, lengths, 13, none,
               "segments of 256 to 2112 bytes, reads at 128 cycles, offset 13");
    read_latency(env, 2);
    rate_phase(env, x, order, lengths, 0, none, "segments of 256 to 2112 bytes, reads at 2 cycles");
    TxTests::check_registers(env);
  endtask

  // 32 and 64 exchanges of three-frame 512-byte sequences, four-frame ones at
  // offset 13
  static task rate_exchanges(Env env);
    Login l;
    Xchg x[$];
    Xchg half[$];
    Xchg rx[$];
    Xchg none[$];
    int order[$];
    int lengths[$];
    rate_setup(env);
    env.install(1, 24'h3F2301, env.param(.rx_size(512)), l);
    open_many(env, l, 16'h6500, 64, x);
    for (int i = 0; i < 32; i++) half.push_back(x[i]);
    open_receive(env, 2, rx);
    plan_even(32, 3, 3 * 512, order, lengths);
    read_latency(env, 128);
    rate_phase(env, half, order, lengths, 0, none,
               "512-byte frames, 32 exchanges, reads at 128 cycles");
    rate_phase(env, half, order, lengths, 0, rx,
               "512-byte frames, 32 exchanges, reads at 128 cycles, full receive rate");
    read_latency(env, 2);
    rate_phase(env, half, order, lengths, 0, none,
               "512-byte frames, 32 exchanges, reads at 2 cycles");
    order.delete();
    lengths.delete();
    plan_even(64, 2, 3 * 512, order, lengths);
    read_latency(env, 128);
    rate_phase(env, x, order, lengths, 0, none,
               "512-byte frames, 64 exchanges, reads at 128 cycles");
    rate_phase(env, x, order, lengths, 0, rx,
               "512-byte frames, 64 exchanges, reads at 128 cycles, full receive rate");
    order.delete();
    lengths.delete();
    plan_even(64, 2, 4 * 512, order, lengths);
    read_latency(env, 2);
    rate_phase(env, x, order, lengths, 13, rx,
               "512-byte frames, 64 exchanges, reads at 2 cycles, offset 13, full receive rate");
    TxTests::check_registers(env);
  endtask

  // ============================================================================
  // Order of frames and sequences
  // ============================================================================
  // Per RX_ID from log index from: a sequence's frames run SEQ_CNT by one, a
  // later sequence begins only after the earlier sent its last frame, and
  // SEQ_IDs go up by one. SEND_FRAME frames (RX_ID FFFFh) are left out.
  static function void check_sequences(Env env, int from, string what);
    bit [7:0] current[int];
    bit ended[int];
    bit [15:0] count[int];
    for (int i = from; i < TxSink::log.size(); i++) begin
      TxRecord r = TxSink::log[i];
      int rx_id = int'(r.rx_id);
      if (rx_id == 16'hFFFF) continue;
      if (current.exists(rx_id) && r.seq_id == current[rx_id]) begin
        if (ended[rx_id]) begin
          env.error($sformatf(
                    "%s: RX_ID %04h SEQ_ID %02h sends SEQ_CNT %04h after its last frame",
                    what,
                    rx_id,
                    r.seq_id,
                    r.seq_cnt
                    ));
          return;
        end
        if (r.seq_cnt != count[rx_id] + 16'd1) begin
          env.error($sformatf(
                    "%s: RX_ID %04h SEQ_ID %02h sends SEQ_CNT %04h after %04h",
                    what,
                    rx_id,
                    r.seq_id,
                    r.seq_cnt,
                    count[rx_id]
                    ));
          return;
        end
      end else if (current.exists(rx_id)) begin
        if (!ended[rx_id]) begin
          env.error($sformatf(
                    "%s: RX_ID %04h starts SEQ_ID %02h while SEQ_ID %02h has not sent its last frame",
                    what,
                    rx_id,
                    r.seq_id,
                    current[rx_id]
                    ));
          return;
        end
        if (r.seq_id != current[rx_id] + 8'd1) begin
          env.error($sformatf(
                    "%s: RX_ID %04h SEQ_ID %02h follows SEQ_ID %02h",
                    what,
                    rx_id,
                    r.seq_id,
                    current[rx_id]
                    ));
          return;
        end
      end
      current[rx_id] = r.seq_id;
      ended[rx_id]   = r.f_ctl[19];
      count[rx_id]   = r.seq_cnt;
    end
  endfunction

  // Round-robin turns: between two frames of one sequence no other sequence
  // sends twice. Valid only while every active sequence has a frame ready.
  static function void check_turns(Env env, int from, string what);
    int last_index[int];
    for (int i = from; i < TxSink::log.size(); i++) begin
      int key = int'({TxSink::log[i].rx_id, TxSink::log[i].seq_id});
      if (last_index.exists(key)) begin
        int between[int];
        for (int k = last_index[key] + 1; k < i; k++) begin
          int other = int'({TxSink::log[k].rx_id, TxSink::log[k].seq_id});
          between[other] = between.exists(other) ? between[other] + 1 : 1;
          if (between[other] == 2) begin
            env.error($sformatf(
                      "%s: RX_ID %04h SEQ_ID %02h sent twice between frames %0d and %0d of RX_ID %04h SEQ_ID %02h",
                      what,
                      TxSink::log[k].rx_id,
                      TxSink::log[k].seq_id,
                      last_index[key],
                      i,
                      TxSink::log[i].rx_id,
                      TxSink::log[i].seq_id
                      ));
            return;
          end
        end
      end
      last_index[key] = i;
    end
  endfunction

  // Most sequences to one D_ID that had begun and not sent their last frame
  static function int most_sending(int from, bit [23:0] d_id);
    bit open_seq[int];
    int sending = 0;
    int most = 0;
    for (int i = from; i < TxSink::log.size(); i++) begin
      int key = int'({TxSink::log[i].rx_id, TxSink::log[i].seq_id});
      if (TxSink::log[i].d_id != d_id || TxSink::log[i].rx_id == 16'hFFFF) continue;
      if (!open_seq.exists(key) || !open_seq[key]) begin
        open_seq[key] = 1'b1;
        sending++;
      end
      if (sending > most) most = sending;
      if (TxSink::log[i].f_ctl[19]) begin
        open_seq[key] = 1'b0;
        sending--;
      end
    end
    return most;
  endfunction

  // Four rounds of one to five frames per exchange, with SEND_FRAME commands
  // among them, all queued before the ring is fetched
  static task order_pass(Env env, Xchg x[$], Login limited, int ready, int latency_min,
                         int latency_max, int stall, bit turns, bit first, string label);
    int tags[$];
    int from = TxSink::log.size();
    int single = 0;
    int most;
    TxSink::ready_percent = ready;
    env.mem.r_latency_min = latency_min;
    env.mem.r_latency_max = latency_max;
    env.mem.backpressure(stall);
    env.reg_write(`CFX_REG_CONTROL, 32'h1);
    for (int s = 0; s < 4; s++) begin
      foreach (x[i]) begin
        int tag;
        int segment = segment_of(env, x[i].login);
        int frames = $urandom_range(5, 1);
        int length = (frames - 1) * segment + $urandom_range(segment, 1);
        int flags = ($urandom_range(
            1
        ) ? TxTests::TXF_RO : 0) | (first && s == 0 ? TxTests::TXF_FIRST_SEQ : 0);
        TxTests::send_sequence(env, x[i], length, flags, tag, $urandom_range(31), $urandom_range(1
                               ) ? RCTL_DATA : TxTests::RCTL_RESPONSE, $urandom(), $urandom_range(
                               255));
        tags.push_back(tag);
        if ((i + 3 * s) % 7 == 3) begin
          bit [31:0] words[6];
          TxTests::reply_words(env, x[i], 8'h84, 16'($urandom()), words);
          words[3][31:24] = 8'(single);
          words[4][15:0]  = 16'hFFFF;
          single++;
          TxTests::send_frame(env, words, $urandom_range(600), tag, $urandom_range(31));
          tags.push_back(tag);
        end
      end
    end
    env.reg_write(`CFX_REG_CONTROL, 32'h3);
    foreach (tags[i])
      TxTests::expect_result(env, tags[i], TxTests::TX_SENT, $sformatf("%s: command %0d", label, i),
                             2000000);
    env.wait_quiet(400000);
    env.mem.backpressure(0);
    check_sequences(env, from, label);
    if (turns) check_turns(env, from, label);
    most = most_sending(from, limited.s_id);
    $display(
        "RESULT tx_ahead_order %s: %0d commands, %0d frames, at most %0d sequences of the CONCURRENT_SEQ 3 login sending",
        label, tags.size(), TxSink::log.size() - from, most);
    env.check(most <= 3, $sformatf(
              "%s: %0d sequences of a login with CONCURRENT_SEQ 3 sent at one time", label, most));
  endtask

  // A sequence waiting behind a long one of its exchange holds up none of
  // the commands of other exchanges that follow it in the ring
  static task hold_up_pass(Env env, Xchg busy, Xchg others[$]);
    int tags[$];
    int tag;
    int from = TxSink::log.size();
    int segment = segment_of(env, busy.login);
    bit [7:0] seq_id;
    longint busy_end = -1;
    string what = "sequences of other exchanges behind a waiting one";
    TxSink::ready_percent = 25;
    env.mem.r_latency_min = 16;
    env.mem.r_latency_max = 128;
    TxTests::send_sequence(env, busy, 30 * segment, TxTests::TXF_RO, tag, 0);
    tags.push_back(tag);
    TxTests::send_sequence(env, busy, 4 * segment, TxTests::TXF_RO, tag, 7);
    tags.push_back(tag);
    foreach (others[i]) begin
      TxTests::send_sequence(env, others[i], 2 * segment_of(env, others[i].login), TxTests::TXF_RO,
                             tag, i);
      tags.push_back(tag);
    end
    foreach (tags[i])
      TxTests::expect_result(env, tags[i], TxTests::TX_SENT, $sformatf("%s: command %0d", what, i),
                             2000000);
    env.wait_quiet();
    for (int i = from; i < TxSink::log.size() && busy_end < 0; i++) begin
      if (TxSink::log[i].rx_id != 16'(busy.rx_id)) continue;
      seq_id = TxSink::log[i].seq_id;
      for (int k = i; k < TxSink::log.size() && busy_end < 0; k++)
      if (TxSink::log[k].rx_id == 16'(busy.rx_id) && TxSink::log[k].seq_id == seq_id &&
            TxSink::log[k].f_ctl[19])
        busy_end = TxSink::log[k].last_cycle;
    end
    foreach (others[i]) begin
      longint first = -1;
      for (int k = from; k < TxSink::log.size() && first < 0; k++)
      if (TxSink::log[k].rx_id == 16'(others[i].rx_id)) first = TxSink::log[k].header_cycle;
      env.check(first >= 0 && first < busy_end, $sformatf(
                "%s: RX_ID %04h began at cycle %0d, not before the 30-frame sequence of RX_ID %04h ended at %0d",
                what,
                others[i].rx_id,
                first,
                busy.rx_id,
                busy_end
                ));
    end
    check_sequences(env, from, what);
    $display("RESULT tx_ahead_order %s: the first sequence of RX_ID %04h ended at cycle %0d", what,
             busy.rx_id, busy_end);
  endtask

  static task ahead_order(Env env);
    Login normal;
    Login ci;
    Login limited;
    Xchg x[$];
    TbStats::watchdog = 20_000_000;
    TxTests::begin_test(env, 10, 14, 8);
    env.install(1, 24'h3F3001, env.param(.rx_size(512)), normal);
    env.install(2, 24'h3F3002, env.param(.rx_size(256), .ci(1)), ci);
    env.install(3, 24'h3F3003, env.param(.rx_size(1024), .concurrent(3)), limited);
    open_many(env, normal, 16'h6600, 12, x);
    open_many(env, ci, 16'h6610, 6, x);
    open_many(env, limited, 16'h6620, 4, x);
    order_pass(env, x, limited, 100, 4, 16, 0, 1'b0, 1'b1, "MAC ready, reads at 4 to 16 cycles");
    order_pass(env, x, limited, 35, 4, 16, 0, 1'b1, 1'b0,
               "MAC ready 35 percent, reads at 4 to 16 cycles");
    order_pass(env, x, limited, 100, 64, 128, 0, 1'b0, 1'b0,
               "MAC ready, reads at 64 to 128 cycles");
    order_pass(env, x, limited, 60, 4, 128, 20, 1'b0, 1'b0,
               "MAC ready 60 percent, reads at 4 to 128 cycles, AXI stalls");
    begin
      Xchg others[$];
      for (int i = 1; i < 9; i++) others.push_back(x[i]);
      hold_up_pass(env, x[0], others);
    end
    TxSink::ready_percent = 100;
    TxTests::check_registers(env);
  endtask

  // ============================================================================
  // State left by the sequence before
  // ============================================================================
  // Sequences A, B and C of one exchange go out in ring order while A sends
  // slowly, so B and C wait (and can be read ahead). Each has a frame count,
  // flags and a frame whose read fails (none when negative), and the result
  // the specification gives. A started sequence takes the next SEQ_ID and
  // sends the frames before its failing one.
  static task state_case(Env env, Login l, int a_frames, int a_flags, int a_error, int a_want,
                         int b_frames, int b_flags, int b_error, int b_want, int c_frames,
                         int c_flags, int c_error, int c_want, string what);
    Xchg x;
    int tags[3];
    int frames[3] = '{a_frames, b_frames, c_frames};
    int flags[3] = '{a_flags, b_flags, c_flags};
    int errors[3] = '{a_error, b_error, c_error};
    int want[3] = '{a_want, b_want, c_want};
    string names[3] = '{"A", "B", "C"};
    int segment = segment_of(env, l);
    int from;
    int seq_id = 1;
    int sent_total = 0;
    longint end_prev = -1;
    cases++;
    TxSink::ready_percent = 25;
    env.mem.r_latency_min = 16;
    env.mem.r_latency_max = 128;
    TxTests::open_tx(env, l, ox_next, x);
    ox_next++;
    from = TxSink::log.size();
    for (int s = 0; s < 3; s++)
      send_failing(env, x, frames[s] * segment, TxTests::TXF_RO | flags[s], errors[s], tags[s],
                   (5 * s + cases) % 32);
    for (int s = 0; s < 3; s++)
      TxTests::expect_result(env, tags[s], want[s], $sformatf("%s: sequence %s", what, names[s]));
    env.wait_quiet();

    // frames of each started sequence, one sequence after the other
    for (int s = 0; s < 3; s++) begin
      int expected;
      int count = 0;
      longint first_header = -1;
      longint last_end = -1;
      if (want[s] < TxTests::TX_SENT) continue;
      expected = want[s] == TxTests::TX_SENT ? frames[s] : errors[s];
      for (int i = from; i < TxSink::log.size(); i++) begin
        TxRecord r = TxSink::log[i];
        if (r.rx_id != 16'(x.rx_id) || r.seq_id != 8'(seq_id)) continue;
        count++;
        if (first_header < 0) first_header = r.header_cycle;
        last_end = r.last_cycle;
      end
      env.check(count == expected, $sformatf(
                "%s: sequence %s (SEQ_ID %02h) sent %0d frames, expected %0d",
                what,
                names[s],
                seq_id,
                count,
                expected
                ));
      if (first_header >= 0 && end_prev >= 0)
        env.check(first_header > end_prev, $sformatf(
                  "%s: sequence %s began at cycle %0d, before the sequence before it ended at %0d",
                  what,
                  names[s],
                  first_header,
                  end_prev
                  ));
      if (last_end >= 0) end_prev = last_end;
      sent_total += count;
      seq_id++;
    end
    begin
      int all = 0;
      for (int i = from; i < TxSink::log.size(); i++)
      if (TxSink::log[i].rx_id == 16'(x.rx_id)) all++;
      env.check(all == sent_total, $sformatf(
                "%s: %0d frames of the exchange sent, the started sequences account for %0d",
                what,
                all,
                sent_total
                ));
    end

    // continuously increasing mode: one counter through every sequence
    if (l.seqcnt_ci()) begin
      int previous = -1;
      for (int i = from; i < TxSink::log.size(); i++) begin
        if (TxSink::log[i].rx_id != 16'(x.rx_id)) continue;
        if (previous >= 0 && TxSink::log[i].seq_cnt != 16'(previous + 1))
          env.error($sformatf(
                    "%s: SEQ_CNT %04h follows %04h in continuously increasing mode",
                    what,
                    TxSink::log[i].seq_cnt,
                    16'(previous)
                    ));
        previous = int'(TxSink::log[i].seq_cnt);
      end
    end
    $display("RESULT tx_ahead_state %s: %s, %s, %s", what, result_name(want[0]), result_name(
             want[1]), result_name(want[2]));
    clear_read_errors(env);
    env.close_exchange(x);
    env.wait_quiet();
  endtask

  // Continuously increasing mode: the peer opens a sequence while A sends,
  // so B, read ahead behind A, fails its start (STATE). The peer's sequence
  // then ends with a SEQ_CNT behind A's last, which leaves the exchange's
  // next SEQ_CNT at A's last plus one, and D is sent from there.
  static task peer_open_case(Env env, Login l);
    Xchg x;
    Frame f;
    int a_tag;
    int b_tag;
    int d_tag;
    int from;
    int segment = segment_of(env, l);
    string what = "continuously increasing mode, the peer opens a sequence while A sends";
    cases++;
    TxSink::ready_percent = 25;
    env.mem.r_latency_min = 16;
    env.mem.r_latency_max = 128;
    TxTests::open_tx(env, l, ox_next, x, POLICY_PROCESS, 65536);
    ox_next++;
    from = TxSink::log.size();
    TxTests::send_sequence(env, x, 12 * segment, TxTests::TXF_RO, a_tag, 3);
    TxTests::send_sequence(env, x, 2 * segment, TxTests::TXF_RO, b_tag, 9);
    TxTests::wait_frames(env, 16'(x.rx_id), 2);

    // the exchange's next SEQ_CNT is the one A started from until A ends
    f = env.data(x, x.next_seq_id, x.next_cnt, 0, 256, 1'b0, 1'b1);
    env.send(f);
    env.wait_done(f);
    TxTests::expect_result(env, a_tag, TxTests::TX_SENT, $sformatf("%s: sequence A", what));
    TxTests::expect_result(env, b_tag, TxTests::ERR_STATE, $sformatf("%s: sequence B", what));
    env.check(TxTests::count_frames(16'(x.rx_id)) == 12, $sformatf(
              "%s: %0d frames of the exchange sent, expected the 12 of A",
              what,
              TxTests::count_frames(
                  16'(x.rx_id)
              )
              ));
    f = env.data(x, x.next_seq_id, x.next_cnt + 16'd1, 256, 256, 1'b1, 1'b0);
    env.send(f);
    env.wait_done(f);
    env.wait_quiet();
    TxTests::send_sequence(env, x, 2 * segment, TxTests::TXF_RO, d_tag, 17);

    // D from A's last SEQ_CNT plus one, read from the ring and the MAC
    // apart from the scoreboard
    begin
      int done_at = -1;
      int a_last = -1;
      int d_first = -1;
      longint limit = TbStats::cycle + 50000;
      while (done_at < 0 && TbStats::cycle < limit) begin
        @(negedge env.ctrl.clk);
        done_at = TxStopTests::entry_of_tag(`CFX_CPL_TX_DONE, d_tag);
      end
      for (int i = from; i < TxSink::log.size(); i++) begin
        if (TxSink::log[i].rx_id != 16'(x.rx_id)) continue;
        if (TxSink::log[i].seq_id == 8'h01) a_last = int'(TxSink::log[i].seq_cnt);
        if (TxSink::log[i].seq_id == 8'h02 && d_first < 0) d_first = int'(TxSink::log[i].seq_cnt);
      end
      env.check(done_at >= 0, $sformatf("%s: no TX_DONE for sequence D", what));
      $display(
          "RESULT tx_ahead_peer_open %s: B %s, A ended at SEQ_CNT %04h, the peer's sequence at %04h, D sent from %04h",
          what, result_name(TxTests::ERR_STATE), a_last, x.next_cnt + 16'd1, d_first);

      // The model holds D open after such a mismatch, so the test ends here.
      if (d_first != ((a_last + 1) & 16'hFFFF))
        env.fatal($sformatf(
                  "%s: sequence D sent from SEQ_CNT %04h, expected %04h, one more than the last of A",
                  what,
                  d_first,
                  (a_last + 1) & 16'hFFFF
                  ));

    end
    env.wait_quiet();
    env.close_exchange(x);
    env.wait_quiet();
  endtask

  static task ahead_state(Env env);
    Login normal;
    Login ci;
    int   sent = TxTests::TX_SENT;
    int   read = TxTests::TX_READ_ERROR;
    int   init = TxTests::TXF_SEQ_INIT;
    int   last = TxTests::TXF_LAST_SEQ;
    TbStats::watchdog = 20_000_000;
    TxTests::begin_test(env);
    cases = 0;
    env.install(1, 24'h3F4001, env.param(.rx_size(512)), normal);
    env.install(2, 24'h3F4002, env.param(.rx_size(512), .ci(1), .edtov(30000)), ci);

    // initiative and last sequence of A
    state_case(env, normal, 10, init, -1, sent, 3, 0, -1, TxTests::ERR_INITIATIVE, 2, 0, -1,
               TxTests::ERR_INITIATIVE, "SEQ_INIT on A");
    state_case(env, normal, 10, last, -1, sent, 3, 0, -1, TxTests::ERR_STATE, 2, 0, -1,
               TxTests::ERR_STATE, "LAST_SEQ on A");
    state_case(env, normal, 10, 0, -1, sent, 1, init, -1, sent, 2, 0, -1, TxTests::ERR_INITIATIVE,
               "SEQ_INIT on a single-frame B");
    state_case(env, normal, 10, 0, -1, sent, 3, last, -1, sent, 1, 0, -1, TxTests::ERR_STATE,
               "LAST_SEQ on B");

    // A ends with a read error, so it passes nothing on
    state_case(env, normal, 10, init, 5, read, 3, 0, -1, sent, 2, 0, -1, sent,
               "SEQ_INIT on A, read error in its frame 6");
    state_case(env, normal, 10, last, 9, read, 3, 0, -1, sent, 2, 0, -1, sent,
               "LAST_SEQ on A, read error in its last frame");
    state_case(env, normal, 8, init, 0, read, 2, 0, -1, sent, 1, 0, -1, sent,
               "SEQ_INIT on A, read error in its first frame");

    // continuously increasing mode: the counter follows the frames sent
    state_case(env, ci, 10, 0, 4, read, 3, 0, -1, sent, 2, 0, -1, sent,
               "continuously increasing mode, read error in frame 5 of A");
    state_case(env, ci, 10, 0, -1, sent, 3, 0, 0, read, 2, 0, -1, sent,
               "continuously increasing mode, read error in frame 1 of B");
    state_case(env, ci, 10, 0, -1, sent, 4, init, 2, read, 2, 0, -1, sent,
               "continuously increasing mode, SEQ_INIT on B, read error in its frame 3");
    TxSink::ready_percent = 100;
    TxTests::check_registers(env);
    env.check_counters();
  endtask

  static task ahead_peer_open(Env env);
    Login ci;
    TbStats::watchdog = 20_000_000;
    TxTests::begin_test(env);
    Tx2Tests::watch(env);
    cases = 0;
    env.install(2, 24'h3F4002, env.param(.rx_size(512), .ci(1), .edtov(30000)), ci);
    peer_open_case(env, ci);
    TxSink::ready_percent = 100;
    TxTests::check_registers(env);
    env.check_counters();
  endtask

  // ============================================================================
  // Stops with a later sequence waiting
  // ============================================================================
  localparam int STOP_ABORT = 0;
  localparam int STOP_ABTS = 1;
  localparam int STOP_CLOSE = 2;
  localparam int STOP_RELOGIN = 3;

  localparam int STOP_READY = 30;
  localparam int QUEUED_FRAMES = 2;

  // The MAC is held off this long before the stop, so the waiting sequence
  // can be read ahead, and from the stop's own result until this many cycles
  // later, as in the stop sweeps.
  localparam int AHEAD_WAIT = 400;
  localparam int HOLD_CYCLES = 64;

  // A of frames sends, B of next_frames and C of third_frames (none when 0)
  // wait behind it. The stop goes out with A's first frame offered (after
  // -1), at its start (0), after frame after, or with A's last frame begun
  // (after equal to frames), once the MAC has been held off for wait_cycles.
  // The MAC resumes hold_cycles after the stop's own result. B's read can
  // fail in frame next_error.
  static task stop_case(Env env, Login l, int stop, int frames, int next_frames, int after,
                        int latency, int next_error = -1, int third_frames = 0,
                        int wait_cycles = AHEAD_WAIT, int hold_cycles = HOLD_CYCLES);
    Xchg x;
    int tag;
    int next_tag;
    int third_tag;
    int third_result;
    int third_sent;
    int third_want;
    int stop_tag;
    int result;
    int next_result;
    int started;
    int begun_before;
    int begun_after;
    int sent;
    int next_sent;
    int other;
    int done_at;
    int next_want;
    int next_frames_want;
    longint issued;
    longint seen;
    longint limit;
    longint next_lo;
    int segment = segment_of(env, l);
    int align = (7 * cases) % 32;
    string what;
    string mode = "normal";
    string read_ahead = "no";
    if (l.seqcnt_ci()) mode = "continuously increasing";
    if (after < 0) what = "with frame 1 of A offered";
    else if (after == 0) what = "at the start of A";
    else if (after < frames) what = $sformatf("after frame %0d of A", after);
    else what = "with the last frame of A begun";
    what = $sformatf(
        "%s %s, A of %0d frames, B of %0d waiting",
        TxStopTests::stop_name(
            stop
        ),
        what,
        frames,
        next_frames
    );
    if (next_error >= 0)
      what = $sformatf("%s with a read error in its frame %0d", what, next_error + 1);
    if (third_frames > 0) what = $sformatf("%s, C of %0d waiting", what, third_frames);
    what = $sformatf(
        "%s, %s mode, reads at %0d cycles, stop %0d cycles after the MAC halts",
        what,
        mode,
        latency,
        wait_cycles
    );
    if (hold_cycles != HOLD_CYCLES)
      what = $sformatf("%s, MAC resumes %0d cycles after the stop's result", what, hold_cycles);
    cases++;
    TxSink::clear_log();
    TxSink::ready_percent = after < 0 ? 0 : STOP_READY;
    env.mem.r_latency_min = latency;
    env.mem.r_latency_max = latency;
    TxTests::open_tx(env, l, ox_next, x);
    ox_next++;
    TxTests::send_sequence(env, x, frames * segment, TxTests::TXF_RO, tag, align);
    next_lo = next_address(align + 5);
    send_failing(env, x, next_frames * segment, TxTests::TXF_RO, next_error, next_tag, align + 5);
    if (third_frames > 0)
      TxTests::send_sequence(env, x, third_frames * segment, TxTests::TXF_RO, third_tag, align + 9);

    // stop point
    if (after < 0) begin
      limit = TbStats::cycle + 20000;
      while (!TxSink::waiting) begin
        @(negedge env.ctrl.clk);
        if (TbStats::cycle > limit) env.fatal($sformatf("%s: no frame was offered", what));
      end
    end else if (after == 0) begin
      limit = TbStats::cycle + 20000;
      do begin
        TxStopTests::read_started(env, started);
        if (TbStats::cycle > limit) env.fatal($sformatf("%s: the sequence never started", what));
      end while (started == 0);
    end else begin
      TxTests::wait_frames(env, 16'(x.rx_id), after < frames ? after : frames - 1);
    end
    TxSink::ready_percent = 0;
    if (after >= frames) begin
      limit = TbStats::cycle + 20000;
      while (!TxSink::waiting) begin
        @(negedge env.ctrl.clk);
        if (TbStats::cycle > limit)
          env.fatal($sformatf("%s: the last frame of A was not offered", what));
      end
    end
    repeat (wait_cycles) @(negedge env.ctrl.clk);
    issued = TbStats::cycle;
    if (read_before(next_lo, next_lo + next_frames * segment - 1, issued)) read_ahead = "yes";
    begin
      bit [31:0] status;
      int waiting = third_frames > 0 ? 2 : 1;
      env.reg_read(`CFX_REG_TX_STATUS, status);
      env.check(status[21:16] == 6'd1 && status[13:8] == 6'(waiting), $sformatf(
                "%s: TX_STATUS shows %0d sequences started and %0d commands waiting before the stop, expected 1 and %0d",
                what,
                status[21:16],
                status[13:8],
                waiting
                ));
    end
    issued = TbStats::cycle;

    // stop, up to its own observable result
    case (stop)
      STOP_ABORT: begin
        stop_tag = env.tag_next;
        env.exchange_command(`CFX_CMD_ABORT_EXCHANGE, x, result, 1'b0);
        env.wait_command(stop_tag, result);
        env.check(result == 0, $sformatf("%s: the abort ended with %s", what, result_name(result)));
      end
      STOP_CLOSE: begin
        stop_tag = env.tag_next;
        env.exchange_command(`CFX_CMD_CLOSE_EXCHANGE, x, result, 1'b0);
        env.wait_command(stop_tag, result);
        env.check(result == TxTests::ERR_BUSY, $sformatf(
                  "%s: the close of a sending exchange ended with %s, expected COMMAND_ERROR BUSY",
                  what,
                  result_name(
                      result
                  )
                  ));
      end
      STOP_ABTS: begin
        int slots = env.host.slots_taken;
        env.send(TestLib::abts(env, x));
        limit = TbStats::cycle + 20000;
        while (env.host.slots_taken == slots) begin
          @(negedge env.ctrl.clk);
          if (TbStats::cycle > limit)
            env.fatal($sformatf("%s: the ABTS never reached the unsolicited ring", what));
        end
      end
      default: begin
        int code;
        env.login_command(`CFX_LOGIN_OP_RELOGIN, l.slot, 24'h0, 64'h0, code);
      end
    endcase
    seen = TbStats::cycle;
    repeat (hold_cycles) @(negedge env.ctrl.clk);
    TxSink::ready_percent = after >= frames ? 100 : STOP_READY;

    // results and frames
    env.wait_command(tag, result, 400000);
    env.wait_command(next_tag, next_result, 400000);
    third_result = -1;
    if (third_frames > 0) env.wait_command(third_tag, third_result, 400000);
    begun_before = 0;
    begun_after = 0;
    sent = 0;
    next_sent = 0;
    third_sent = 0;
    other = 0;
    foreach (TxSink::log[i]) begin
      if (TxSink::log[i].rx_id != 16'(x.rx_id)) continue;
      if (TxSink::log[i].seq_id == 8'h01) begin
        sent++;
        if (TxSink::log[i].header_cycle > issued) begun_after++;
        else begun_before++;
      end else if (TxSink::log[i].seq_id == 8'h02) begin
        next_sent++;
      end else if (TxSink::log[i].seq_id == 8'h03) begin
        third_sent++;
      end else begin
        other++;
      end
    end
    case (stop)
      STOP_CLOSE: next_want = next_error >= 0 ? TxTests::TX_READ_ERROR : TxTests::TX_SENT;
      STOP_RELOGIN: next_want = TxTests::ERR_TERMINATED;
      default: next_want = TxTests::ERR_STATE;
    endcase
    third_want = stop == STOP_CLOSE ? TxTests::TX_SENT : next_want;
    if (stop != STOP_CLOSE) next_frames_want = 0;
    else if (next_error >= 0) next_frames_want = next_error;
    else next_frames_want = next_frames;
    $display(
        "RESULT tx_ahead_stop %s: A %0d of %0d frames sent, %0d began after the stop, %s; B %0d frames, %s, read before the stop: %s",
        what, sent, frames, begun_after, result_name(result), next_sent, result_name(next_result),
        read_ahead);

    // the stopped sequence
    env.check(begun_after <= QUEUED_FRAMES, $sformatf(
              "%s: %0d frames of A began after the stop (issued at cycle %0d, its result at %0d), at most %0d",
              what,
              begun_after,
              issued,
              seen,
              QUEUED_FRAMES
              ));
    if (after >= frames)
      env.check(result == TxTests::TX_SENT && sent == frames, $sformatf(
                "%s: A ended with %s after %0d of %0d frames, expected TX_DONE reason 0 with its offered last frame sent",
                what,
                result_name(
                    result
                ),
                sent,
                frames
                ));
    else if (frames - begun_before > QUEUED_FRAMES)
      env.check(result == TxTests::TX_STOPPED, $sformatf(
                "%s: A ended with %s, expected TX_DONE reason 2 (%0d frames had not begun at the stop)",
                what,
                result_name(
                    result
                ),
                frames - begun_before
                ));
    else
      env.check(result == TxTests::TX_STOPPED || result == TxTests::TX_SENT, $sformatf(
                "%s: A ended with %s, expected TX_DONE reason 2, or 0 with its last frame chosen",
                what,
                result_name(
                    result
                )
                ));

    // the waiting sequence
    env.check(
        next_result == next_want, $sformatf(
        "%s: B ended with %s, expected %s", what, result_name(next_result), result_name(next_want)
        ));
    env.check(next_sent == next_frames_want && other == 0, $sformatf(
              "%s: %0d frames of B and %0d of other SEQ_IDs sent, expected %0d of B",
              what,
              next_sent,
              other,
              next_frames_want
              ));
    if (third_frames > 0) begin
      env.check(third_result == third_want, $sformatf(
                "%s: C ended with %s, expected %s",
                what,
                result_name(
                    third_result
                ),
                result_name(
                    third_want
                )
                ));
      env.check(third_sent == (stop == STOP_CLOSE ? third_frames : 0), $sformatf(
                "%s: %0d frames of C sent, expected %0d",
                what,
                third_sent,
                stop == STOP_CLOSE ? third_frames : 0
                ));
    end

    // entries of the exchange
    env.wait_quiet();
    done_at = TxStopTests::entry_of_tag(`CFX_CPL_TX_DONE, tag);
    env.check(done_at >= 0, $sformatf("%s: no TX_DONE entry for A (tag %08h)", what, tag));
    if (stop == STOP_CLOSE) begin
      int reports = Tx2Tests::count_seen(
          `CFX_CPL_ABORTED, x.rx_id
      ) + Tx2Tests::count_seen(
          `CFX_CPL_TERMINATED, x.rx_id
      );
      env.check(reports == 0, $sformatf(
                "%s: %0d ABORTED or TERMINATED entries for RX_ID %04h after a failed close",
                what,
                reports,
                x.rx_id
                ));
      env.exchange_command(`CFX_CMD_CLOSE_EXCHANGE, x, result);
      env.check(result == 0, $sformatf(
                "%s: the close after the TX_DONE entries ended with %s", what, result_name(result)
                ));
    end else begin
      int kind = stop == STOP_RELOGIN ? `CFX_CPL_TERMINATED : `CFX_CPL_ABORTED;
      string name = stop == STOP_RELOGIN ? "TERMINATED" : "ABORTED";
      int next = done_at < 0 || done_at + 1 >= Tx2Tests::seen_entry.size() ? -1 : done_at + 1;
      bit follows = next >= 0 && Tx2Tests::seen_entry[next][`CFX_CPL_TYPE] == kind &&
          Tx2Tests::seen_entry[next][`CFX_CPL_RX_ID] == x.rx_id;
      env.check(Tx2Tests::count_seen(kind, x.rx_id) == 1, $sformatf(
                "%s: %0d %s entries for RX_ID %04h, expected 1",
                what,
                Tx2Tests::count_seen(
                    kind, x.rx_id
                ),
                name,
                x.rx_id
                ));
      env.check(follows, $sformatf(
                "%s: the entry right after the TX_DONE of A is not the %s of RX_ID %04h",
                what,
                name,
                x.rx_id
                ));
      env.close_exchange(x);
    end
    clear_read_errors(env);
    env.wait_quiet();
  endtask

  static task stop_begin(Env env, output Login normal, output Login ci);
    TbStats::watchdog = 20_000_000;
    TxTests::begin_test(env);
    Tx2Tests::watch(env);
    watch_reads(env);
    cases = 0;
    env.install(1, 24'h3F5001, env.param(.rx_size(512)), normal);
    env.install(2, 24'h3F5002, env.param(.rx_size(512), .ci(1)), ci);
  endtask

  // Stop points across A for five shapes of A, B and C. The logins and read
  // latencies are taken in turn, and two shapes stop 24 cycles after the MAC
  // halts, while a read of B can still be in flight.
  static task stop_sweep(Env env, int stop);
    Login normal;
    Login ci;
    int shapes[5][3] = '{'{8, 1, 0}, '{8, 3, 0}, '{12, 2, 0}, '{6, 6, 0}, '{8, 2, 2}};
    int turn = 0;
    stop_begin(env, normal, ci);
    foreach (shapes[k]) begin
      int frames = shapes[k][0];
      int points[5] = '{-1, 0, 2, frames - 2, frames - 1};
      foreach (points[p]) begin
        int wait_cycles = p >= 2 && k % 2 == 1 ? 24 : AHEAD_WAIT;
        stop_case(env, turn % 2 ? ci : normal, stop, frames, shapes[k][1], points[p],
                  (turn / 2) % 2 ? 128 : 4, -1, shapes[k][2], wait_cycles);
        turn++;
      end
    end
    $display("RESULT tx_ahead_stop %s: %0d stop points", TxStopTests::stop_name(stop), cases);
    TxSink::ready_percent = 100;
    TxTests::check_registers(env);
  endtask

  // Stops that reach the block while the last frame of A is held at the MAC,
  // after which A ends within a few cycles of the stop and the waiting
  // sequence, read ahead or with its read in flight, would start next
  static task stop_edge(Env env);
    Login normal;
    Login ci;
    int   holds  [6] = '{0, 2, 5, 9, 17, 33};
    stop_begin(env, normal, ci);
    for (int stop = 0; stop < 4; stop++) begin
      foreach (holds[h]) begin
        int turn = 6 * stop + h;
        stop_case(env, turn % 2 ? ci : normal, stop, 6, 1 + turn % 3, 6, turn % 4 < 2 ? 4 : 128, -1,
                  turn % 5 == 0 ? 2 : 0, turn % 3 == 0 ? 0 : 40, holds[h]);
      end
    end
    $display("RESULT tx_ahead_stop_edge: %0d stop points", cases);
    TxSink::ready_percent = 100;
    TxTests::check_registers(env);
  endtask

  // ABORT_EXCHANGE or ABTS, up to its own result at cycle seen
  static task race_stop(Env env, Xchg x, int stop, string what, output longint seen);
    int stop_tag;
    int result;
    longint limit;
    if (stop == STOP_ABORT) begin
      stop_tag = env.tag_next;
      env.exchange_command(`CFX_CMD_ABORT_EXCHANGE, x, result, 1'b0);
      env.wait_command(stop_tag, result);
      env.check(result == 0, $sformatf("%s: the abort ended with %s", what, result_name(result)));
    end else begin
      int slots = env.host.slots_taken;
      env.send(TestLib::abts(env, x));
      limit = TbStats::cycle + 20000;
      while (env.host.slots_taken == slots) begin
        @(negedge env.ctrl.clk);
        if (TbStats::cycle > limit)
          env.fatal($sformatf("%s: the ABTS never reached the unsolicited ring", what));
      end
    end
    seen = TbStats::cycle;
  endtask

  // A sent whole; B failed its start with no frame, or started and stopped;
  // one ABORTED, right after B's TX_DONE when B started
  static task race_results(Env env, Xchg x, int tag, int next_tag, longint seen, string what);
    int result;
    int next_result;
    int sent = 0;
    int next_sent = 0;
    int next_after = 0;
    int done_at;
    int aborted_at;
    env.wait_command(tag, result, 400000);
    env.wait_command(next_tag, next_result, 400000);
    env.wait_quiet();
    foreach (TxSink::log[i]) begin
      if (TxSink::log[i].rx_id != 16'(x.rx_id)) continue;
      if (TxSink::log[i].seq_id == 8'h01) sent++;
      else next_sent++;
      if (TxSink::log[i].seq_id != 8'h01 && TxSink::log[i].header_cycle > seen) next_after++;
    end
    $display(
        "RESULT tx_ahead_stop_race %s: A %s, B %s with %0d frames, %0d begun after the stop's result",
        what, result_name(result), result_name(next_result), next_sent, next_after);

    // A was offered whole before the stop
    env.check(result == TxTests::TX_SENT && sent == 6, $sformatf(
              "%s: A ended with %s after %0d of 6 frames, expected TX_DONE reason 0",
              what,
              result_name(
                  result
              ),
              sent
              ));

    // B fails its start, or starts and stops
    if (next_result == TxTests::ERR_STATE)
      env.check(next_sent == 0, $sformatf(
                "%s: B failed its start (STATE) but sent %0d frames", what, next_sent));
    else
      env.check(
          (next_result == TxTests::TX_STOPPED || next_result == TxTests::TX_SENT) &&
                    next_after <= QUEUED_FRAMES,
          $sformatf(
          "%s: B ended with %s and %0d of its frames began after the stop's result, expected COMMAND_ERROR STATE, or TX_DONE with at most %0d",
          what,
          result_name(
              next_result
          ),
          next_after,
          QUEUED_FRAMES
          ));

    // one ABORTED, right after B's TX_DONE when B started
    env.check(Tx2Tests::count_seen(`CFX_CPL_ABORTED, x.rx_id) == 1, $sformatf(
              "%s: %0d ABORTED entries for RX_ID %04h, expected 1",
              what,
              Tx2Tests::count_seen(
                  `CFX_CPL_ABORTED, x.rx_id
              ),
              x.rx_id
              ));
    done_at = TxStopTests::entry_of_tag(`CFX_CPL_TX_DONE, next_tag);
    aborted_at = Tx2Tests::find_entry(`CFX_CPL_ABORTED, x.rx_id);
    if (done_at >= 0)
      env.check(aborted_at == done_at + 1, $sformatf(
                "%s: ABORTED is entry %0d, B's TX_DONE entry %0d", what, aborted_at, done_at));
    env.close_exchange(x);
    env.wait_quiet();
  endtask

  // A stop issued delay cycles after the MAC takes up the last frame of A
  // again, so that it reaches the block around the end of A and the start of
  // B. Their order is free (Interface Specification, section 13): B fails its
  // start and sends nothing, or starts and is stopped, with at most the two
  // frames queued for the MAC begun after the stop's own result.
  static task race_case(Env env, Login l, int stop, int next_frames, int delay, int latency);
    Xchg x;
    int tag;
    int next_tag;
    longint seen;
    longint limit;
    int segment = segment_of(env, l);
    string mode = "normal";
    string what;
    if (l.seqcnt_ci()) mode = "continuously increasing";
    what = $sformatf(
        "%s %0d cycles after the last frame of A resumes, B of %0d waiting, %s mode, reads at %0d cycles",
        TxStopTests::stop_name(
            stop
        ),
        delay,
        next_frames,
        mode,
        latency
    );
    cases++;
    TxSink::clear_log();
    TxSink::ready_percent = STOP_READY;
    env.mem.r_latency_min = latency;
    env.mem.r_latency_max = latency;
    TxTests::open_tx(env, l, ox_next, x);
    ox_next++;
    TxTests::send_sequence(env, x, 6 * segment, TxTests::TXF_RO, tag, cases % 32);
    TxTests::send_sequence(env, x, next_frames * segment, TxTests::TXF_RO, next_tag,
                           (cases + 11) % 32);

    // last frame of A offered and held, then taken up at full rate
    TxTests::wait_frames(env, 16'(x.rx_id), 5);
    TxSink::ready_percent = 0;
    limit = TbStats::cycle + 20000;
    while (!TxSink::waiting) begin
      @(negedge env.ctrl.clk);
      if (TbStats::cycle > limit)
        env.fatal($sformatf("%s: the last frame of A was not offered", what));
    end
    repeat (AHEAD_WAIT) @(negedge env.ctrl.clk);
    TxSink::ready_percent = 100;
    repeat (delay) @(negedge env.ctrl.clk);
    race_stop(env, x, stop, what, seen);
    race_results(env, x, tag, next_tag, seen, what);
  endtask

  // The same stops delay cycles after the last frame of A has gone, while
  // long sequences of 16 other exchanges hold the sequencer slots, so that
  // the start of B can wait for a free slot
  static task busy_case(Env env, Login l, Xchg others[$], int stop, int delay);
    Xchg x;
    int tag;
    int next_tag;
    int other_tags[$];
    longint seen;
    int segment = segment_of(env, l);
    string what = $sformatf(
        "%s %0d cycles after the last frame of A, B of 2 waiting, %0d other exchanges sending",
        TxStopTests::stop_name(
            stop
        ),
        delay,
        others.size()
    );
    cases++;
    TxSink::clear_log();
    TxSink::ready_percent = 100;
    env.mem.r_latency_min = 64;
    env.mem.r_latency_max = 128;
    TxTests::open_tx(env, l, ox_next, x);
    ox_next++;
    TxTests::send_sequence(env, x, 6 * segment, TxTests::TXF_RO, tag, cases % 32);
    TxTests::send_sequence(env, x, 2 * segment, TxTests::TXF_RO, next_tag, (cases + 11) % 32);
    foreach (others[i]) begin
      int other_tag;
      TxTests::send_sequence(env, others[i], 40 * segment_of(env, others[i].login), TxTests::TXF_RO,
                             other_tag, i);
      other_tags.push_back(other_tag);
    end
    TxTests::wait_frames(env, 16'(x.rx_id), 6);
    repeat (delay) @(negedge env.ctrl.clk);
    race_stop(env, x, stop, what, seen);
    race_results(env, x, tag, next_tag, seen, what);
    foreach (other_tags[i])
      TxTests::expect_result(env, other_tags[i], TxTests::TX_SENT, $sformatf(
                             "%s: sequence of another exchange", what), 400000);
  endtask

  static task stop_busy(Env env);
    Login normal;
    Login ci;
    Xchg  others [$];
    int   delays [4] = '{0, 8, 32, 128};
    stop_begin(env, normal, ci);
    open_many(env, normal, 16'h6700, 16, others);
    foreach (delays[d]) begin
      busy_case(env, d % 2 ? ci : normal, others, STOP_ABORT, delays[d]);
      busy_case(env, d % 2 ? normal : ci, others, STOP_ABTS, delays[d]);
    end
    $display("RESULT tx_ahead_stop_busy: %0d stop points", cases);
    TxSink::ready_percent = 100;
    TxTests::check_registers(env);
  endtask

  static task stop_race(Env env);
    Login normal;
    Login ci;
    stop_begin(env, normal, ci);
    for (int delay = 0; delay <= 80; delay += 4) begin
      int turn = delay / 4;
      race_case(env, turn % 2 ? ci : normal, STOP_ABORT, 1 + turn % 3, delay,
                turn % 4 < 2 ? 4 : 128);
      race_case(env, turn % 2 ? normal : ci, STOP_ABTS, 1 + (turn + 1) % 3, delay,
                turn % 4 < 2 ? 128 : 4);
    end
    $display("RESULT tx_ahead_stop_race: %0d stop points", cases);
    TxSink::ready_percent = 100;
    TxTests::check_registers(env);
  endtask

  // ============================================================================
  // Read errors of a sequence waiting behind another
  // ============================================================================
  static task ahead_read_error(Env env);
    Login normal;
    Login ci;
    int   sent = TxTests::TX_SENT;
    int   read = TxTests::TX_READ_ERROR;
    stop_begin(env, normal, ci);

    // B fails while A sends; C follows B
    for (int e = 0; e < 3; e++)
      state_case(env, normal, 10, 0, -1, sent, 3, 0, e, read, 2, 0, -1, sent, $sformatf(
                 "read error in frame %0d of a 3-frame B", e + 1));
    state_case(env, normal, 10, 0, -1, sent, 1, 0, 0, read, 2, 0, -1, sent,
               "read error in a single-frame B");
    state_case(env, ci, 10, 0, -1, sent, 6, 0, 3, read, 3, 0, -1, sent,
               "continuously increasing mode, read error in frame 4 of a 6-frame B");
    state_case(env, normal, 10, 0, -1, sent, 3, TxTests::TXF_SEQ_INIT, 1, read, 2, 0, -1, sent,
               "SEQ_INIT on B, read error in its frame 2");
    state_case(env, normal, 10, TxTests::TXF_SEQ_INIT, -1, sent, 1, 0, 0, TxTests::ERR_INITIATIVE,
               2, 0, -1, TxTests::ERR_INITIATIVE, "SEQ_INIT on A, read error in a single-frame B");
    state_case(env, normal, 10, 0, 9, read, 3, 0, -1, sent, 2, 0, -1, sent,
               "read error in the last frame of A, B waiting");

    // a stop before B starts: its start fails, or B runs after a failed close
    stop_case(env, normal, STOP_ABORT, 10, 3, 4, 128, 0);
    stop_case(env, ci, STOP_ABTS, 10, 1, 9, 4, 0);
    stop_case(env, normal, STOP_RELOGIN, 8, 2, 5, 128, 1);
    stop_case(env, normal, STOP_CLOSE, 10, 3, 6, 128, 1);
    stop_case(env, ci, STOP_CLOSE, 8, 4, 7, 4, 2);
    TxSink::ready_percent = 100;
    TxTests::check_registers(env);
  endtask

  // ---- Dispatch ---------------------------------------------------------------------------
  static task run(Env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "tx_rate_512": rate_512(env);
      "tx_rate_2112": rate_2112(env);
      "tx_rate_mixed": rate_mixed(env);
      "tx_rate_exchanges": rate_exchanges(env);
      "tx_ahead_order": ahead_order(env);
      "tx_ahead_state": ahead_state(env);
      "tx_ahead_peer_open": ahead_peer_open(env);
      "tx_ahead_stop_abort": stop_sweep(env, STOP_ABORT);
      "tx_ahead_stop_abts": stop_sweep(env, STOP_ABTS);
      "tx_ahead_stop_close": stop_sweep(env, STOP_CLOSE);
      "tx_ahead_stop_relogin": stop_sweep(env, STOP_RELOGIN);
      "tx_ahead_stop_edge": stop_edge(env);
      "tx_ahead_stop_race": stop_race(env);
      "tx_ahead_stop_busy": stop_busy(env);
      "tx_ahead_read_error": ahead_read_error(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
