// ============================================================================
// cfx_tb_tests_randrules.svh : random next SEQ_CNT and fence tests
// ============================================================================

class RandRulesTests;
  static bit [15:0] ox_next = 16'h6C00;

  // ---- Draws --------------------------------------------------------------------------------
  static function int draw(int low, int high);
    if (high <= low) return low;
    return int'($urandom_range(high, low));
  endfunction

  static function bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  static function int policy_draw();
    return int'($urandom_range(2));
  endfunction

  // ============================================================================
  // Random next SEQ_CNT
  // ============================================================================
  // Each round has a login of its own with CONCURRENT_SEQ 1, OPEN_PER_EXCH 2,
  // continuously increasing SEQ_CNT and random relative offset. Exchange A
  // holds the login's one sequence while X's sequences are refused. X runs a
  // random list of steps, then a sequence at the model's next SEQ_CNT and
  // stale frames just behind it. A sequence left open across a held transmit
  // sequence times out before the transmit end, except in the last step of
  // the last round, where it times out after that end.
  localparam int FrameBytes = 32;

  typedef enum {
    STEP_RECEIVE,
    STEP_REFUSED,
    STEP_TRANSMIT,
    STEP_TRANSMIT_OVER,
    STEP_TIMEOUT
  } step_e;

  static Login round_login;
  static Xchg round_a;
  static Xchg round_x;
  static int round_offset;
  static int round_a_offset;
  static bit [7:0] round_seq_id;
  static bit [7:0] round_a_seq_id;
  static string round_name;
  static int step_counts[5];
  static int big_jumps;
  static int wraps;
  static int refused_behind;
  static int timeout_past_transmit;

  static function string step_name(step_e step);
    case (step)
      STEP_RECEIVE: return "received sequence";
      STEP_REFUSED: return "refused sequence";
      STEP_TRANSMIT: return "transmit sequence";
      STEP_TRANSMIT_OVER: return "received sequence over a transmit sequence";
      default: return "timeout";
    endcase
  endfunction

  static function int model_next(Xchg x);
    return ref_dpi_exchange_next_cnt(x.exch);
  endfunction

  // Distance to the next SEQ_CNT of a sequence: in order, short gaps, or
  // jumps of nearly half the counter range
  static function int step_size(bit run);
    if (run) return draw(24000, 32700);
    case ($urandom_range(
        9
    ))
      0, 1, 2, 3: return 1;
      4, 5: return draw(2, 40);
      6: return draw(300, 3000);
      default: return draw(24000, 32700);
    endcase
  endfunction

  // Keeps a SEQ_CNT off exactly 32,768 from the exchange's highest SEQ_CNT
  // and from its own sequence's expected SEQ_CNT
  static function bit [15:0] clear_of_half(Xchg x, bit [15:0] cnt, int expected);
    int next = model_next(x);
    for (int i = 0; i < 4; i++) begin
      if (next >= 0 && 16'(cnt - 16'(next)) == 16'h7FFF) cnt++;
      else if (expected >= 0 && 16'(cnt - 16'(expected)) == 16'h8000) cnt++;
    end
    return cnt;
  endfunction

  static task rx_frame(Env env, Xchg x, bit [7:0] seq_id, bit [15:0] cnt, bit end_seq, bit sof,
                       string what, output Frame f);
    int next_was = model_next(x);
    int next_now;
    int offset;
    if (x == round_a) begin
      offset = round_a_offset;
      round_a_offset += FrameBytes;
    end else begin
      offset = round_offset;
      round_offset += FrameBytes;
    end
    f = env.data(x, seq_id, cnt, offset, FrameBytes, end_seq, sof);
    VerifyTests::send_settle(env, f);
    next_now = model_next(x);
    if (next_was >= 0 && next_now >= 0) begin
      bit [15:0] moved = 16'(next_now - next_was);
      if (moved > 16'h4000 && moved < 16'h8000) big_jumps++;
      if (next_now < next_was && moved < 16'h8000) wraps++;
    end
    $display(
        "RESULT %s: %s SEQ_ID %02h SEQ_CNT %04h%s%s: model drop reason %0d, next SEQ_CNT %04h to %04h",
        round_name, x == round_a ? "A" : "X", seq_id, cnt, sof ? " start" : "",
        end_seq ? " end" : "", f.drop, next_was & 'hFFFF, next_now & 'hFFFF);
  endtask

  // A received sequence of X from the next SEQ_CNT or after a gap
  static task receive(Env env, bit leave_open, string what);
    bit [7:0] seq_id = round_seq_id++;
    int frames = draw(1, 5);
    bit run = chance(25);
    int expected = -1;
    bit [15:0] cnt = 16'(model_next(round_x));
    Frame f;
    if (chance(30)) cnt += 16'(step_size(1'b0) - 1);
    if (leave_open && frames == 1) frames = 2;
    for (int i = 0; i < frames; i++) begin
      cnt = clear_of_half(round_x, cnt, expected);
      rx_frame(env, round_x, seq_id, cnt, i == frames - 1 && !leave_open, i == 0, what, f);
      expected = int'(cnt) + 1;
      cnt += 16'(step_size(run));
    end
  endtask

  // A holds the login's sequence, so X's sequence is refused with its later
  // frames. Once A ends, later frames of the refused SEQ_ID open it, one of
  // them possibly behind the exchange's next SEQ_CNT.
  static task refused(Env env, bit leave_open, string what);
    bit [7:0] seq_id = round_seq_id++;
    bit [7:0] a_id = round_a_seq_id++;
    bit [15:0] a_cnt = 16'(model_next(round_a));
    bit [15:0] cnt = 16'(model_next(round_x));
    int more = draw(0, 3);
    int later = draw(1, 3);
    bit run = chance(30);
    Frame f;

    rx_frame(env, round_a, a_id, a_cnt, 1'b0, 1'b1, what, f);
    env.check(f.drop == REF_ACCEPT, $sformatf(
              "%s: stimulus: the model drops A's opening frame for reason %0d", round_name, f.drop
              ));
    if (chance(40)) cnt += 16'(step_size(1'b0) - 1);
    cnt = clear_of_half(round_x, cnt, -1);
    rx_frame(env, round_x, seq_id, cnt, 1'b0, 1'b1, what, f);
    env.check(f.drop == `CFX_DROP_LIMIT, $sformatf(
              "%s: stimulus: the model gives reason %0d for X's frame at the login's limit",
              round_name,
              f.drop
              ));
    for (int i = 0; i < more; i++) begin
      cnt += 16'(step_size(run));
      cnt = clear_of_half(round_x, cnt, -1);
      rx_frame(env, round_x, seq_id, cnt, 1'b0, 1'b0, what, f);
    end
    rx_frame(env, round_a, a_id, a_cnt + 16'd1, 1'b1, 1'b0, what, f);

    for (int i = 0; i < later; i++) begin
      if (i == 0 && chance(40)) begin
        cnt = 16'(model_next(round_x) - draw(1, 2000));
        refused_behind++;
      end else begin
        cnt += 16'(step_size(run));
      end
      cnt = clear_of_half(round_x, cnt, -1);
      rx_frame(env, round_x, seq_id, cnt, i == later - 1 && !leave_open, 1'b0, what, f);
    end
  endtask

  static task transmit(Env env, string what);
    int tag;
    TxTests::send_sequence(env, round_x, draw(1, 3 * env.max_payload), 0, tag);
    TxTests::expect_result(env, tag, TxTests::TX_SENT, {round_name, ": transmit sequence"});
    VerifyTests::settle(env);
    $display("RESULT %s: transmit sequence ended, next SEQ_CNT %04h", round_name, model_next(
             round_x) & 'hFFFF);
  endtask

  // The transmit sequence is held at the MAC while a received sequence runs,
  // so its end sets the next SEQ_CNT behind the received frames. A sequence
  // left open times out before the transmit end, or after it when
  // expire_after is set.
  static task transmit_over(Env env, bit leave_open, bit expire_after, string what,
                            output int set_to);
    int tag;
    TxSink::ready_percent = 0;
    TxTests::send_sequence(env, round_x, draw(1, 3 * env.max_payload), 0, tag);
    TxEndTests::wait_tx_started(env, round_name);
    if (chance(50)) receive(env, leave_open, what);
    else refused(env, leave_open, what);
    if (leave_open && !expire_after) expire(env);
    TxSink::ready_percent = 100;
    TxTests::expect_result(env, tag, TxTests::TX_SENT, {round_name, ": held transmit sequence"});
    VerifyTests::settle(env);
    set_to = model_next(round_x);
    $display("RESULT %s: held transmit sequence ended, next SEQ_CNT %04h", round_name,
             set_to & 'hFFFF);
  endtask

  static task expire(Env env);
    TestLib::wait_expired(env, round_x);
    VerifyTests::settle(env);
    $display("RESULT %s: timed out, next SEQ_CNT %04h", round_name, model_next(round_x) & 'hFFFF);
  endtask

  // The next sequence at the model's next SEQ_CNT is delivered without a
  // loss, and frames just behind it are stale
  static task next_and_stale(Env env, int mark);
    bit [7:0] seq_id = round_seq_id++;
    bit [15:0] next = 16'(model_next(round_x));
    int stale_before;
    int stale_after;
    int index;
    int stale_sent = 0;
    string seen = "no SEQ_DELIVERED";
    bit good = 1'b0;
    Frame f;
    Frame stale[$];

    SeqTests::read_drop(env, `CFX_DROP_STALE, stale_before);
    rx_frame(env, round_x, seq_id, next, 1'b1, 1'b1, "next", f);
    env.check(f.drop == REF_ACCEPT, $sformatf(
              "%s: stimulus: the model drops the frame at the next SEQ_CNT %04h for reason %0d",
              round_name,
              next,
              f.drop
              ));
    index = SeqTests::find(env, `CFX_CPL_SEQ_DELIVERED, round_x.rx_id, seq_id, -1, mark);
    if (index >= 0) begin
      bit [255:0] e = env.host.completions[index];
      seen = $sformatf(
          "SEQ_DELIVERED %04h..%04h, LOSS %0d",
          e[`CFX_CPL_SEQ_CNT_FIRST],
          e[`CFX_CPL_SEQ_CNT_LAST],
          e[`CFX_CPL_FLAG_LOSS]
      );
      good = e[`CFX_CPL_SEQ_CNT_FIRST] == next && e[`CFX_CPL_SEQ_CNT_LAST] == next &&
          !e[`CFX_CPL_FLAG_LOSS];
    end
    env.check(good, $sformatf(
              "%s: SEQ_ID %02h at the next SEQ_CNT %04h: %s; expected SEQ_DELIVERED %04h..%04h, LOSS 0",
              round_name,
              seq_id,
              next,
              seen,
              next,
              next
              ));

    // stale: a new start at the delivered SEQ_CNT, a new SEQ_ID just behind it
    // without the flag, and a late frame of the delivered SEQ_ID
    stale.push_back(env.data(round_x, round_seq_id++, next, round_offset, FrameBytes, 1, 1));
    stale.push_back(
        env.data(
        round_x, round_seq_id++, next - 16'(draw(1, 64)), round_offset + 32, FrameBytes, 1, 0));
    stale.push_back(env.data(round_x, seq_id, next + 16'd1, round_offset + 64, FrameBytes, 1, 0));
    round_offset += 96;
    foreach (stale[i]) begin
      VerifyTests::send_settle(env, stale[i]);
      $display("RESULT %s: X SEQ_ID %02h SEQ_CNT %04h%s behind %04h: model drop reason %0d",
               round_name, stale[i].seq_id, stale[i].seq_cnt, stale[i].sof ? " start" : "",
               next + 16'd1, stale[i].drop);
      env.check(stale[i].drop == `CFX_DROP_STALE, $sformatf(
                "%s: stimulus: the model gives reason %0d for a stale frame at %04h",
                round_name,
                stale[i].drop,
                stale[i].seq_cnt
                ));
      stale_sent++;
    end
    SeqTests::read_drop(env, `CFX_DROP_STALE, stale_after);
    env.check(stale_after - stale_before == stale_sent, $sformatf(
              "%s: DROP_COUNT[STALE] +%0d after %0d stale frames behind the next SEQ_CNT %04h",
              round_name,
              stale_after - stale_before,
              stale_sent,
              next + 16'd1
              ));
    $display("RESULT %s: next SEQ_CNT %04h %s, DROP_COUNT[STALE] +%0d of %0d", round_name, next,
             seen, stale_after - stale_before, stale_sent);
  endtask

  static task seqcnt_round(Env env, int round, int policy, bit past_transmit);
    bit timeouts = round % 3 != 0 || past_transmit;
    int steps = draw(3, 7);
    int mark;
    bit moved = 1'b0;
    round_name = $sformatf("round %0d, %s", round, VerifyTests::policy_name(policy));
    env.install(round + 1, 24'h3E4000 + 24'(round), env.param(
                .rx_size(env.max_payload),
                .concurrent(1),
                .per_exch(2),
                .random(1),
                .ci(1),
                .edtov(timeouts ? 60 : 30000)
                ), round_login);
    TxEndTests::open_peer_initiative(env, round_login, ox_next++, 65536, round_a);
    TestLib::open_posted(env, round_login, ox_next++, policy, 65536, round_x);
    VerifyTests::settle(env);
    round_offset = 0;
    round_a_offset = 0;
    round_seq_id = 8'h01;
    round_a_seq_id = 8'h01;
    mark = env.host.completions.size();

    for (int i = 0; i < steps; i++) begin
      step_e step = step_e'($urandom_range(timeouts ? 4 : 3));
      bit leave_open = timeouts && chance(50);
      if (past_transmit && i == steps - 1) begin
        step = STEP_TRANSMIT_OVER;
        leave_open = 1'b1;
      end
      step_counts[int'(step)]++;
      $display("RESULT %s: step %0d, %s%s", round_name, i, step_name(step),
               leave_open && step != STEP_TRANSMIT ? ", left to time out" : "");
      case (step)
        STEP_RECEIVE: begin
          receive(env, leave_open, round_name);
          if (leave_open) expire(env);
        end
        STEP_REFUSED: begin
          refused(env, leave_open, round_name);
          if (leave_open) expire(env);
        end
        STEP_TRANSMIT: transmit(env, round_name);
        STEP_TRANSMIT_OVER: begin
          int set_to;
          transmit_over(env, leave_open, past_transmit, round_name, set_to);
          if (leave_open && past_transmit) begin
            expire(env);
            moved = model_next(round_x) != set_to;
          end
        end
        default: begin
          receive(env, 1'b1, round_name);
          expire(env);
        end
      endcase

      // A timeout that moves the next SEQ_CNT past a transmit end ends the
      // steps, so that a block that differs here is judged on this one
      // value and does not carry the difference into later steps
      if (moved) begin
        timeout_past_transmit++;
        $display("RESULT %s: the timeout moved the next SEQ_CNT past the transmit end", round_name);
        break;
      end
    end

    next_and_stale(env, mark);
    VerifyTests::show_entries(env, round_x.rx_id, mark, round_name);
    env.close_exchange(round_a);
    env.close_exchange(round_x);
    VerifyTests::settle(env);
  endtask

  static task rand_seqcnt_next(Env env);
    int rounds = env.login_count > 16 ? 12 : 10;
    TbStats::watchdog = 40_000_000;
    TxTests::begin_test(env);
    TxSink::ready_percent = 100;
    big_jumps = 0;
    wraps = 0;
    refused_behind = 0;
    timeout_past_transmit = 0;
    for (int round = 0; round < rounds; round++)
      seqcnt_round(env, round, round % 2 == 0 ? POLICY_PROCESS : POLICY_DISCARD_SEQ,
                   round == rounds - 1);
    VerifyTests::check_transmit(env);
    $display(
        "RESULT steps: %0d received, %0d refused, %0d transmit, %0d received over transmit, %0d timeout; %0d jumps past a quarter of the range, %0d wraps of the next SEQ_CNT, %0d refused frames behind it, %0d timeouts past a transmit end",
        step_counts[int'(STEP_RECEIVE)], step_counts[int'(STEP_REFUSED)],
        step_counts[int'(STEP_TRANSMIT)], step_counts[int'(STEP_TRANSMIT_OVER)],
        step_counts[int'(STEP_TIMEOUT)], big_jumps, wraps, refused_behind, timeout_past_transmit);
    env.check(wraps > 0 && big_jumps > 0, $sformatf(
              "stimulus: %0d wraps and %0d large jumps of the next SEQ_CNT", wraps, big_jumps));
    env.check_counters();
  endtask

  // ============================================================================
  // Random rejected cut-through frames beside another sequence's bytes
  // ============================================================================
  // Normal SEQ_CNT mode, so two sequences of an exchange are open at once.
  // Sequences R and O place their frames as two blocks, O just above R's
  // expected offset or just below R's first frame, or as alternating chunks
  // from R's first frame up, and their frames are interleaved in time. R's
  // next frame then comes at its expected offset and is rejected. Three
  // logins use continuously increasing offset, where a matching frame can be
  // written as it arrives, and one uses random offset. The model decides
  // cut-through or held and the drop reason, and the scoreboard checks every
  // strobed byte. The first round draws a layout that the record of accepted
  // bytes lets through as cut-through for each reason.
  typedef enum {
    REJECT_TOO_LONG,
    REJECT_PAST_BUFFER,
    REJECT_CRC,
    REJECT_ABORT,
    REJECT_CLOSE,
    REJECT_REMOVE
  } reject_e;

  static int cut_count[6];
  static int held_count[6];
  static int fence_slot_remove;

  static function string reject_name(reject_e reason);
    case (reason)
      REJECT_TOO_LONG: return "too long";
      REJECT_PAST_BUFFER: return "past the buffer";
      REJECT_CRC: return "bad CRC";
      REJECT_ABORT: return "ABORT_EXCHANGE in its window";
      REJECT_CLOSE: return "CLOSE_EXCHANGE in its window";
      default: return "login removed in its window";
    endcase
  endfunction

  static function void lengths(int count, int bound, int total_limit, ref int list[$],
                               output int total);
    list.delete();
    total = 0;
    for (int i = 0; i < count; i++) begin
      int room = total_limit - total - (count - 1 - i);
      int length = draw(1, bound < room ? bound : room);
      list.push_back(length);
      total += length;
    end
  endfunction

  // One sequence's frames from its chunks, lowest first. Random offset mode
  // sends the chunks after the first in random order. In continuously
  // increasing offset mode a jump over the other sequence's chunk skips one
  // SEQ_CNT, because only a frame after a gap may move the expected offset.
  static function void chunk_frames(Env env, Xchg x, bit [7:0] seq_id, int offsets[$], int sizes[$],
                                    bit end_last, bit random, ref Frame frames[$],
                                    output int next_cnt);
    int picks[$];
    int cnt = 0;
    frames.delete();
    foreach (offsets[i]) picks.push_back(i);
    if (random && picks.size() > 2) begin
      int rest[$] = picks[1:$];
      rest.shuffle();
      picks = {picks[0], rest};
    end
    foreach (picks[i]) begin
      int k = picks[i];
      if (!random && i > 0 && offsets[k] != offsets[picks[i-1]] + sizes[picks[i-1]]) cnt++;
      frames.push_back(
          env.data(
          x, seq_id, 16'(cnt), offsets[k], sizes[k], end_last && i == picks.size() - 1, i == 0));
      cnt++;
    end
    next_cnt = cnt;
  endfunction

  static task fence_case(Env env, Login l, reject_e reason, bit friendly, int index);
    int bound = l.rx_size() < env.max_payload ? l.rx_size() : env.max_payload;
    int policy = POLICY_PROCESS;
    bit random = l.random_offset();
    bit interleave = 1'b0;
    bit above = 1'b1;
    bit other_ends = chance(50);
    bit rejected_ends = chance(50);
    bit rejected_first = 1'b1;
    bit terminal = reason == REJECT_ABORT || reason == REJECT_CLOSE || reason == REJECT_REMOVE;
    int r_offsets[$];
    int r_sizes[$];
    int o_offsets[$];
    int o_sizes[$];
    int r_start;
    int o_start;
    int r_expected;
    int o_expected;
    int r_next_cnt;
    int o_next_cnt;
    int gap;
    int buffer = 65536;
    int length;
    int result;
    int cut;
    Xchg x;
    Frame r_frames[$];
    Frame o_frames[$];
    Frame order[$];
    Frame rejected;
    Frame second;
    string what;
    string shape;

    // ---- Draws of the case ----
    if (friendly) begin
      above = reason != REJECT_PAST_BUFFER;
      other_ends = reason == REJECT_PAST_BUFFER;
    end else begin
      policy = policy_draw();
      above = chance(reason == REJECT_PAST_BUFFER ? 50 : 70);
      rejected_first = chance(50);
      interleave = (random || policy == POLICY_PROCESS) && chance(50);
    end

    // ---- Layout ----
    if (interleave) begin
      // chunks alternate R, O, R, ... from R's first chunk, the lowest
      int chunks = draw(3, 6);
      int at = chance(50) ? 0 : draw(1, 300);
      if (reason == REJECT_PAST_BUFFER && chunks % 2 == 0) chunks++;
      for (int k = 0; k < chunks; k++) begin
        int size = draw(1, bound);
        if (k % 2 == 0) begin
          r_offsets.push_back(at);
          r_sizes.push_back(size);
        end else begin
          o_offsets.push_back(at);
          o_sizes.push_back(size);
        end
        at += size + (chance(60) ? 0 : draw(1, 64));
      end
      r_start = r_offsets[0];
      o_start = o_offsets[0];
      r_expected = r_offsets[$] + r_sizes[$];
      o_expected = o_offsets[$] + o_sizes[$];
      if (reason == REJECT_PAST_BUFFER) buffer = draw(r_expected + 1, r_expected + bound - 1);
      shape = "interleaved";
    end else begin
      int r_total;
      int o_total;
      int r_count = draw(1, 3);
      int o_count = draw(1, 3);
      lengths(r_count, bound, 3 * bound, r_sizes, r_total);
      if (above) begin
        r_start = friendly || chance(50) ? 0 : draw(1, 300);
        r_expected = r_start + r_total;
        case (friendly ? 2 : $urandom_range(
            3
        ))
          0: gap = 0;
          1: gap = draw(1, bound - 1);
          2: gap = bound;
          default: gap = draw(bound + 1, bound + 200);
        endcase
        if (reason == REJECT_PAST_BUFFER) begin
          gap = draw(0, bound / 4);
          lengths(draw(1, 2), bound, bound - 2 - gap, o_sizes, o_total);
        end else begin
          lengths(o_count, bound, 3 * bound, o_sizes, o_total);
        end
        o_start = r_expected + gap;
        o_expected = o_start + o_total;
        if (reason == REJECT_PAST_BUFFER) buffer = draw(o_expected, r_expected + bound - 1);
      end else begin
        o_start = friendly || chance(50) ? 0 : draw(1, 300);
        lengths(o_count, bound, 3 * bound, o_sizes, o_total);
        o_expected = o_start + o_total;
        gap = chance(60) ? 0 : draw(1, 100);
        r_start = o_expected + gap;
        r_expected = r_start + r_total;
        if (reason == REJECT_PAST_BUFFER) buffer = draw(r_expected + 1, r_expected + bound - 1);
      end
      begin
        int at = r_start;
        foreach (r_sizes[i]) begin
          r_offsets.push_back(at);
          at += r_sizes[i];
        end
        at = o_start;
        foreach (o_sizes[i]) begin
          o_offsets.push_back(at);
          at += o_sizes[i];
        end
      end
      shape = above ? "O above" : "O below";
    end

    // ---- Rejected frame ----
    case (reason)
      REJECT_TOO_LONG: length = draw(bound + 1, bound + 64);
      REJECT_PAST_BUFFER: length = draw(buffer - r_expected + 1, bound);
      REJECT_CRC: length = draw(1, bound);
      default: length = draw(bound / 2 > 96 ? bound / 2 : 96, bound);
    endcase
    if (terminal && r_expected + length > buffer) buffer = r_expected + length;

    what = $sformatf(
        "case %0d, %s, %s, RX_SIZE %0d%s, %s: R at %0d..%0d, O at %0d..%0d%s, %0d-byte frame at %0d%s, buffer %0d",
        index,
        reject_name(
            reason
        ),
        VerifyTests::policy_name(
            policy
        ),
        l.rx_size(),
        random ? " random offset" : "",
        shape,
        r_start,
        r_expected,
        o_start,
        o_expected,
        other_ends ? " ended" : " open",
        length,
        r_expected,
        rejected_ends ? " with end" : "",
        buffer
    );

    TestLib::open_posted(env, l, ox_next++, policy, buffer, x);
    VerifyTests::settle(env);
    chunk_frames(env, x, 8'h01, r_offsets, r_sizes, 1'b0, random, r_frames, r_next_cnt);
    chunk_frames(env, x, 8'h02, o_offsets, o_sizes, other_ends, random, o_frames, o_next_cnt);
    rejected = env.data(x, 8'h01, 16'(r_next_cnt), r_expected, length, rejected_ends, 0);
    if (reason == REJECT_CRC) rejected.crc_good = 1'b0;
    if (terminal) rejected.stall_after = (length + 31) / 32 / 2;

    // ---- Interleaved order, each sequence's frames in their own order ----
    begin
      int r_next = 0;
      int o_next = 0;
      if (rejected_first) order.push_back(r_frames[r_next++]);
      else order.push_back(o_frames[o_next++]);
      while (r_next < r_frames.size() || o_next < o_frames.size()) begin
        if (o_next >= o_frames.size() || (r_next < r_frames.size() && chance(50)))
          order.push_back(r_frames[r_next++]);
        else order.push_back(o_frames[o_next++]);
      end
    end
    foreach (order[i]) VerifyTests::send_settle(env, order[i]);

    // ---- Rejected frame, with the command in its window ----
    if (!terminal) begin
      VerifyTests::send_settle(env, rejected);
    end else begin
      env.send(rejected);
      while (!rejected.stalled) @(negedge env.ctrl.clk);
      repeat (20) @(negedge env.ctrl.clk);
      case (reason)
        REJECT_ABORT: env.exchange_command(`CFX_CMD_ABORT_EXCHANGE, x, result);
        REJECT_CLOSE: env.close_exchange(x);
        default: env.login_command(`CFX_LOGIN_OP_REMOVE, l.slot, l.s_id, l.param, result);
      endcase
      repeat (50) @(negedge env.ctrl.clk);
      rejected.resume = 1'b1;
      env.wait_done(rejected);
      VerifyTests::settle(env);
    end
    cut = ref_dpi_last_cut();
    if (cut != 0) cut_count[int'(reason)]++;
    else held_count[int'(reason)]++;
    $display("RESULT %s: model drop reason %0d, %s", what, rejected.drop,
             cut != 0 ? "cut-through" : "held");
    env.check(rejected.drop != REF_ACCEPT, $sformatf(
              "%s: stimulus: the model accepts the frame meant to be rejected", what));

    // ---- A second rejection, of O's next frame, past the buffer when it can be ----
    if (!terminal && !other_ends && chance(60)) begin
      int second_length = buffer < o_expected + bound ? draw(
          buffer - o_expected + 1, bound
      ) : draw(
          bound + 1, bound + 64
      );
      second = env.data(x, 8'h02, 16'(o_next_cnt), o_expected, second_length, chance(50), 0);
      if (chance(30)) second.crc_good = 1'b0;
      VerifyTests::send_settle(env, second);
      cut = ref_dpi_last_cut();
      $display("RESULT %s: O's %0d-byte frame at %0d%s: model drop reason %0d, %s", what,
               second_length, o_expected, second.crc_good ? "" : " with a bad CRC", second.drop,
               cut != 0 ? "cut-through" : "held");
    end

    if (reason != REJECT_CLOSE) env.close_exchange(x);
    if (reason == REJECT_REMOVE) env.install(l.slot, l.s_id, l.param, l);
    VerifyTests::settle(env);
  endtask

  static task rand_fence(Env env);
    Login full;
    Login bounded;
    Login removed;
    Login random;
    int rounds = 8;
    int index = 0;
    reject_e reasons[$] = '{
        REJECT_TOO_LONG,
        REJECT_PAST_BUFFER,
        REJECT_CRC,
        REJECT_ABORT,
        REJECT_CLOSE,
        REJECT_REMOVE
    };
    TbStats::watchdog = 40_000_000;
    env.start();
    env.mem.b_latency_min = 4;
    env.mem.b_latency_max = 96;
    env.install(1, 24'h3E5001, env.param(.rx_size(2112), .per_exch(2), .edtov(30000)), full);
    env.install(2, 24'h3E5002, env.param(
                .rx_size(env.max_payload < 1024 ? 128 : 1024), .per_exch(2), .edtov(30000)),
                bounded);
    env.install(3, 24'h3E5003, env.param(.rx_size(2112), .per_exch(2), .edtov(30000)), removed);
    env.install(4, 24'h3E5004, env.param(.rx_size(2112), .per_exch(2), .random(1), .edtov(30000)),
                random);
    for (int round = 0; round < rounds; round++) begin
      foreach (reasons[i]) begin
        Login l = chance(50) ? full : bounded;
        if (round > 0 && chance(30)) l = random;
        if (reasons[i] == REJECT_REMOVE) l = removed;
        fence_case(env, l, reasons[i], round == 0, index++);
      end
    end
    foreach (reasons[i]) begin
      $display("RESULT %s: %0d cut-through and %0d held rejected frames", reject_name(reasons[i]),
               cut_count[int'(reasons[i])], held_count[int'(reasons[i])]);
      env.check(
          cut_count[int'(reasons[i])] > 0, $sformatf(
          "stimulus: no rejected frame %s was cut-through in the model", reject_name(reasons[i])));
    end
    env.check_counters();
  endtask

  // ---- Dispatch -----------------------------------------------------------------------------
  static task run(Env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "rand_seqcnt_next": rand_seqcnt_next(env);
      "rand_fence": rand_fence(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
