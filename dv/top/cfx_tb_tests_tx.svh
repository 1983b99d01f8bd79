// ============================================================================
// cfx_tb_tests_tx.svh : top-level transmit tests
// ============================================================================

class TxTests;
  // ---- Encodings ------------------------------------------------------------------
  localparam bit [11:0] REG_TX_FRAMES = 12'h0C0;
  localparam bit [11:0] REG_TX_STATUS = 12'h0C4;

  localparam int TXF_FIRST_SEQ = 1;
  localparam int TXF_LAST_SEQ = 2;
  localparam int TXF_SEQ_INIT = 4;
  localparam int TXF_RO = 8;

  // wait_command results of a transmit command that ended with TX_DONE
  localparam int TX_SENT = 'h100;
  localparam int TX_READ_ERROR = 'h101;
  localparam int TX_STOPPED = 'h102;

  localparam int ERR_RX_ID = 2;
  localparam int ERR_BUSY = 3;
  localparam int ERR_RANGE = 4;
  localparam int ERR_TERMINATED = 6;
  localparam int ERR_INITIATIVE = 7;
  localparam int ERR_STATE = 8;

  localparam bit [7:0] RCTL_XFER_RDY = 8'h05;
  localparam bit [7:0] RCTL_RESPONSE = 8'h07;

  static longint buffer_next = TX_BASE;

  // ---- Helpers --------------------------------------------------------------------
  // Random payload in host memory, align bytes past a 64-byte boundary
  static function longint buffer(int length, int align = 0);
    longint addr = ((buffer_next + 63) & ~64'd63) + longint'(align);
    if (addr + length + 128 >= TX_BASE + TX_SIZE) addr = TX_BASE + longint'(align);
    for (int i = 0; i < length; i++) tb_mem_host_write(addr + i, $urandom_range(255));
    buffer_next = addr + length + 64;
    return addr;
  endfunction

  static task send_sequence(Env env, Xchg x, int length, int flags, output int tag,
                            input int align = 0, input int r_ctl = RCTL_DATA,
                            input int parameter_ = 0, input int df_ctl = 0);
    bit [31:0] none[6] = '{default: 0};
    longint addr = buffer(length <= 32'hFFFFFF ? length : 0, align);
    tag = env.tag_next++;
    env.host.submit_tx(`CFX_CMD_SEND_SEQUENCE, x.rx_id, tag, length, addr, r_ctl, TYPE_FCP, df_ctl,
                       flags, parameter_, none);
  endtask

  static task send_frame(Env env, bit [31:0] words[6], int length, output int tag,
                         input int align = 0);
    longint addr = buffer(length <= env.max_payload ? length : 0, align);
    tag = env.tag_next++;
    env.host.submit_tx(`CFX_CMD_SEND_FRAME, 0, tag, length, addr, 0, 0, 0, 0, 0, words);
  endtask

  // Header words of a SEND_FRAME reply on exchange x
  static function void reply_words(Env env, Xchg x, bit [7:0] r_ctl, bit [15:0] seq_cnt,
                                   ref bit [31:0] words[6]);
    words[0] = {r_ctl, x.login.s_id};
    words[1] = {8'h00, env.port_id};
    words[2] = {TYPE_FCP, 24'h980000};
    words[3] = {8'h40, 8'h00, seq_cnt};
    words[4] = {x.ox_id, 16'(x.rx_id)};
    words[5] = 32'h0;
  endfunction

  static function string result_text(int result);
    if (result >= TX_SENT) return $sformatf("TX_DONE reason %0d", result - TX_SENT);
    if (result == 0) return "COMMAND_DONE";
    return $sformatf("COMMAND_ERROR reason %0d", result);
  endfunction

  static task expect_result(Env env, int tag, int want, string what, int limit = 400000);
    int result;
    env.wait_command(tag, result, limit);
    env.check(
        result == want, $sformatf(
        "%s: tag %08h ended with %s, expected %s", what, tag, result_text(result), result_text(want)
        ));
  endtask

  static task read_status(Env env, output int active, output int waiting);
    bit [31:0] value;
    env.reg_read(REG_TX_STATUS, value);
    active  = int'(value[4:0]);
    waiting = int'(value[13:8]);
  endtask

  // TX_FRAMES against the frames the sink took, TX_STATUS empty
  static task check_registers(Env env);
    bit [31:0] value;
    int active;
    int waiting;
    env.wait_quiet();
    env.reg_read(REG_TX_FRAMES, value);
    env.check(value == 32'(TxSink::frames), $sformatf(
              "TX_FRAMES is %0d, the MAC took %0d frames", value, TxSink::frames));
    read_status(env, active, waiting);
    env.check(active == 0 && waiting == 0, $sformatf(
              "TX_STATUS shows %0d active and %0d waiting with nothing to send", active, waiting));
  endtask

  // Exchange opened by an FCP command, which passes the initiative to the port
  static task open_tx(Env env, Login l, bit [15:0] ox_id, output Xchg x,
                      input int policy = POLICY_PROCESS, input int buffer_length = 0);
    int result;
    env.open_exchange(l, ox_id, policy, x);
    if (buffer_length > 0) begin
      env.post_buffer(x, buffer_length, result);
      env.check(result == 0, $sformatf("POST_BUFFER for OX_ID %04h failed (%0d)", ox_id, result));
    end
    env.wait_quiet();
  endtask

  static function int frames_of(Env env, Login l, int length);
    int segment = (l.rx_size() & ~3) < env.max_payload ? (l.rx_size() & ~3) : env.max_payload;
    return (length + segment - 1) / segment;
  endfunction

  // Frames of the log that belong to an RX_ID
  static function int count_frames(bit [15:0] rx_id);
    int count = 0;
    foreach (TxSink::log[i]) if (TxSink::log[i].rx_id == rx_id) count++;
    return count;
  endfunction

  static task wait_frames(Env env, bit [15:0] rx_id, int count, int limit = 200000);
    longint started = TbStats::cycle;
    while (count_frames(
        rx_id
    ) < count) begin
      @(negedge env.ctrl.clk);
      if (TbStats::cycle - started > limit)
        env.fatal($sformatf(
                  "RX_ID %04h sent fewer than %0d frames in %0d cycles", rx_id, count, limit));
    end
  endtask

  // Between two frames of one RX_ID no other RX_ID sends twice
  static function void check_round_robin(Env env, string what);
    int seen[int];
    int last_index[int];
    foreach (TxSink::log[i]) begin
      int rx_id = int'(TxSink::log[i].rx_id);
      if (last_index.exists(rx_id)) begin
        int between[int];
        for (int k = last_index[rx_id] + 1; k < i; k++) begin
          int other = int'(TxSink::log[k].rx_id);
          between[other] = between.exists(other) ? between[other] + 1 : 1;
          if (between[other] == 2) begin
            env.error($sformatf(
                      "%s: RX_ID %04h sent twice between frames %0d and %0d of RX_ID %04h",
                      what,
                      other,
                      last_index[rx_id],
                      i,
                      rx_id
                      ));
            return;
          end
        end
      end
      last_index[rx_id] = i;
    end
  endfunction

  // The sequences of one RX_ID follow each other whole
  static function void check_no_interleave(Env env, string what);
    bit [7:0] current[int];
    bit ended[int];
    foreach (TxSink::log[i]) begin
      int rx_id = int'(TxSink::log[i].rx_id);
      bit [7:0] seq_id = TxSink::log[i].seq_id;
      if (current.exists(rx_id) && current[rx_id] != seq_id && !ended[rx_id])
        env.error($sformatf(
                  "%s: RX_ID %04h starts SEQ_ID %02h while SEQ_ID %02h has not sent its last frame",
                  what,
                  rx_id,
                  seq_id,
                  current[rx_id]
                  ));
      if (current.exists(rx_id) && current[rx_id] != seq_id && seq_id != current[rx_id] + 8'd1)
        env.error(
            $sformatf(
            "%s: RX_ID %04h SEQ_ID %02h follows SEQ_ID %02h", what, rx_id, seq_id, current[rx_id]));
      current[rx_id] = seq_id;
      ended[rx_id]   = TxSink::log[i].f_ctl[19];
    end
  endfunction

  static task begin_test(Env env, int cmd_log2 = 8, int cpl_log2 = 12, int uns_log2 = 8);
    TxSink::clear_log();
    TxSink::keep_log = 1'b1;
    env.start(cmd_log2, cpl_log2, uns_log2);
  endtask

  // ---- Segmentation and fill ------------------------------------------------------
  static task segment_run(Env env, int rx_size, int lengths[$]);
    Login l;
    Xchg  x;
    int   tags[$];
    begin_test(env);
    env.install(1, 24'h3A0001, env.param(.rx_size(rx_size)), l);
    open_tx(env, l, 16'h2000, x);
    foreach (lengths[i]) begin
      int tag;
      send_sequence(env, x, lengths[i], TXF_RO | (i == 0 ? TXF_FIRST_SEQ : 0), tag, (7 * i) % 32,
                    RCTL_DATA, 32'h1000 * i);
      tags.push_back(tag);
    end
    foreach (tags[i]) expect_result(env, tags[i], TX_SENT, $sformatf("length %0d", lengths[i]));
    env.check(TxSink::log.size() == 0 || TxSink::log.size() >= lengths.size(),
              "fewer frames than sequences");
    begin
      int want = 0;
      foreach (lengths[i]) want += frames_of(env, l, lengths[i]);
      env.check(TxSink::log.size() == want, $sformatf(
                "%0d frames sent, segmentation at %0d gives %0d",
                TxSink::log.size(),
                (rx_size & ~3) < env.max_payload ? (rx_size & ~3) : env.max_payload,
                want
                ));
    end
    check_registers(env);
  endtask

  static task segment_256(Env env);
    segment_run(env, 256, '{256, 257, 5000, 4 * 256, 1, 65536 + 3});
  endtask

  static task segment_2112(Env env);
    segment_run(env, 2112, '{2112, 3 * 2112, 3 * 2112 + 1, 50000, 100});
  endtask

  static task segment_odd(Env env);
    segment_run(env, 1000, '{999, 1000, 1001, 4999, 10001});
    segment_run(env, 1002, '{1002, 2005, 7777});
  endtask

  // Fill on the last frame of sequences and of SEND_FRAME
  static task fill(Env env);
    Login l;
    Xchg x;
    int tags[$];
    int lengths[$] = '{1, 2, 3, 4, 5, 6, 7, 8, 31, 33, 34, 35, 2113, 2114, 2115, 2116};
    bit [31:0] words[6];
    begin_test(env);
    env.install(1, 24'h3A0002, env.param(.rx_size(2112)), l);
    open_tx(env, l, 16'h2010, x);
    foreach (lengths[i]) begin
      int tag;
      send_sequence(env, x, lengths[i], i % 2 ? TXF_RO : 0, tag, (5 * i) % 32);
      tags.push_back(tag);
    end
    for (int length = 0; length < 8; length++) begin
      int tag;
      reply_words(env, x, 8'h84, 16'(length), words);
      words[2][1:0] = 2'b11;
      send_frame(env, words, length, tag, length * 3);
      tags.push_back(tag);
    end
    begin
      int tag;
      reply_words(env, x, 8'h84, 16'h0100, words);
      send_frame(env, words, env.max_payload, tag, 9);
      tags.push_back(tag);
    end
    foreach (tags[i]) expect_result(env, tags[i], TX_SENT, $sformatf("transmit command %0d", i));
    check_registers(env);
  endtask

  // ---- SEQ_CNT modes ---------------------------------------------------------------
  static task seqcnt(Env env);
    Login normal;
    Login ci;
    Xchg x;
    Xchg y;
    Frame frames[$];
    Frame f;
    int tag;
    int losses;
    bit [15:0] steps[2] = '{16'h7FF0, 16'hFFF0};
    begin_test(env);

    // normal mode: every sequence starts at 0
    env.install(1, 24'h3A0003, env.param(.rx_size(256)), normal);
    open_tx(env, normal, 16'h2020, x);
    for (int i = 0; i < 3; i++) begin
      send_sequence(env, x, 3 * 256 + 10, 0, tag);
      expect_result(env, tag, TX_SENT, "normal mode sequence");
    end
    foreach (TxSink::log[i])
      if (TxSink::log[i].seq_cnt != 16'(i % 4))
        env.error($sformatf(
                  "normal mode frame %0d has SEQ_CNT %04h, expected %04h",
                  i,
                  TxSink::log[i].seq_cnt,
                  i % 4
                  ));

    // continuously increasing: the peer moves the counter near the wrap, in
    // two steps because a SEQ_CNT half the range ahead counts as behind
    env.install(2, 24'h3A0004, env.param(.rx_size(256), .ci(1)), ci);
    open_tx(env, ci, 16'h2021, y, POLICY_PROCESS, 65536);
    foreach (steps[i]) begin
      f = env.data(y, y.next_seq_id, steps[i], 64 * i, 64, 1, 1);
      f.flags[FL_SEQ_INIT] = 1'b1;
      y.next_seq_id++;
      env.send(f);
      env.wait_quiet();
      env.check(f.drop == REF_ACCEPT, $sformatf(
                "the peer's frame with SEQ_CNT %04h was dropped (%0d)", steps[i], f.drop));
    end
    TxSink::clear_log();
    send_sequence(env, y, 40 * 256 - 3, TXF_RO, tag);
    expect_result(env, tag, TX_SENT, "continuously increasing sequence across the wrap");
    env.check(TxSink::log.size() == 40, $sformatf("%0d frames, expected 40", TxSink::log.size()));
    if (TxSink::log.size() == 40) begin
      env.check(TxSink::log[0].seq_cnt == 16'hFFF1, $sformatf(
                "first SEQ_CNT %04h, expected FFF1", TxSink::log[0].seq_cnt));
      env.check(TxSink::log[39].seq_cnt == 16'h0018, $sformatf(
                "last SEQ_CNT %04h, expected 0018", TxSink::log[39].seq_cnt));
    end

    // the peer's next sequence continues the one counter with no loss
    losses = env.host.count_type(`CFX_CPL_LOSS);
    y.next_cnt = 16'h0019;
    y.next_offset = 0;
    env.send_sequence(y, 3 * 256, 256, frames);
    env.wait_quiet();
    env.check(env.host.count_type(`CFX_CPL_LOSS) == losses,
              "the peer's sequence after the transmitted one reported a loss");
    check_registers(env);
  endtask

  // The longest sequence: 65,536 frames of 256 bytes, SEQ_CNT 0000 to FFFF
  static task length_max(Env env);
    Login l;
    Xchg  x;
    int   tag;
    TbStats::watchdog = 20_000_000;
    begin_test(env);
    TxSink::ready_percent = 100;
    TxSink::keep_log = 1'b0;
    env.install(1, 24'h3A0014, env.param(.rx_size(256)), l);
    open_tx(env, l, 16'h2050, x);
    send_sequence(env, x, 32'hFF_FFFF, TXF_RO, tag, 1);
    expect_result(env, tag, TX_SENT, "sequence of 16,777,215 bytes", 4000000);
    env.check(TxSink::frames == 65536, $sformatf("%0d frames, expected 65,536", TxSink::frames));
    check_registers(env);
  endtask

  // ---- Sequence initiative ----------------------------------------------------------
  // FCP write: transfer ready out, data in, response out
  static task write_exchange(Env env);
    Login l;
    Xchg  x;
    Frame frames[$];
    int   tag;
    begin_test(env);
    env.install(1, 24'h3A0005, env.param(.rx_size(2112)), l);
    open_tx(env, l, 16'h2030, x, POLICY_PROCESS, 65536);

    send_sequence(env, x, 12, TXF_SEQ_INIT, tag, 0, RCTL_XFER_RDY);
    expect_result(env, tag, TX_SENT, "transfer ready");
    send_sequence(env, x, 12, 0, tag, 0, RCTL_XFER_RDY);
    expect_result(env, tag, ERR_INITIATIVE, "a send after the initiative was passed");

    env.send_sequence(x, 8192, 2048, frames, 1, 1, 0);
    frames[frames.size()-1].flags[FL_SEQ_INIT] = 1'b1;
    TestLib::send_all(env, frames);
    env.wait_quiet();

    send_sequence(env, x, 24, TXF_LAST_SEQ, tag, 0, RCTL_RESPONSE);
    expect_result(env, tag, TX_SENT, "response");
    env.wait_quiet();
    env.check(env.host.completions.size() > 0 && env.host.count_entries(`CFX_CPL_TX_DONE, x.rx_id
              ) == 2, "the response did not end with TX_DONE");
    send_sequence(env, x, 24, 0, tag, 0, RCTL_RESPONSE);
    expect_result(env, tag, ERR_STATE, "a send after the last sequence");
    env.close_exchange(x);
    check_registers(env);
  endtask

  // FCP read: data out, then response out with the last sequence, queued together
  static task read_exchange(Env env);
    Login l;
    Xchg  x;
    int   data_tag;
    int   response_tag;
    int   frames;
    begin_test(env);
    env.install(1, 24'h3A0006, env.param(.rx_size(1024), .ci(1)), l);
    open_tx(env, l, 16'h2040, x);
    send_sequence(env, x, 20000, TXF_RO, data_tag, 3);
    send_sequence(env, x, 24, TXF_LAST_SEQ, response_tag, 0, RCTL_RESPONSE);
    expect_result(env, data_tag, TX_SENT, "read data");
    expect_result(env, response_tag, TX_SENT, "read response");
    frames = TxSink::log.size();
    env.check(frames == 21, $sformatf("%0d frames, expected 20 data and 1 response", frames));
    if (frames == 21) begin
      env.check(TxSink::log[20].seq_id == TxSink::log[0].seq_id + 8'd1,
                "the response does not use the next SEQ_ID");
      env.check(TxSink::log[20].seq_cnt == TxSink::log[19].seq_cnt + 16'd1,
                "the response does not continue the SEQ_CNT of the data");
      env.check(TxSink::log[0].seq_cnt == 16'd1, $sformatf(
                "first data SEQ_CNT %04h, expected 0001 after the command", TxSink::log[0].seq_cnt
                ));
    end
    check_no_interleave(env, "read exchange");
    env.close_exchange(x);
    check_registers(env);
  endtask

  // ---- Order and limits --------------------------------------------------------------
  // 16 active sequences go round-robin; the 17th waits for a free slot
  static task round_robin(Env env);
    Login l;
    Xchg x[$];
    int tags[$];
    int active;
    int waiting;
    bit seen;
    longint first_end;
    longint seventeenth;
    begin_test(env);
    TxSink::ready_percent = 100;
    env.install(1, 24'h3A0007, env.param(.rx_size(512)), l);
    for (int i = 0; i < 17; i++) begin
      Xchg one;
      open_tx(env, l, 16'h2100 + 16'(i), one);
      x.push_back(one);
    end
    foreach (x[i]) begin
      int tag;
      send_sequence(env, x[i], 24 * 512, TXF_RO, tag, i);
      tags.push_back(tag);
    end

    // a SEND_FRAME behind the 17th sequence takes the second free slot
    begin
      int tag;
      bit [31:0] words[6];
      reply_words(env, x[0], 8'h84, 16'h0, words);
      words[4][15:0] = 16'hFFFF;
      send_frame(env, words, 40, tag, 3);
      tags.push_back(tag);
    end
    seen = 1'b0;
    repeat (400) begin
      read_status(env, active, waiting);
      if (active == 16 && waiting == 2) seen = 1'b1;
      if (seen || count_frames(16'(x[16].rx_id)) != 0) break;
    end
    env.check(seen, $sformatf(
              "TX_STATUS never showed 16 active and 2 waiting (last %0d and %0d)", active, waiting
              ));
    foreach (tags[i]) expect_result(env, tags[i], TX_SENT, $sformatf("command %0d", i));

    first_end   = -1;
    seventeenth = -1;
    foreach (TxSink::log[i]) begin
      if (TxSink::log[i].f_ctl[19] && first_end < 0) first_end = TxSink::log[i].last_cycle;
      if (TxSink::log[i].rx_id == 16'(x[16].rx_id) && seventeenth < 0)
        seventeenth = TxSink::log[i].header_cycle;
    end
    env.check(first_end >= 0 && seventeenth > first_end, $sformatf(
              "the 17th sequence sent its first frame at cycle %0d, before the first sequence ended (%0d)",
              seventeenth,
              first_end
              ));
    check_round_robin(env, "16 exchanges");
    check_registers(env);
  endtask

  // At most CONCURRENT_SEQ sequences of one login send at a time
  static task concurrent(Env env);
    Login l;
    Xchg x[$];
    int tags[$];
    int sending;
    int most;
    bit open_seq[int];
    begin_test(env);
    env.install(1, 24'h3A0013, env.param(.rx_size(512), .concurrent(2)), l);
    for (int i = 0; i < 5; i++) begin
      Xchg one;
      open_tx(env, l, 16'h2280 + 16'(i), one);
      x.push_back(one);
    end
    foreach (x[i]) begin
      int tag;
      send_sequence(env, x[i], 12 * 512, 0, tag);
      tags.push_back(tag);
    end
    foreach (tags[i]) expect_result(env, tags[i], TX_SENT, "sequence under CONCURRENT_SEQ 2");
    sending = 0;
    most = 0;
    foreach (TxSink::log[i]) begin
      int rx_id = int'(TxSink::log[i].rx_id);
      if (!open_seq.exists(rx_id) || !open_seq[rx_id]) begin
        open_seq[rx_id] = 1'b1;
        sending++;
      end
      if (sending > most) most = sending;
      if (TxSink::log[i].f_ctl[19]) begin
        open_seq[rx_id] = 1'b0;
        sending--;
      end
    end
    env.check(most <= 2, $sformatf(
              "%0d sequences of a login with CONCURRENT_SEQ 2 sent at one time", most));
    check_registers(env);
  endtask

  // A second sequence of one exchange waits; another exchange's does not
  static task second_waiting(Env env);
    Login l;
    Xchg a;
    Xchg b;
    int a1;
    int a2;
    int b1;
    longint a1_last;
    longint a2_first;
    longint b1_first;
    begin_test(env);
    env.install(1, 24'h3A0008, env.param(.rx_size(512)), l);
    open_tx(env, l, 16'h2200, a);
    open_tx(env, l, 16'h2201, b);
    send_sequence(env, a, 30 * 512, 0, a1);
    send_sequence(env, a, 10 * 512, 0, a2);
    send_sequence(env, b, 10 * 512, 0, b1);

    // the peer passes an initiative the port already holds, while it sends
    begin
      Frame f;
      wait_frames(env, 16'(a.rx_id), 2);
      f = env.data(a, a.next_seq_id, 16'h0, 0, 64, 1, 1);
      f.flags[FL_SEQ_INIT] = 1'b1;
      a.next_seq_id++;
      env.send(f);
    end
    expect_result(env, a1, TX_SENT, "first sequence");
    expect_result(env, a2, TX_SENT, "second sequence");
    expect_result(env, b1, TX_SENT, "other exchange");
    a1_last  = -1;
    a2_first = -1;
    b1_first = -1;
    foreach (TxSink::log[i]) begin
      TxRecord r = TxSink::log[i];
      if (r.rx_id == 16'(a.rx_id) && r.f_ctl[19] && a1_last < 0) a1_last = r.last_cycle;
      if (r.rx_id == 16'(a.rx_id) && a1_last >= 0 && a2_first < 0 && !r.f_ctl[19])
        a2_first = r.header_cycle;
      if (r.rx_id == 16'(b.rx_id) && b1_first < 0) b1_first = r.header_cycle;
    end
    env.check(a2_first > a1_last, "the second sequence began before the first ended");
    env.check(b1_first >= 0 && b1_first < a1_last,
              "the other exchange's sequence waited behind the first sequence");
    check_no_interleave(env, "second sequence");
    check_registers(env);
  endtask

  // Several exchanges, several sequences each, random lengths and MAC backpressure
  static task traffic(Env env, int exchanges, int sequences, int ready, string what,
                      int latency = -1);
    Login l;
    Xchg x[$];
    int tags[$];
    begin_test(env);
    TxSink::ready_percent = ready;
    if (latency >= 0) begin
      env.mem.r_latency_min = latency;
      env.mem.r_latency_max = latency;
    end
    env.install(1, 24'h3A0009, env.param(.rx_size(1024)), l);
    for (int i = 0; i < exchanges; i++) begin
      Xchg one;
      open_tx(env, l, 16'h2300 + 16'(i), one);
      x.push_back(one);
    end
    for (int s = 0; s < sequences; s++) begin
      foreach (x[i]) begin
        int tag;
        send_sequence(env, x[i], $urandom_range(6000, 1), $urandom_range(1) ? TXF_RO : 0, tag,
                      $urandom_range(31));
        tags.push_back(tag);
      end
    end
    foreach (tags[i]) expect_result(env, tags[i], TX_SENT, what, 2000000);
    check_no_interleave(env, what);
    check_registers(env);
  endtask

  static task backpressure(Env env);
    traffic(env, 4, 4, 25, "MAC backpressure");
  endtask

  static task read_latency(Env env);
    traffic(env, 8, 3, 100, "AXI read latency 128", 128);
  endtask

  static task r7_tx_interleave(Env env);
    env.mem.backpressure(30);
    traffic(env, 3, 5, 60, "sequences of one exchange");
  endtask

  // ---- Read errors -------------------------------------------------------------------
  static task read_error(Env env);
    Login l;
    Xchg x;
    int tag;
    longint addr;
    bit [31:0] words[6];
    begin_test(env);
    env.install(1, 24'h3A000A, env.param(.rx_size(512)), l);
    open_tx(env, l, 16'h2400, x);

    // a read error in the fifth frame: four frames go out
    addr = ((buffer_next + 63) & ~64'd63) + 5;
    env.mem.add_error(addr + 4 * 512 + 100, addr + 4 * 512 + 100, 1'b0);
    ref_dpi_tx_read_error(addr + 4 * 512 + 100, addr + 4 * 512 + 100);
    send_sequence(env, x, 10 * 512, TXF_SEQ_INIT, tag, 5);
    expect_result(env, tag, TX_READ_ERROR, "read error in the fifth frame");
    env.check(TxSink::log.size() == 4, $sformatf(
              "%0d frames sent before the failing one, expected 4", TxSink::log.size()));

    // an error on the first byte: nothing goes out, the initiative stays
    addr = ((buffer_next + 63) & ~64'd63);
    env.mem.add_error(addr, addr, 1'b0);
    ref_dpi_tx_read_error(addr, addr);
    send_sequence(env, x, 3000, TXF_SEQ_INIT, tag);
    expect_result(env, tag, TX_READ_ERROR, "read error on the first byte");

    // a frame with a failing read is not sent
    addr = ((buffer_next + 63) & ~64'd63) + 17;
    env.mem.add_error(addr + 40, addr + 40, 1'b0);
    ref_dpi_tx_read_error(addr + 40, addr + 40);
    reply_words(env, x, 8'h84, 16'h0, words);
    send_frame(env, words, 100, tag, 17);
    expect_result(env, tag, TX_READ_ERROR, "SEND_FRAME read error");

    // the exchange goes on
    env.wait_quiet();
    TxSink::clear_log();
    send_sequence(env, x, 3000, 0, tag, 9);
    expect_result(env, tag, TX_SENT, "a sequence after the read errors");
    env.check(TxSink::log.size() == 6, $sformatf("%0d frames, expected 6", TxSink::log.size()));
    check_registers(env);
  endtask

  // ---- Abort, close and reset while sending ----------------------------------------------
  static task abort(Env env);
    Login l;
    Xchg  a;
    Xchg  b;
    int   sent_a;
    int   waiting_a;
    int   sent_b;
    int   result;
    begin_test(env);
    TxSink::ready_percent = 20;
    env.install(1, 24'h3A000B, env.param(.rx_size(512)), l);
    open_tx(env, l, 16'h2500, a);
    open_tx(env, l, 16'h2501, b);

    // host abort: the sequence stops, ABORTED follows its TX_DONE, the next one fails
    send_sequence(env, a, 64 * 512, 0, sent_a);
    send_sequence(env, a, 512, 0, waiting_a);
    wait_frames(env, 16'(a.rx_id), 2);
    env.exchange_command(`CFX_CMD_ABORT_EXCHANGE, a, result, 1'b0);
    expect_result(env, sent_a, TX_STOPPED, "sequence stopped by ABORT_EXCHANGE");
    expect_result(env, waiting_a, ERR_STATE, "sequence waiting behind the aborted one");

    // ABTS from the peer
    send_sequence(env, b, 64 * 512, TXF_RO, sent_b);
    wait_frames(env, 16'(b.rx_id), 3);
    env.send(TestLib::abts(env, b));
    expect_result(env, sent_b, TX_STOPPED, "sequence stopped by ABTS");
    env.wait_quiet();
    env.check(count_frames(16'(a.rx_id)) < 64 && count_frames(16'(b.rx_id)) < 64,
              "a stopped sequence sent all of its frames");
    env.close_exchange(a);
    env.close_exchange(b);
    check_registers(env);
  endtask

  // A re-login terminates a sending exchange: TERMINATED follows the TX_DONE
  static task terminate(Env env);
    Login l;
    Xchg  x;
    int   tag;
    int   waiting;
    int   code;
    begin_test(env);
    TxSink::ready_percent = 20;
    env.install(1, 24'h3A0015, env.param(.rx_size(512)), l);
    open_tx(env, l, 16'h2580, x);
    send_sequence(env, x, 64 * 512, 0, tag);
    send_sequence(env, x, 512, 0, waiting);
    wait_frames(env, 16'(x.rx_id), 2);
    env.login_command(`CFX_LOGIN_OP_RELOGIN, 1, 24'h0, env.param(.rx_size(512)), code);
    expect_result(env, tag, TX_STOPPED, "sequence stopped by a termination");
    expect_result(env, waiting, ERR_TERMINATED, "sequence waiting behind the terminated one");
    env.wait_quiet();
    env.check(env.host.count_entries(`CFX_CPL_TERMINATED, x.rx_id) == 1,
              "no TERMINATED entry for the exchange");
    env.close_exchange(x);
    check_registers(env);
  endtask

  // More commands than the sequencer holds: the command ring waits, nothing is lost
  static task queue_full(Env env);
    Login l;
    Xchg a;
    Xchg b;
    int tags[$];
    int active;
    int waiting;
    int most;
    begin_test(env);
    TxSink::ready_percent = 30;
    env.install(1, 24'h3A0016, env.param(.rx_size(256)), l);
    open_tx(env, l, 16'h2590, a);
    open_tx(env, l, 16'h2591, b);
    for (int i = 0; i < 48; i++) begin
      int tag;
      send_sequence(env, i % 3 == 2 ? b : a, 2 * 256 + i, 0, tag, i % 32);
      tags.push_back(tag);
    end
    most = 0;
    repeat (200) begin
      read_status(env, active, waiting);
      if (waiting > most) most = waiting;
      env.check(active <= 2 && waiting <= 32, $sformatf(
                "TX_STATUS shows %0d active and %0d waiting", active, waiting));
    end
    foreach (tags[i]) expect_result(env, tags[i], TX_SENT, $sformatf("command %0d of 48", i));
    env.check(most >= 20, $sformatf(
              "TX_STATUS showed at most %0d commands waiting with 48 queued", most));
    check_no_interleave(env, "48 queued sequences");
    check_registers(env);
  endtask

  static task close(Env env);
    Login l;
    Xchg  x;
    int   tag;
    int   close_tag;
    int   later;
    int   result;
    begin_test(env);
    TxSink::ready_percent = 20;
    env.install(1, 24'h3A000C, env.param(.rx_size(512)), l);
    open_tx(env, l, 16'h2600, x);
    send_sequence(env, x, 64 * 512, 0, tag);
    wait_frames(env, 16'(x.rx_id), 2);
    close_tag = env.tag_next;
    env.exchange_command(`CFX_CMD_CLOSE_EXCHANGE, x, result, 1'b0);
    expect_result(env, close_tag, ERR_BUSY, "close of a sending exchange");
    expect_result(env, tag, TX_STOPPED, "sequence stopped by a close");
    env.exchange_command(`CFX_CMD_CLOSE_EXCHANGE, x, result);
    env.check(result == 0, $sformatf("the repeated close failed (%0d)", result));
    send_sequence(env, x, 100, 0, later);
    expect_result(env, later, ERR_RX_ID, "a send on a closed exchange");
    check_registers(env);
  endtask

  static task reset(Env env);
    Login l;
    Xchg x;
    Xchg y;
    int tag;
    bit [31:0] value;
    begin_test(env);
    env.install(1, 24'h3A000D, env.param(.rx_size(2112)), l);
    open_tx(env, l, 16'h2700, x);
    open_tx(env, l, 16'h2701, y);
    send_sequence(env, x, 40 * 2112, 0, tag);
    send_sequence(env, y, 40 * 2112, 0, tag, 7);
    wait_frames(env, 16'(y.rx_id), 3);
    repeat ($urandom_range(40)) @(negedge env.ctrl.clk);
    env.reset_block(4);

    // first cycle after reset
    env.reg_read(REG_TX_FRAMES, value);
    env.check(value == 0, $sformatf("TX_FRAMES reads %0d right after reset", value));
    env.reg_read(REG_TX_STATUS, value);
    env.check(value == 0, $sformatf("TX_STATUS reads %08h right after reset", value));
    env.wait_init();
    env.setup();
    TxSink::clear_log();
    env.install(1, 24'h3A000D, env.param(.rx_size(2112)), l);
    open_tx(env, l, 16'h2700, x);
    send_sequence(env, x, 5 * 2112 + 1, TXF_RO, tag, 3);
    expect_result(env, tag, TX_SENT, "sequence after reset");
    check_registers(env);
  endtask

  // ---- Command errors -----------------------------------------------------------------
  static task cmd_errors(Env env);
    Login l;
    Login other;
    Xchg x;
    Xchg ended;
    Xchg aborted;
    Xchg discarding;
    Xchg quiet;
    Xchg terminated;
    Xchg none;
    Frame frames[$];
    Frame f;
    bit [31:0] words[6];
    int tag;
    int result;
    int code;
    begin_test(env);
    env.install(1, 24'h3A000E, env.param(.rx_size(2112)), l);
    open_tx(env, l, 16'h2800, x);

    // checked when the entry is read
    none = new(l, 16'h0, POLICY_PROCESS);
    none.rx_id = env.exch_count;
    send_sequence(env, none, 100, 0, tag);
    expect_result(env, tag, ERR_RX_ID, "RX_ID at the exchange count");
    send_sequence(env, x, 0, 0, tag);
    expect_result(env, tag, ERR_RANGE, "length 0");
    send_sequence(env, x, 32'h0100_0000, 0, tag);
    expect_result(env, tag, ERR_RANGE, "length above 16,777,215");
    reply_words(env, x, 8'h84, 16'h0, words);
    send_frame(env, words, env.max_payload + 1, tag);
    expect_result(env, tag, ERR_RANGE, "SEND_FRAME above MAX_PAYLOAD");

    // checked at the start
    none.rx_id = env.exch_count - 1;
    send_sequence(env, none, 100, 0, tag);
    expect_result(env, tag, ERR_RX_ID, "ESB not valid");

    open_tx(env, l, 16'h2801, ended, POLICY_PROCESS, 65536);
    env.send_sequence(ended, 1024, 1024, frames, 1, 1, 0);
    frames[0].flags[FL_LAST_SEQ] = 1'b1;
    TestLib::send_all(env, frames);
    env.wait_quiet();
    send_sequence(env, ended, 100, 0, tag);
    expect_result(env, tag, ERR_STATE, "exchange ended");

    open_tx(env, l, 16'h2802, aborted);
    env.exchange_command(`CFX_CMD_ABORT_EXCHANGE, aborted, result);
    env.wait_quiet();
    send_sequence(env, aborted, 100, 0, tag);
    expect_result(env, tag, ERR_STATE, "exchange aborting");

    open_tx(env, l, 16'h2803, discarding, POLICY_DISCARD_EXCH, 65536);
    env.send_sequence(discarding, 3 * 1024, 1024, frames, 1, 1, 0);
    env.send(frames[0]);
    env.send(frames[2]);
    env.wait_quiet();
    send_sequence(env, discarding, 100, 0, tag);
    expect_result(env, tag, ERR_STATE, "exchange discarding");

    f = env.command_frame(l, 16'h2804, POLICY_PROCESS);
    f.flags[FL_SEQ_INIT] = 1'b0;
    quiet = new(l, 16'h2804, POLICY_PROCESS);
    env.send(f);
    env.wait_modeled(f);
    quiet.exch = f.exch;
    env.wait_bound(quiet);
    env.wait_quiet();
    send_sequence(env, quiet, 100, 0, tag);
    expect_result(env, tag, ERR_INITIATIVE, "initiative never held");

    env.install(2, 24'h3A000F, env.param(.rx_size(2112)), other);
    open_tx(env, other, 16'h2805, terminated);
    env.login_command(`CFX_LOGIN_OP_RELOGIN, 2, 24'h0, env.param(.rx_size(2112)), code);
    env.wait_quiet();
    send_sequence(env, terminated, 100, 0, tag);
    expect_result(env, tag, ERR_TERMINATED, "exchange terminated");

    // the good exchange still sends
    send_sequence(env, x, 100, 0, tag);
    expect_result(env, tag, TX_SENT, "a send after the errors");
    check_registers(env);
  endtask

  // ---- Random traffic ------------------------------------------------------------------
  // An abort or close goes out only when its outcome does not hang on timing:
  // no received frame is queued, and the exchange holds no transmit command or
  // one active sequence that has sent a frame and has at least 8 left.
  static function bit settled(int tags[$], int frames[int]);
    int held = 0;
    bit safe = 1'b0;
    foreach (tags[i]) begin
      int sent = ref_dpi_tx_sent(tags[i]);
      if (sent >= 0) held++;
      if (sent >= 1 && frames[tags[i]] - sent >= 8) safe = 1'b1;
    end
    return held == 0 || (held == 1 && safe);
  endfunction

  static task random_traffic(Env env);
    Login l[2];
    Xchg x[$];
    int tags[$];
    int by_exchange[int][$];
    int frames_of_tag[int];
    bit gone[int];
    int sizes[3] = '{256, 1000, 2112};
    begin_test(env);
    TxSink::ready_percent = 50;
    env.mem.backpressure(20);
    env.install(1, 24'h3A0020, env.param(.rx_size(sizes[$urandom_range(2)])), l[0]);
    env.install(2, 24'h3A0021, env.param(.rx_size(sizes[$urandom_range(2)]), .ci(1)), l[1]);
    for (int i = 0; i < 8; i++) begin
      Xchg one;
      open_tx(env, l[i/4], 16'h2C00 + 16'(i), one, POLICY_PROCESS, i < 4 ? 1 << 20 : 0);
      x.push_back(one);
    end
    for (int step = 0; step < 80; step++) begin
      int pick = $urandom_range(99);
      int e = $urandom_range(7);
      int tag;
      if (pick < 55) begin
        // exchanges 6 and 7 meet read errors and are never aborted or closed
        int length = $urandom_range(9000, 1);
        int align = $urandom_range(31);
        if (e >= 6 && $urandom_range(3) == 0) begin
          longint addr = ((buffer_next + 63) & ~64'd63) + longint'(align);
          longint at = addr + $urandom_range(length - 1);
          env.mem.add_error(at, at, 1'b0);
          ref_dpi_tx_read_error(at, at);
        end
        send_sequence(env, x[e], length, ($urandom_range(1) ? TXF_RO : 0) | ($urandom_range(1
                      ) ? TXF_FIRST_SEQ : 0), tag, align, RCTL_DATA, $urandom());
        tags.push_back(tag);
        by_exchange[e].push_back(tag);
        frames_of_tag[tag] = frames_of(env, l[e/4], length);
      end else if (pick < 70) begin
        bit [31:0] words[6];
        reply_words(env, x[e], 8'h84, 16'($urandom()), words);
        words[2][23:0] = 24'($urandom()) & 24'h99_00FF;
        send_frame(env, words, $urandom_range(env.max_payload), tag, $urandom_range(31));
        tags.push_back(tag);
      end else if (pick < 82) begin
        Frame frames[$];
        if (e < 4 && !gone.exists(e)) begin
          env.send_sequence(x[e], $urandom_range(4000, 1), l[0].rx_size(), frames, 1, 1, 0);
          TestLib::send_all(env, frames);
        end
      end else if (pick < 92) begin
        if (e < 6 && !gone.exists(
                e
            ) && env.mac.idle_now() && settled(
                by_exchange[e], frames_of_tag
            )) begin
          int result;
          if ($urandom_range(1)) env.exchange_command(`CFX_CMD_ABORT_EXCHANGE, x[e], result, 1'b0);
          else env.send(TestLib::abts(env, x[e]));
          gone[e] = 1'b1;
        end
      end else begin
        if (e < 6 && !gone.exists(
                e
            ) && env.mac.idle_now() && settled(
                by_exchange[e], frames_of_tag
            )) begin
          int result;
          env.exchange_command(`CFX_CMD_CLOSE_EXCHANGE, x[e], result, 1'b0);
        end
      end
      repeat ($urandom_range(300)) @(negedge env.ctrl.clk);
    end
    foreach (tags[i]) begin
      int result;
      env.wait_command(tags[i], result, 2000000);
    end
    env.wait_quiet(2000000);
    foreach (x[i]) if (ref_dpi_exchange_live(x[i].exch) != 0) env.close_exchange(x[i]);
    check_registers(env);
  endtask

  // ---- Idle and rate -------------------------------------------------------------------
  static task idle(Env env);
    Login l;
    Xchg  x;
    int   tag;
    begin_test(env);
    env.install(1, 24'h3A0010, env.param(.rx_size(2112)), l);
    open_tx(env, l, 16'h2900, x);
    send_sequence(env, x, 20000, TXF_RO, tag);
    expect_result(env, tag, TX_SENT, "sequence before idle");
    TestLib::wait_idle_check(env, "after transmit traffic");
    check_registers(env);
  endtask

  // Transmit rate with m_tx_ready high and AXI reads of 128 cycles, receive at full rate
  static task rate_phase(Env env, Login l, Xchg x[$], int frame_bytes, int frames_each, int align,
                         string label);
    Frame rx_frames[$];
    Frame all[$];
    Frame more[$];
    int tags[$];
    int total;
    int start_at;
    int stop_at;
    real measured;
    real rx_rate;
    foreach (x[i]) begin
      for (int s = 0; s < 2; s++) begin
        env.send_sequence(x[i], 16 * 2048, 2048, more, 1, 1, 0);
        foreach (more[k]) all.push_back(more[k]);
      end
    end
    total = 0;
    foreach (x[i]) begin
      int tag;
      send_sequence(env, x[i], frames_each * frame_bytes, TXF_RO, tag, align);
      tags.push_back(tag);
      total += frames_each;
    end
    TbStats::rx_offered = 0;
    TbStats::rx_taken   = 0;
    TbStats::rx_window  = 1'b1;
    foreach (all[i]) env.send(all[i]);
    start_at = TxSink::frames + 16;
    stop_at  = TxSink::frames + total - 16;
    while (TxSink::frames < start_at) @(negedge env.ctrl.clk);
    TxSink::rate_cycles = 0;
    TxSink::rate_transfers = 0;
    TxSink::rate_window = 1'b1;
    while (TxSink::frames < stop_at) @(negedge env.ctrl.clk);
    TxSink::rate_window = 1'b0;
    TbStats::rx_window = 1'b0;
    measured = TxSink::rate_cycles == 0 ? 0.0 :
        real'(TxSink::rate_transfers) / real'(TxSink::rate_cycles);
    rx_rate = TbStats::rx_offered == 0 ? 0.0 :
        real'(TbStats::rx_taken) / real'(TbStats::rx_offered);
    $display(
        "RESULT tx_rate %s: %0.4f transfers per cycle (%0d in %0d cycles), receive %0.4f, %0d frames",
        label, measured, TxSink::rate_transfers, TxSink::rate_cycles, rx_rate, total);
    env.check(measured >= 0.99, $sformatf(
              "%s: transmit rate %0.4f transfers per cycle, target 1", label, measured));
    foreach (tags[i]) expect_result(env, tags[i], TX_SENT, label, 4000000);
    env.wait_quiet(4000000);
  endtask

  static task rate(Env env);
    Login l;
    Login short_frames;
    Xchg x[$];
    Xchg y[$];
    TbStats::watchdog = 20_000_000;
    begin_test(env, 10, 14, 8);
    TxSink::ready_percent = 100;
    TxSink::keep_log = 1'b0;
    env.mac.keep_history = 1'b0;
    env.mem.r_latency_min = 128;
    env.mem.r_latency_max = 128;
    env.install(1, 24'h3A0011, env.param(.rx_size(2112)), l);
    env.install(2, 24'h3A0012, env.param(.rx_size(256)), short_frames);
    for (int i = 0; i < 16; i++) begin
      Xchg one;
      open_tx(env, l, 16'h2A00 + 16'(i), one, POLICY_PROCESS, 4 * 16 * 2048);
      x.push_back(one);
      open_tx(env, short_frames, 16'h2B00 + 16'(i), one, POLICY_PROCESS, 4 * 16 * 2048);
      y.push_back(one);
    end
    rate_phase(env, l, x, env.max_payload < 2112 ? env.max_payload : 2112, 16, 0,
               "2112-byte frames, aligned");
    rate_phase(env, l, x, env.max_payload < 2112 ? env.max_payload : 2112, 16, 13,
               "2112-byte frames, unaligned");
    rate_phase(env, short_frames, y, 256, 64, 0, "256-byte frames, aligned");
    rate_phase(env, short_frames, y, 256, 64, 21, "256-byte frames, unaligned");
    check_registers(env);
  endtask

  // ---- Dispatch ---------------------------------------------------------------------------
  static task run(Env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "tx_segment_256": segment_256(env);
      "tx_segment_2112": segment_2112(env);
      "tx_segment_odd": segment_odd(env);
      "tx_fill": fill(env);
      "tx_seqcnt": seqcnt(env);
      "tx_length_max": length_max(env);
      "tx_write_exchange": write_exchange(env);
      "tx_read_exchange": read_exchange(env);
      "tx_round_robin": round_robin(env);
      "tx_second_waiting": second_waiting(env);
      "tx_concurrent": concurrent(env);
      "tx_backpressure": backpressure(env);
      "tx_read_latency": read_latency(env);
      "tx_read_error": read_error(env);
      "tx_abort": abort(env);
      "tx_close": close(env);
      "tx_terminate": terminate(env);
      "tx_queue_full": queue_full(env);
      "tx_reset": reset(env);
      "tx_cmd_errors": cmd_errors(env);
      "tx_random": random_traffic(env);
      "tx_idle": idle(env);
      "tx_rate": rate(env);
      "r7_tx_interleave": r7_tx_interleave(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
