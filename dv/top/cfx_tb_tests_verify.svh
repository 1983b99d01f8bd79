// ============================================================================
// cfx_tb_tests_verify.svh : next SEQ_CNT through gaps and fenced placement
// ============================================================================

class VerifyTests;
  static bit [15:0] ox_next = 16'h5800;
  static int slot_next = 1;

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

  static function string type_name(int kind);
    case (kind)
      `CFX_CPL_NEW_EXCHANGE: return "NEW_EXCHANGE";
      `CFX_CPL_SEQ_DELIVERED: return "SEQ_DELIVERED";
      `CFX_CPL_SEQ_DISCARDED: return "SEQ_DISCARDED";
      `CFX_CPL_LOSS: return "LOSS";
      `CFX_CPL_REFUSED: return "REFUSED";
      `CFX_CPL_LIMIT: return "LIMIT";
      `CFX_CPL_ABORTED: return "ABORTED";
      `CFX_CPL_TERMINATED: return "TERMINATED";
      `CFX_CPL_TX_DONE: return "TX_DONE";
      `CFX_CPL_COMMAND_DONE: return "COMMAND_DONE";
      `CFX_CPL_COMMAND_ERROR: return "COMMAND_ERROR";
      default: return $sformatf("type %02h", kind);
    endcase
  endfunction

  // Until the MAC and AXI ports rest. Completions the model still expects
  // are left to the scoreboard, so a frame the block dropped against the
  // model does not stall every later step.
  static task settle(Env env, int limit = 200000);
    longint started = TbStats::cycle;
    int still = 0;
    while (still < env.quiet_cycles) begin
      @(negedge env.ctrl.clk);
      if (env.mac.idle_now() && env.mem.idle_now()) still++;
      else still = 0;
      if (TbStats::cycle - started > limit) begin
        env.error($sformatf("MAC or AXI port still busy after %0d cycles", limit));
        return;
      end
    end
  endtask

  static task send_settle(Env env, Frame f);
    env.send_wait(f);
    settle(env);
  endtask

  // Entries of one RX_ID from mark on, one RESULT line each
  static function void show_entries(Env env, int rx_id, int mark, string what);
    for (int i = mark; i < env.host.completions.size(); i++) begin
      bit [255:0] e = env.host.completions[i];
      if (e[`CFX_CPL_RX_ID] != rx_id) continue;
      $display("RESULT %s: %s SEQ_ID %02h reason %0d SEQ_CNT %04h..%04h bytes %0d LOSS %0d", what,
               type_name(int'(e[`CFX_CPL_TYPE])), e[`CFX_CPL_SEQ_ID], e[`CFX_CPL_REASON],
               e[`CFX_CPL_SEQ_CNT_FIRST], e[`CFX_CPL_SEQ_CNT_LAST], e[`CFX_CPL_BYTES],
               e[`CFX_CPL_FLAG_LOSS]);
    end
  endfunction

  // ============================================================================
  // Next SEQ_CNT carried around the counter range
  // ============================================================================
  // Continuously increasing SEQ_CNT, random relative offset, CONCURRENT_SEQ 1
  // and OPEN_PER_EXCH 2. A's open sequence makes X's SEQ_ID 1 a refused
  // sequence, so its later frames open a sequence that starts behind the
  // exchange's next SEQ_CNT.
  localparam int GapBytes = 64;
  localparam int NextOffset = 4096;

  typedef enum {
    ORDER_GAPS,
    ORDER_GAP_RUN,
    ORDER_ENDS,
    ORDER_STARTED,
    ORDER_TIMEOUT,
    ORDER_TX_BETWEEN,
    ORDER_NO_TX
  } order_e;

  static function string order_name(order_e order);
    case (order)
      ORDER_GAPS: return "gaps after a transmit end";
      ORDER_GAP_RUN: return "run of nine gaps after a transmit end";
      ORDER_ENDS: return "sequence ends after a transmit end";
      ORDER_STARTED: return "next sequence's first frame after a transmit end";
      ORDER_TIMEOUT: return "timeout after a transmit end";
      ORDER_TX_BETWEEN: return "transmit end inside the refused sequence";
      default: return "gaps with no transmit sequence";
    endcase
  endfunction

  static task gap_setup(Env env, int policy, int edtov, output Login l, output Xchg a,
                        output Xchg x);
    bit [23:0] s_id = 24'h3D2000 + 24'(slot_next);
    env.install(
        slot_next, s_id, env.param(
        .rx_size(env.max_payload), .concurrent(1), .per_exch(2), .random(1), .ci(1), .edtov(edtov)),
        l);
    slot_next++;
    TxEndTests::open_peer_initiative(env, l, ox_next++, 65536, a);
    TestLib::open_posted(env, l, ox_next++, policy, 65536, x);
    x.next_cnt = 16'h0001;
    settle(env);
  endtask

  // A frame of the refused SEQ_ID 1 without the start flag; the model decides
  static task refused_frame(Env env, Xchg x, int cnt, int index, bit end_seq, string what);
    Frame  f = frame(env, x, 1, cnt, GapBytes * index, GapBytes, end_seq, 0);
    string flag = "";
    if (end_seq) flag = " end";
    send_settle(env, f);
    $display("RESULT %s: SEQ_ID 1 SEQ_CNT %04h%s: model drop reason %0d", what, cnt, flag, f.drop);
  endtask

  // The flagged single-frame SEQ_ID 2 at the next SEQ_CNT: delivered
  static task next_frame(Env env, Xchg x, int cnt, int mark, string what);
    Frame f = frame(env, x, 2, cnt, NextOffset, GapBytes, 1, 1);
    int stale_before;
    int stale_after;
    int written = 0;
    int index;
    bit good = 1'b0;
    string seen;
    SeqTests::read_drop(env, `CFX_DROP_STALE, stale_before);
    env.send_wait(f);
    settle(env);
    SeqTests::read_drop(env, `CFX_DROP_STALE, stale_after);
    for (int i = 0; i < GapBytes; i++)
      written += tb_mem_writes(OrderTests::host_address(x, NextOffset + i)) != 0;
    index = SeqTests::find(env, `CFX_CPL_SEQ_DELIVERED, x.rx_id, 2, -1, mark);
    if (index >= 0) begin
      bit [255:0] e = env.host.completions[index];
      seen = $sformatf(
          "SEQ_DELIVERED %04h..%04h, %0d bytes",
          e[`CFX_CPL_SEQ_CNT_FIRST],
          e[`CFX_CPL_SEQ_CNT_LAST],
          e[`CFX_CPL_BYTES]
      );
      good = e[`CFX_CPL_SEQ_CNT_FIRST] == 16'(cnt) && e[`CFX_CPL_SEQ_CNT_LAST] == 16'(cnt) &&
          e[`CFX_CPL_BYTES] == GapBytes;
    end else begin
      seen = "no SEQ_DELIVERED";
    end
    $display("RESULT %s: SEQ_ID 2 SEQ_CNT %04h: %s, DROP_COUNT[STALE] +%0d, %0d bytes written",
             what, cnt, seen, stale_after - stale_before, written);
    env.check(
        f.drop == REF_ACCEPT, $sformatf(
        "%s: stimulus: the model drops SEQ_ID 2 SEQ_CNT %04h for reason %0d", what, cnt, f.drop));
    env.check(good && written == GapBytes && stale_after == stale_before, $sformatf(
              "%s: SEQ_ID 2 SEQ_CNT %04h at the next SEQ_CNT: %s, DROP_COUNT[STALE] +%0d, %0d of %0d bytes written; expected SEQ_DELIVERED %04h..%04h, %0d bytes",
              what,
              cnt,
              seen,
              stale_after - stale_before,
              written,
              GapBytes,
              cnt,
              cnt,
              GapBytes
              ));
  endtask

  // TX_FRAMES against the frames the sink took, TX_STATUS empty; the
  // counters and the model's pending entries are checked at the finish
  static task check_transmit(Env env);
    bit [31:0] value;
    int active;
    int waiting;
    settle(env);
    env.reg_read(TxTests::REG_TX_FRAMES, value);
    env.check(value == 32'(TxSink::frames), $sformatf(
              "TX_FRAMES is %0d, the MAC took %0d frames", value, TxSink::frames));
    TxTests::read_status(env, active, waiting);
    env.check(active == 0 && waiting == 0, $sformatf(
              "TX_STATUS shows %0d active and %0d waiting with nothing to send", active, waiting));
  endtask

  static task transmit(Env env, Xchg x, string what);
    int tag;
    TxTests::send_sequence(env, x, 3 * env.max_payload - 100, 0, tag);
    TxTests::expect_result(env, tag, TxTests::TX_SENT, {what, ": transmit sequence"});
    settle(env);
    TxEndTests::check_tx_done(env, x, tag, what);
  endtask

  // One order of events under one policy. The refused sequence's SEQ_CNTs
  // are listed in cnts; the last one has the end flag unless the sequence
  // is left to time out.
  static task gap_case(Env env, order_e order, int policy);
    Login l;
    Xchg a;
    Xchg x;
    int mark;
    int tag;
    int cnts[$];
    int last;
    bit timeout = order == ORDER_TIMEOUT;
    string what = {order_name(order), ", ", policy_name(policy)};

    case (order)
      ORDER_GAP_RUN:
      cnts = '{2, 'h3002, 'h6002, 'h9002, 'hC002, 'hF002, 'h2002, 'h5002, 'h8002, 'h9002};
      ORDER_ENDS, ORDER_STARTED: cnts = '{2, 'h4E22};
      default: cnts = '{2, 'h4E22, 'h9C42};
    endcase
    gap_setup(env, policy, timeout ? 40 : 30000, l, a, x);
    mark = env.host.completions.size();

    // steps 1 and 2: A holds the login's sequence, X's SEQ_ID 1 is refused
    TestLib::expect_frame(env, frame(env, a, 1, 1, 0, GapBytes, 0, 1), 0, {what, ": A opens"});
    TestLib::expect_frame(env, frame(env, x, 1, 1, 0, GapBytes, 0, 1), `CFX_DROP_LIMIT, {
                          what, ": X SEQ_ID 1 at the login's limit"});
    settle(env);

    // step 3, or the transmit held at the MAC across the refused sequence's opening
    if (order == ORDER_TX_BETWEEN) begin
      TxSink::ready_percent = 0;
      TxTests::send_sequence(env, x, 3 * env.max_payload - 100, 0, tag);
      TxEndTests::wait_tx_started(env, what);
    end else if (order != ORDER_NO_TX) begin
      transmit(env, x, what);
    end

    // step 4: A ends, the login has room again
    TestLib::expect_frame(env, frame(env, a, 1, 2, GapBytes, GapBytes, 1, 0), 0, {what, ": A ends"
                          });
    settle(env);

    // step 5: the refused sequence opens behind the next SEQ_CNT and gaps carry it
    foreach (cnts[i]) begin
      bit end_seq = i == cnts.size() - 1 && !timeout && order != ORDER_STARTED;
      refused_frame(env, x, cnts[i], i + 1, end_seq, what);
      if (order == ORDER_TX_BETWEEN && i == 0) begin
        repeat (100) @(negedge env.ctrl.clk);
        TxSink::ready_percent = 100;
        TxTests::expect_result(env, tag, TxTests::TX_SENT, {what, ": transmit sequence"});
        settle(env);
        TxEndTests::check_tx_done(env, x, tag, what);
      end
    end
    last = cnts[cnts.size()-1];

    // a further single-frame sequence, after a whole-sequence gap or ending
    // the open refused sequence with its loss
    if (order == ORDER_ENDS || order == ORDER_STARTED) begin
      last = 'h9C42;
      send_settle(env, frame(env, x, 3, last, GapBytes * 8, GapBytes, 1, 1));
    end
    if (timeout) begin
      TestLib::wait_expired(env, x);
      settle(env);
    end
    show_entries(env, x.rx_id, mark, what);

    // step 6
    next_frame(env, x, (last + 1) & 'hFFFF, mark, what);
    env.close_exchange(a);
    env.close_exchange(x);
    settle(env);
  endtask

  static task gap_pass(Env env);
    TbStats::watchdog = 8_000_000;
    TxTests::begin_test(env);
    TxSink::ready_percent = 100;
    gap_case(env, ORDER_GAPS, POLICY_PROCESS);
    gap_case(env, ORDER_GAPS, POLICY_DISCARD_SEQ);
    check_transmit(env);
  endtask

  static task gap_orders(Env env);
    order_e orders[$] = '{
        ORDER_GAP_RUN,
        ORDER_ENDS,
        ORDER_STARTED,
        ORDER_TIMEOUT,
        ORDER_TX_BETWEEN,
        ORDER_NO_TX
    };
    TbStats::watchdog = 20_000_000;
    TxTests::begin_test(env);
    TxSink::ready_percent = 100;
    foreach (orders[i]) begin
      gap_case(env, orders[i], POLICY_PROCESS);
      gap_case(env, orders[i], POLICY_DISCARD_SEQ);
    end
    check_transmit(env);
  endtask

  // ============================================================================
  // Rejected cut-through frame over bytes of another sequence
  // ============================================================================
  // SEQ_ID 1 writes a whole frame at 0 and stays open. SEQ_ID 2, a single
  // frame placed where SEQ_ID 1 would end after a last frame of tail bytes,
  // is held, accepted and delivered. The next frame of SEQ_ID 1 then arrives
  // at its expected offset and is dropped, and none of SEQ_ID 2's bytes may
  // change.
  typedef enum {
    CUT_TOO_LONG,
    CUT_PAST_BUFFER,
    CUT_CRC,
    CUT_FIRST_BYTE,
    CUT_BEFORE
  } cut_e;

  static function string cut_name(cut_e kind);
    case (kind)
      CUT_TOO_LONG: return "frame longer than its bound";
      CUT_PAST_BUFFER: return "frame past the buffer";
      CUT_CRC: return "frame with a bad CRC";
      CUT_FIRST_BYTE: return "CRC-bad frame up to the held sequence's first byte";
      default: return "CRC-bad frame ending before the held sequence";
    endcase
  endfunction

  static task cut_case(Env env, Login l, cut_e kind, int tail, int held_bytes);
    Xchg x;
    Frame first;
    Frame held;
    Frame cut;
    int bound = l.rx_size() < env.max_payload ? l.rx_size() : env.max_payload;
    int buffer = kind == CUT_PAST_BUFFER ? bound + tail + held_bytes : 65536;
    int cut_bytes;
    int reason = kind == CUT_TOO_LONG || kind == CUT_PAST_BUFFER ? `CFX_DROP_OVERSIZE : `CFX_DROP_CRC;
    int index;
    int changed = 0;
    int again = 0;
    int again_first = 0;
    int again_last = 0;
    int early = 0;
    string what = $sformatf(
        "RX_SIZE %0d, %s, %0d-byte SEQ_ID 2 at %0d",
        l.rx_size(),
        cut_name(
            kind
        ),
        held_bytes,
        bound + tail
    );

    case (kind)
      CUT_TOO_LONG: cut_bytes = bound + 4;
      CUT_FIRST_BYTE: cut_bytes = tail + 1;
      CUT_BEFORE: cut_bytes = tail;
      default: cut_bytes = tail + held_bytes + 64;
    endcase
    TestLib::open_posted(env, l, ox_next++, POLICY_PROCESS, buffer, x);
    settle(env);
    first = frame(env, x, 1, 0, 0, bound, 0, 1);
    held  = frame(env, x, 2, 0, bound + tail, held_bytes, 1, 1);
    cut   = frame(env, x, 1, 1, bound, cut_bytes, 1, 0);
    if (reason == `CFX_DROP_CRC) cut.crc_good = 1'b0;

    send_settle(env, first);
    send_settle(env, held);
    index = SeqTests::find(env, `CFX_CPL_SEQ_DELIVERED, x.rx_id, 2);
    foreach (held.payload[k])
      early += tb_mem_writes(OrderTests::host_address(x, held.parameter_ + k)) != 1;
    send_settle(env, cut);

    OrderTests::expect_cut(env, first, {what, ": SEQ_ID 1 first frame"});
    OrderTests::expect_held(env, held, {what, ": SEQ_ID 2"});
    // The frame is dropped. It is cut-through when its possible range meets no
    // byte accepted before it and held otherwise (Interface Specification,
    // section 10.2); either way no byte of SEQ_ID 2 may change.
    begin
      int expected;
      int tolerated;
      int value;
      int exch;
      void'(ref_dpi_expected_byte(
          OrderTests::host_address(x, bound), expected, tolerated, value, exch
      ));
      env.check(cut.drop == reason, $sformatf(
                "%s: stimulus: the model drops the frame for reason %0d, cut-through %0d",
                what,
                cut.drop,
                tolerated
                ));
    end
    env.check(index >= 0 && early == 0, $sformatf(
              "%s: SEQ_ID 2 not delivered and written once before the dropped frame (%0d bytes not once)",
              what,
              early
              ));
    foreach (held.payload[k]) begin
      longint addr = OrderTests::host_address(x, held.parameter_ + k);
      if (tb_mem_host_read(addr) != int'(held.payload[k])) changed++;
      if (tb_mem_writes(addr) != 1) begin
        if (again == 0) again_first = held.parameter_ + k;
        again_last = held.parameter_ + k;
        again++;
      end
    end
    $display(
        "RESULT %s: dropped frame of %0d bytes at %0d, reason %0d: %0d of SEQ_ID 2's bytes changed, %0d written more than once%s",
        what, cut_bytes, bound, cut.drop, changed, again, again == 0 ? "" : $sformatf
        (" (offsets %0d to %0d)", again_first, again_last));
    env.check(changed == 0 && again == 0, $sformatf(
              "%s: %0d of SEQ_ID 2's %0d bytes, delivered before, changed and %0d written again by the dropped frame",
              what,
              changed,
              held_bytes,
              again
              ));
    env.close_exchange(x);
    settle(env);
  endtask

  static task cut_reject(Env env);
    Login full;
    Login bounded;
    int   tail = env.max_payload < 1024 ? 20 : 84;
    int   held_bytes = env.max_payload < 1024 ? 128 : 512;
    env.start();
    env.mem.b_latency_min = 64;
    env.mem.b_latency_max = 64;
    env.install(1, 24'h3D3001, env.param(.rx_size(2112), .per_exch(2), .edtov(30000)), full);
    cut_case(env, full, CUT_TOO_LONG, tail, held_bytes);
    cut_case(env, full, CUT_PAST_BUFFER, tail, held_bytes);
    cut_case(env, full, CUT_CRC, tail, held_bytes);
    cut_case(env, full, CUT_FIRST_BYTE, tail, held_bytes);
    cut_case(env, full, CUT_BEFORE, tail, held_bytes);

    // RX_SIZE bounds the range, below MAX_PAYLOAD where the build allows it
    env.install(2, 24'h3D3002, env.param(
                .rx_size(env.max_payload < 1024 ? 256 : 1024), .per_exch(2), .edtov(30000)),
                bounded);
    cut_case(env, bounded, CUT_TOO_LONG, tail, held_bytes / 2);
    cut_case(env, bounded, CUT_CRC, tail, held_bytes / 2);

    // The range's last byte at the held sequence's first byte, and one before
    // it: set by the bound of a frame too long, and by the payload of a
    // CRC-bad frame long enough to be written as it arrives
    begin
      int full_bound = env.max_payload;
      int limit_bound = bounded.rx_size() < env.max_payload ? bounded.rx_size() : env.max_payload;
      cut_case(env, full, CUT_TOO_LONG, full_bound - 1, held_bytes);
      cut_case(env, full, CUT_TOO_LONG, full_bound, held_bytes);
      cut_case(env, bounded, CUT_TOO_LONG, limit_bound - 1, held_bytes / 2);
      cut_case(env, full, CUT_FIRST_BYTE, full_bound / 2, held_bytes);
      cut_case(env, full, CUT_BEFORE, full_bound / 2, held_bytes);
    end
  endtask

  // ---- Dispatch -----------------------------------------------------------------------------
  static task run(Env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "seqcnt_gap_pass": gap_pass(env);
      "seqcnt_gap_orders": gap_orders(env);
      "cut_reject_overwrite": cut_reject(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
