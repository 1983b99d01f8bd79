// ============================================================================
// cfx_tb_tests_wide.svh : wide random traffic test and its directed cases
// ============================================================================

typedef class WideStream;

// ---- Login and exchange records of the wide test ------------------------------
class WideLogin;
  Login      l;
  int        slot;
  bit        limited;
  int        holds;
  Frame      last_sent;
  bit        gone;
  WideStream streams   [$];
endclass

class WideStream;
  Xchg      x;
  WideLogin owner;
  Frame     opener;
  Frame     items          [$];
  int       sequences_left;
  int       probes;
  int       set;
  int       post_tag;
  bit       posted;
  bit       ended;
  bit       closed;
  bit       terminated;
  bit       dead;
  bit       wrap_done;
  bit       counted;
endclass

class WideTest;
  Env               env;

  // ---- Knobs ------------------------------------------------------------------
  int               logins_wanted;
  int               exchanges_wanted;
  int               rounds;
  int               window;
  int               sequences_max;
  int               event_gap;
  int               margin;
  int               reset_round;
  bit               reclaim;
  bit               trace;
  int               skip;

  // ---- State ------------------------------------------------------------------
  WideLogin         logins           [$];
  WideStream        streams          [$];
  WideStream        active           [$];
  WideStream        pool             [$];
  Frame             sent             [$];
  int               set_keys[int];
  int               ox_next[int];
  int               live_exchanges;
  int               exchange_budget;
  int               ssb_budget;
  int               scatter_used;
  bit               stop;
  bit               traffic_done;
  bit               reset_done;
  bit        [23:0] s_id_next;

  // ---- Record -----------------------------------------------------------------
  int               events[string];
  int               drops[int];
  int               frames_total;
  int               four_access;
  int               peak_exchanges;
  int               peak_sequences;

  function new(Env env);
    this.env = env;
    logins_wanted = env.login_count / 2;
    exchanges_wanted = env.exch_count / 2;
    rounds = 3;
    window = env.seq_count / 3;
    sequences_max = 3;
    event_gap = 400;
    margin = 400;
    reset_round = 1;
    s_id_next = 24'h610000;
    void'($value$plusargs("wide_logins=%d", logins_wanted));
    void'($value$plusargs("wide_exchanges=%d", exchanges_wanted));
    void'($value$plusargs("wide_rounds=%d", rounds));
    void'($value$plusargs("wide_window=%d", window));
    void'($value$plusargs("wide_sequences=%d", sequences_max));
    void'($value$plusargs("wide_event_gap=%d", event_gap));
    void'($value$plusargs("wide_reset_round=%d", reset_round));
    trace = $test$plusargs("wide_trace");
    void'($value$plusargs("wide_skip=%h", skip));
    if (logins_wanted > env.login_count) logins_wanted = env.login_count;
    exchange_budget = env.exch_count - 64;
    if (exchanges_wanted > exchange_budget - 64) exchanges_wanted = exchange_budget - 64;
    ssb_budget = env.seq_count * 6 / 10;
    if (window < 4) window = 4;
  endfunction

  function void count(string what);
    if (trace) $display("EVENT [%0d] %s", TbStats::cycle, what);
    events[what] = events.exists(what) ? events[what] + 1 : 1;
  endfunction

  // ---- Waits that give way to a reset -----------------------------------------
  task cycles(int n);
    repeat (n) begin
      if (stop) return;
      @(negedge env.ctrl.clk);
    end
  endtask

  task wait_result(int tag, output int result);
    longint started = TbStats::cycle;
    result = tb_sb_command_result(tag);
    while (result < 0 && !stop) begin
      @(negedge env.ctrl.clk);
      result = tb_sb_command_result(tag);
      if (TbStats::cycle - started > 400000) begin
        env.error($sformatf("no completion for command tag %08h within 400000 cycles", tag));
        return;
      end
    end
  endtask

  // ---- Logins -------------------------------------------------------------------
  function bit [63:0] random_param(bit limited);
    int sizes[5] = '{256, 512, 1024, 2048, 2112};
    int mask = $urandom_range(9) != 0 ? 7 : $urandom_range(7, 1);
    return env.param(
        .rx_size(sizes[$urandom_range(4)]),
        .concurrent(limited ? $urandom_range(6, 2) : 255),
        .per_exch($urandom_range(2, 1)),
        .mask(mask),
        .random($urandom_range(1)),
        .ci($urandom_range(1)),
        .edtov(2000)
    );
  endfunction

  // Installs a login in slot; returns null when the block refuses it
  task install(int slot, bit [23:0] s_id, output WideLogin w);
    int code;
    bit limited = $urandom_range(7) == 0;
    bit [63:0] p = random_param(limited);
    env.login_command(`CFX_LOGIN_OP_INSTALL, slot, s_id, p, code);
    w = null;
    if (code != 0) return;
    w = new();
    w.l = new();
    w.l.slot = slot;
    w.l.s_id = s_id;
    w.l.param = p;
    w.slot = slot;
    w.limited = limited;
    if (trace)
      $display("LOGIN [%0d] slot %0d S_ID %06h param %016h", TbStats::cycle, slot, s_id, p);
    if (!ox_next.exists(int'(s_id))) ox_next[int'(s_id)] = 16'h0010;
  endtask

  task install_all();
    logins.delete();
    for (int slot = 0; slot < logins_wanted; slot++) begin
      WideLogin w;
      install(slot, s_id_next, w);
      s_id_next++;
      if (w != null) logins.push_back(w);
    end
  endtask

  // ---- Exchanges ----------------------------------------------------------------
  // OX_ID whose tag set holds fewer than three keys of this round, so that no
  // open depends on the order of a close and an open in one set
  function bit [15:0] pick_ox(WideLogin w, output int set);
    int s_id = int'(w.l.s_id);
    forever begin
      int ox = ox_next[s_id];
      ox_next[s_id] = ox >= 16'hFFF0 ? 16'h0010 : ox + 1;
      set = ref_dpi_tag_set(s_id, ox, env.exch_log2);
      if (!set_keys.exists(set)) set_keys[set] = 0;
      if (set_keys[set] < 3) begin
        set_keys[set]++;
        return 16'(ox);
      end
    end
  endfunction

  function int pick_policy(WideLogin w);
    int mask = int'(w.l.param[`CFX_LP_POLICY_MASK]);
    int policy;
    if ($urandom_range(49) == 0) return 3;
    do policy = $urandom_range(2); while (((mask >> policy) & 1) == 0 && $urandom_range(9) != 0);
    return policy;
  endfunction

  function WideStream new_stream(WideLogin w);
    WideStream s = new();
    int set;
    bit [15:0] ox = pick_ox(w, set);
    int policy = pick_policy(w);
    s.owner = w;
    s.set = set;
    s.x = new(w.l, ox, policy);
    s.x.next_seq_id = 8'h01;
    s.x.next_cnt = w.l.seqcnt_ci() ? 16'h1 : 16'h0;
    s.opener = env.command_frame(w.l, ox, policy, $urandom_range(96, 16));
    s.items.push_back(s.opener);
    s.sequences_left = $urandom_range(sequences_max, 1);
    w.streams.push_back(s);
    streams.push_back(s);
    live_exchanges++;
    if (live_exchanges > peak_exchanges) peak_exchanges = live_exchanges;
    return s;
  endfunction

  // The exchange id and RX_ID once the opener has been modeled and bound
  function bit resolve(WideStream s);
    if (s.x.exch >= 0) begin
      if (s.x.rx_id < 0) s.x.rx_id = ref_dpi_exchange_rx_id(s.x.exch);
      return 1;
    end
    if (!s.opener.modeled) return 0;
    if (!s.opener.opened) begin
      s.dead = 1;
      if (!s.counted) begin
        s.counted = 1;
        live_exchanges--;
      end
      return 0;
    end
    s.x.exch  = s.opener.exch;
    s.x.rx_id = ref_dpi_exchange_rx_id(s.x.exch);
    return 1;
  endfunction

  // ---- Buffers ------------------------------------------------------------------
  task post(WideStream s, bit list_error, bit wait_done, output int tag);
    Xchg x = s.x;
    int shift = $urandom_range(16, 12);
    int page = 1 << shift;
    int first = $urandom_range(page > 4096 ? 4095 : page - 1);
    int length = $urandom_range(3 * page - first > 98304 ? 98304 : 3 * page - first, 2048);
    int pages_needed = (first + length + page - 1) / page;
    longint pages[$];
    longint list;
    int base;
    int result;
    tag = -1;
    if (scatter_used + pages_needed > `CFX_SCATTER_ENTRIES - 8) return;
    host_pages(pages_needed, shift, pages);
    base = scatter_used;
    scatter_used += pages_needed;
    list = env.host.alloc_list(pages_needed);
    if (list_error) env.mem.add_error(list, list, 1'b0);
    tag = env.tag_next++;
    s.post_tag = tag;
    env.host.submit(`CFX_CMD_POST_BUFFER, x.rx_id, tag, length, shift, first, base, pages, 0,
                    list_error, list);
    if (trace)
      $display(
          "POST [%0d] S_ID %06h OX_ID %04h RX_ID %04h tag %0d length %0d shift %0d first %0d pages %016h..%016h list error %0d",
          TbStats::cycle,
          x.login.s_id,
          x.ox_id,
          x.rx_id,
          tag,
          length,
          shift,
          first,
          pages[0],
          pages[pages.size()-1] + page,
          list_error
      );
    if ($urandom_range(29) == 0) begin
      int byte_at = $urandom_range(length - 1);
      longint addr = pages[(first+byte_at)>>shift] + ((first + byte_at) & (page - 1));
      env.mem.add_error(addr, addr, 1'b1);
      count("data write error");
      if (trace)
        $display(
            "EVENT ... at offset %0d of S_ID %06h OX_ID %04h, address %016h",
            byte_at,
            x.login.s_id,
            x.ox_id,
            addr
        );
    end
    x.buffer_length = length;
    x.pages = pages;
    x.page_shift = shift;
    x.first_offset = first;
    if (wait_done) begin
      wait_result(tag, result);
      posted(s, result);
    end
  endtask

  function void host_pages(int count, int shift, ref longint pages[$]);
    pages.delete();
    env.host.alloc_pages(count, shift, pages);
  endfunction

  function void posted(WideStream s, int result);
    if (result == 0) begin
      s.posted = 1;
      s.x.next_offset = 0;
    end
  endfunction

  // ---- Sequences ----------------------------------------------------------------
  // SEQ_CNT steps of continuously increasing mode that bring the exchange
  // next to FFFFh, so that later sequences wrap
  function void wrap_prelude(WideStream s);
    Xchg x = s.x;
    bit [15:0] steps[4];
    bit use_rx = x.rx_id >= 0;
    steps[0] = x.next_cnt;
    steps[1] = 16'h7000 + 16'($urandom_range(255));
    steps[2] = 16'hE000 + 16'($urandom_range(255));
    steps[3] = 16'hFFF0 - 16'($urandom_range(12));
    for (int i = 0; i < 4; i++)
    s.items.push_back(
        env.data(x, x.next_seq_id, steps[i], x.next_offset + 64 * i, 64, i == 3, i == 0, use_rx, 1
        ));
    x.next_seq_id++;
    x.next_cnt = steps[3] + 16'd1;
    x.next_offset += 256;
    s.wrap_done = 1;
    count("SEQ_CNT wrap prelude");
  endfunction

  task make_sequence(WideStream s);
    Xchg x = s.x;
    Frame frames[$];
    int cap = x.login.rx_size() < env.max_payload ? x.login.rx_size() : env.max_payload;
    int frame_bytes = $urandom_range(2) == 0 ? cap : $urandom_range(cap, 16);
    int frame_count = $urandom_range(6, 1);
    int total = frame_bytes * frame_count;
    bit use_rx = x.rx_id >= 0 && $urandom_range(3) != 0;
    // a sequence without offsets is placed from byte 0, so only a first one goes without
    bit rel = $urandom_range(11) != 0 || (s.posted && x.next_offset != 0);
    bit random_mode = x.login.random_offset() && rel;
    bit last;
    if (!random_mode) total -= $urandom_range(frame_bytes - 1);
    if (s.posted) begin
      longint room = longint'(x.buffer_length) - x.next_offset;
      if (room < 64) begin
        s.ended = 1;
        return;
      end
      if (total > room && $urandom_range(9) != 0) begin
        frame_count = int'(room / frame_bytes);
        if (frame_count == 0) begin
          frame_bytes = int'(room);
          frame_count = 1;
        end
        total = frame_bytes * frame_count;
      end
      if (x.login.seqcnt_ci() && !s.wrap_done && x.policy != POLICY_DISCARD_EXCH &&
          x.next_cnt < 16'h1000 && room > total + 256 && $urandom_range(
              3
          ) == 0) begin
        wrap_prelude(s);
        return;
      end
    end
    s.sequences_left--;
    last = s.sequences_left == 0 && $urandom_range(2) == 0;
    env.send_sequence(x, total, frame_bytes, frames, use_rx, rel, 0);
    if (last) begin
      frames[frames.size()-1].flags[FL_LAST_SEQ] = 1'b1;
      s.ended = 1;
      count("last sequence");
    end

    // offsets in random mode: reversed or shuffled, frames keep their SEQ_CNT order
    if (random_mode && frames.size() > 1) begin
      longint offsets[$];
      foreach (frames[k]) offsets.push_back(frames[k].parameter_);
      if ($urandom_range(1)) offsets.reverse();
      else offsets.shuffle();
      foreach (frames[k]) frames[k].parameter_ = 32'(offsets[k]);
      count("random offsets permuted");
    end else if (rel && frames.size() > 1 && $urandom_range(32) == 0) begin
      int k = $urandom_range(frames.size() - 1, 1);
      frames[k].parameter_ += 32'd32;
      count("offset mismatch");
    end
    if ($urandom_range(49) == 0) begin
      Frame f = frames[$urandom_range(frames.size()-1)];
      int   length = cap + 4 * $urandom_range(16, 1);
      int   old = f.payload.size();
      f.payload = new[length] (f.payload);
      for (int i = old; i < length; i++) f.payload[i] = 8'($urandom());
      count("oversize frame");
    end

    // losses, CRC errors and duplicates
    foreach (frames[k]) begin
      int roll = $urandom_range(999);
      // keep end frames while many sequences are open, because no timer ends them yet
      if (k == frames.size() - 1 && ref_dpi_open_sequences() > ssb_budget / 2 && roll < 65)
        roll = 500;
      if (roll < 25) begin
        count("frame lost");
        continue;
      end
      if (roll < 65) begin
        s.items.push_back(TestLib::corrupt(frames[k], $urandom_range(7)));
        count("CRC-bad frame");
        if (roll < 35) continue;
      end
      s.items.push_back(frames[k]);
      // copies only in continuously increasing mode, as the specification
      // assumes no duplicates in normal mode
      if (roll >= 975 && x.login.seqcnt_ci()) begin
        s.items.push_back(frames[k].copy());
        count("duplicate frame");
      end
    end
  endtask

  // One frame of an exchange that has ended for the testbench
  function void make_probe(WideStream s);
    Xchg x = s.x;
    bit [15:0] cnt = x.login.seqcnt_ci() ? x.next_cnt : 16'h0;
    s.items.push_back(env.data(x, x.next_seq_id, cnt, x.next_offset, 64, 1, 1, x.rx_id >= 0, 1));
    x.next_seq_id++;
    if (x.login.seqcnt_ci()) x.next_cnt++;
    count("probe frame");
  endfunction

  task refill(WideStream s);
    if (s.dead || !resolve(s)) return;
    if (!s.ended && s.sequences_left > 0) begin
      if (ref_dpi_open_sequences() > ssb_budget) return;
      make_sequence(s);
      if (ref_dpi_open_sequences() > peak_sequences) peak_sequences = ref_dpi_open_sequences();
    end else if (s.probes > 0) begin
      make_probe(s);
      s.probes--;
    end else begin
      s.dead = 1;
    end
  endtask

  // ---- Traffic ------------------------------------------------------------------
  task traffic();
    while (!stop) begin
      bit sent_one = 0;
      while (active.size() < window && pool.size() != 0) active.push_back(pool.pop_front());
      if (active.size() == 0) break;
      if (env.mac.queue.num() >= 2) begin
        @(negedge env.ctrl.clk);
        continue;
      end
      for (int tries = 0; tries < 8 && !sent_one && active.size() != 0; tries++) begin
        int k = $urandom_range(active.size() - 1);
        WideStream s = active[k];
        if (s.owner.holds != 0) continue;
        if (s.items.size() == 0) refill(s);
        if (s.items.size() == 0) begin
          if (s.dead) active.delete(k);
          continue;
        end
        begin
          Frame f = s.items.pop_front();
          env.send(f);
          s.owner.last_sent = f;
          sent.push_back(f);
          sent_one = 1;
        end
      end
      if (!sent_one) @(negedge env.ctrl.clk);
    end
    traffic_done = 1;
  endtask

  // ---- Holds --------------------------------------------------------------------
  // Frames of the login are held back and drained, so that a command reaches
  // the pipeline after every earlier frame of the login, as the model has it.
  task hold(WideLogin w);
    w.holds++;
    while (!stop && w.last_sent != null && !w.last_sent.done) @(negedge env.ctrl.clk);
    // A backlog in the block can keep the frame before its end pass long after
    // the MAC took it, and a command must not reach the pipeline before that.
    if (w.last_sent != null && !w.last_sent.aborted && w.last_sent.number >= 0)
      for (int i = 0; i < 20000 && !stop && !end_passed(w.last_sent.number); i++)
        @(negedge env.ctrl.clk);
    cycles(margin);
  endtask

  function bit end_passed(int number);
    int ahead;
    if (!TbStats::tracker_observed) return 1'b1;
    if (TbStats::end_tag < 0) return 1'b0;
    ahead = (number - TbStats::end_tag) & 16'hFFFF;
    return ahead == 0 || ahead >= 32768;
  endfunction

  task release_login(WideLogin w);
    w.holds--;
  endtask

  function WideStream pick_stream(bit need_rx_id, bit open_only);
    for (int tries = 0; tries < 32; tries++) begin
      WideStream s;
      if (active.size() == 0) return null;
      s = active[$urandom_range(active.size()-1)];
      if (s.owner.holds != 0 || s.owner.gone || s.closed || s.dead) continue;
      if (need_rx_id && (s.x.exch < 0 || s.x.rx_id < 0)) continue;
      if (open_only && s.ended) continue;
      return s;
    end
    return null;
  endfunction

  function WideLogin pick_login();
    for (int tries = 0; tries < 32; tries++) begin
      WideLogin w;
      if (logins.size() == 0) return null;
      w = logins[$urandom_range(logins.size()-1)];
      if (w.holds == 0 && !w.gone) return w;
    end
    return null;
  endfunction

  // ---- Events -------------------------------------------------------------------
  task event_post();
    WideStream s = pick_stream(1, 1);
    int tag;
    if (s == null || s.posted) return;
    hold(s.owner);
    if (!stop) begin
      bit list_error = $urandom_range(9) == 0;
      post(s, list_error, 1, tag);
      count(list_error ? "POST_BUFFER with a page list read error" : "POST_BUFFER in traffic");
    end
    release_login(s.owner);
  endtask

  task event_abort(bit close);
    WideStream s = pick_stream(1, 0);
    int tag;
    int result;
    longint none[$];
    if (s == null) return;
    hold(s.owner);
    if (!stop) begin
      tag = env.tag_next++;
      env.host.submit(close ? `CFX_CMD_CLOSE_EXCHANGE : `CFX_CMD_ABORT_EXCHANGE, s.x.rx_id, tag, 0,
                      0, 0, 0, none);
      wait_result(tag, result);
      s.ended  = 1;
      s.probes = $urandom_range(2);
      if (close) closed(s);
      count(close ? "CLOSE_EXCHANGE in traffic" : "ABORT_EXCHANGE in traffic");
      if (trace)
        $display(
            "EVENT ... on S_ID %06h OX_ID %04h RX_ID %04h result %0d",
            s.x.login.s_id,
            s.x.ox_id,
            s.x.rx_id,
            result
        );
    end
    release_login(s.owner);
  endtask

  function void closed(WideStream s);
    s.closed = 1;
    if (!s.counted) begin
      s.counted = 1;
      live_exchanges--;
      set_keys[s.set]--;
    end
  endfunction

  function void event_abts();
    WideStream s = pick_stream(0, 1);
    int at;
    if (s == null || s.x.exch < 0) return;
    at = $urandom_range(s.items.size());
    s.items.insert(at, TestLib::abts(env, s.x, s.x.rx_id >= 0 && $urandom_range(1)));
    s.ended  = 1;
    s.probes = $urandom_range(1);
    count("ABTS in traffic");
    if (trace)
      $display(
          "EVENT ... on S_ID %06h OX_ID %04h RX_ID %04h at %0d of %0d",
          s.x.login.s_id,
          s.x.ox_id,
          s.x.rx_id,
          at,
          s.items.size()
      );
  endfunction

  function void event_open();
    WideLogin w = pick_login();
    if (w == null || live_exchanges >= exchange_budget) return;
    pool.push_front(new_stream(w));
    count("exchange opened in traffic");
  endfunction

  // Closes every exchange of the login that the testbench still holds open
  task close_login_exchanges(WideLogin w);
    int tags[$];
    int result;
    longint none[$];
    foreach (w.streams[i]) begin
      WideStream s = w.streams[i];
      if (s.closed) continue;
      if (s.x.exch < 0 && !s.opener.modeled) begin
        s.items.delete();
        s.dead = 1;
        if (!s.counted) begin
          s.counted = 1;
          live_exchanges--;
          set_keys[s.set]--;
        end
        continue;
      end
      void'(resolve(s));
      if (s.x.exch < 0) continue;
      s.x.rx_id = ref_dpi_exchange_rx_id(s.x.exch);
      tags.push_back(env.tag_next);
      env.host.submit(`CFX_CMD_CLOSE_EXCHANGE, s.x.rx_id, env.tag_next++, 0, 0, 0, 0, none);
      s.items.delete();
      s.ended = 1;
      s.dead  = 1;
      closed(s);
    end
    foreach (tags[i]) wait_result(tags[i], result);
  endtask

  // Re-login or removal in traffic. Without the reclaim pass the login's
  // exchanges are closed first, so the outcome does not depend on the pass.
  task event_login();
    WideLogin w = pick_login();
    int code;
    int op = $urandom_range(2);
    int mark;
    int ordered[$];
    if (w == null) return;
    hold(w);
    if (stop) begin
      release_login(w);
      return;
    end
    if (!reclaim) close_login_exchanges(w);
    foreach (w.streams[i]) begin
      WideStream s = w.streams[i];
      if (s.closed) continue;
      void'(resolve(s));
      if (s.x.exch >= 0 && s.x.rx_id >= 0) ordered.push_back(s.x.rx_id);
    end
    mark = completion_mark();
    if (op == 0) begin
      env.login_command(`CFX_LOGIN_OP_REMOVE, w.slot, 24'h0, 0, code);
      count("login removed in traffic");
    end else begin
      bit [63:0] p = w.l.param;
      if (op == 2) begin
        p = random_param(w.limited);
        env.login_command(`CFX_LOGIN_OP_STAGE, w.slot, 24'h0, p, code);
        count("parameters staged");
      end
      env.login_command(`CFX_LOGIN_OP_RELOGIN, w.slot, 24'h0, 0, code);
      count("re-login in traffic");
      begin
        Login fresh = new();
        fresh.slot = w.slot;
        fresh.s_id = w.l.s_id;
        fresh.param = p;
        w.l = fresh;
      end
    end
    if (reclaim) wait_terminated(mark, ordered, "login command in traffic");

    // exchanges of the old login end; a few of their frames follow as probes
    foreach (w.streams[i]) begin
      WideStream s = w.streams[i];
      if (s.dead) continue;
      s.items.delete();
      s.ended = 1;
      s.terminated = 1;
      s.probes = reclaim && s.x.rx_id >= 0 && $urandom_range(3) == 0;
      if (s.x.exch < 0 && !s.opener.modeled) s.dead = 1;
    end
    if (op == 0) begin
      // the removed S_ID, then a new login in the slot
      Frame f = env.command_frame(w.l, 16'hFFFE, POLICY_PROCESS);
      env.send(f);
      w.gone = 1;
      while (!stop && !f.done) @(negedge env.ctrl.clk);
      cycles(margin + $urandom_range(300));
      begin
        WideLogin fresh;
        bit [23:0] s_id = w.l.s_id;
        if ($urandom_range(1)) begin
          s_id = s_id_next;
          s_id_next++;
        end
        install(w.slot, s_id, fresh);
        if (fresh != null) begin
          foreach (logins[i]) if (logins[i] == w) logins[i] = fresh;
          for (int i = $urandom_range(6, 2); i > 0; i--) pool.push_front(new_stream(fresh));
          count("login installed again in traffic");
        end
      end
    end else begin
      w.streams.delete();
      for (int i = $urandom_range(6, 2); i > 0; i--) pool.push_front(new_stream(w));
    end
    release_login(w);
  endtask

  task event_cpl_pause();
    env.host.cpl_pause = 1'b1;
    cycles($urandom_range(3000, 300));
    env.host.cpl_pause = 1'b0;
    cycles(margin);
    count("completion ring paused");
  endtask

  function void event_axi();
    env.mem.backpressure($urandom_range(40));
    env.mem.b_latency_max = $urandom_range(120, 8);
    count("AXI backpressure changed");
  endfunction

  task event_reset();
    stop = 1;
    env.reset_block($urandom_range(12, 3));
    reset_done = 1;
    count("reset under traffic");
  endtask

  // The reset comes after one to three frames per exchange, well before the
  // round's traffic ends at any build size
  task events_loop(bit do_reset);
    int reset_at = do_reset ? $urandom_range(3 * streams.size(), streams.size()) : -1;
    while (!traffic_done && !stop) begin
      int roll;
      cycles($urandom_range(event_gap * 2, 1));
      if (stop || traffic_done) break;
      if (reset_at >= 0 && sent.size() >= reset_at) begin
        event_reset();
        break;
      end
      roll = $urandom_range(99);
      if (roll < 16) begin
        if (!skip[0]) event_post();
      end else if (roll < 28) begin
        if (!skip[1]) event_abort(0);
      end else if (roll < 44) begin
        if (!skip[2]) event_abort(1);
      end else if (roll < 56) begin
        if (!skip[3]) event_abts();
      end else if (roll < 72) begin
        if (!skip[4]) event_open();
      end else if (roll < 84) begin
        if (!skip[5]) event_login();
      end else if (roll < 90) begin
        if (!skip[6]) event_cpl_pause();
      end else if (!skip[7]) begin
        event_axi();
      end
    end
  endtask

  // ---- Completion checks of the reclaim pass -----------------------------------
  localparam int TERMINATE_WAIT = 4000;

  function int completion_mark();
    return env.host.completions.size();
  endfunction

  // RX_IDs of the list that have no TERMINATED entry in memory yet
  function int terminated_missing(int mark, int rx_ids[$]);
    int seen[int];
    int index = env.host.cpl_consumer;
    bit phase = env.host.cpl_phase;
    int missing = 0;
    for (int i = mark; i < env.host.completions.size(); i++)
    if (env.host.completions[i][`CFX_CPL_TYPE] == `CFX_CPL_TERMINATED)
      seen[int'(env.host.completions[i][`CFX_CPL_RX_ID])] = 1;
    for (int i = 0; i < (1 << env.host.cpl_log2); i++) begin
      bit [255:0] entry;
      tb_mem_peek_beat(CPL_BASE + 32 * index, entry);
      if (entry[`CFX_CPL_PHASE] != phase) break;
      if (entry[`CFX_CPL_TYPE] == `CFX_CPL_TERMINATED) seen[int'(entry[`CFX_CPL_RX_ID])] = 1;
      index = (index + 1) % (1 << env.host.cpl_log2);
      if (index == 0) phase = !phase;
    end
    foreach (rx_ids[i]) if (!seen.exists(rx_ids[i])) missing++;
    return missing;
  endfunction

  // TERMINATED entries can follow DONE, as the pipeline executes the pass's
  // requests, so they are awaited for a bounded time after it
  task wait_terminated(int mark, int rx_ids[$], string label);
    longint started = TbStats::cycle;
    longint bound = TERMINATE_WAIT + 64 * rx_ids.size();
    int missing = terminated_missing(mark, rx_ids);
    while (missing != 0 && !stop && TbStats::cycle - started <= bound) begin
      @(negedge env.ctrl.clk);
      missing = terminated_missing(mark, rx_ids);
    end
    if (missing != 0 && !stop)
      env.error($sformatf(
                "%s: %0d of %0d exchanges of the stale login without a TERMINATED entry %0d cycles after DONE",
                label,
                missing,
                rx_ids.size(),
                bound
                ));
  endtask

  // ---- Rounds -------------------------------------------------------------------
  task start_round(int round);
    Frame openers[$];
    int tags[$];
    int tag;
    int result;
    streams.delete();
    active.delete();
    pool.delete();
    set_keys.delete();
    sent.delete();
    live_exchanges = 0;
    scatter_used = 0;
    env.host.scatter_next = 0;
    env.mem.clear_errors();
    env.mem.backpressure($urandom_range(30));
    env.mem.b_latency_max = $urandom_range(100, 8);
    foreach (logins[i]) logins[i].streams.delete();

    // exchanges across every login, then buffers for most of them
    for (int i = 0; i < exchanges_wanted; i++) begin
      WideStream s = new_stream(logins[i%logins.size()]);
      void'(s.items.pop_front());
      env.send(s.opener);
      openers.push_back(s.opener);
      if (i % 512 == 511) env.wait_quiet(400000);
    end
    env.wait_quiet(400000);
    foreach (streams[i]) void'(resolve(streams[i]));
    begin
      longint addr = UNS_BASE + 4096 * $urandom_range((1 << env.host.uns_log2) - 1) + 96;
      env.mem.add_error(addr, addr, 1'b1);
    end
    foreach (streams[i]) begin
      WideStream s = streams[i];
      if (s.dead || s.x.rx_id < 0 || $urandom_range(3) == 0) continue;
      post(s, $urandom_range(99) == 0, 0, tag);
      if (tag >= 0) tags.push_back(tag);
      else continue;
      if (tags.size() == 64) begin
        foreach (tags[k]) begin
          wait_result(tags[k], result);
        end
        tags.delete();
      end
    end
    foreach (tags[k]) wait_result(tags[k], result);
    env.wait_quiet(400000);
    foreach (streams[i]) begin
      WideStream s = streams[i];
      if (s.x.buffer_length != 0 && !s.posted) posted(s, tb_sb_command_result(s.post_tag));
    end
    foreach (streams[i]) if (!streams[i].dead) pool.push_back(streams[i]);
    pool.shuffle();
    $display("RESULT wide round %0d: %0d logins, %0d exchanges open, %0d with a buffer", round,
             logins.size(), live_exchanges, count_posted());
  endtask

  function int count_posted();
    int n = 0;
    foreach (streams[i]) if (streams[i].posted) n++;
    return n;
  endfunction

  task end_round(int round);
    int tags[$];
    int result;
    longint none[$];
    env.wait_quiet(400000);
    tally();
    env.check_counters();
    foreach (streams[i]) begin
      WideStream s = streams[i];
      if (s.closed) continue;
      void'(resolve(s));
      if (s.x.exch < 0) continue;
      s.x.rx_id = ref_dpi_exchange_rx_id(s.x.exch);
      if (s.x.rx_id < 0) begin
        env.error($sformatf(
                  "exchange OX_ID %04h S_ID %06h has no RX_ID at the end of the round",
                  s.x.ox_id,
                  s.x.login.s_id
                  ));
        continue;
      end
      tags.push_back(env.tag_next);
      env.host.submit(`CFX_CMD_CLOSE_EXCHANGE, s.x.rx_id, env.tag_next++, 0, 0, 0, 0, none);
      closed(s);
    end
    foreach (tags[i]) wait_result(tags[i], result);
    env.wait_quiet(400000);
    env.check_counters();
    env.check(ref_dpi_live_exchanges() == 0, $sformatf(
              "%0d exchanges still live in the model after every close", ref_dpi_live_exchanges()));
    tally();
  endtask

  // Drop reasons of the frames sent, and context accesses per frame
  function void tally();
    foreach (sent[i]) begin
      if (!sent[i].modeled) continue;
      if (trace)
        $display(
            "FRAME [%0d] drop %0d exch %0d flags %03h sof %0d %s",
            sent[i].header_cycle,
            sent[i].drop,
            sent[i].exch,
            sent[i].flags,
            sent[i].sof,
            sent[i].describe()
        );
      drops[sent[i].drop] = drops.exists(sent[i].drop) ? drops[sent[i].drop] + 1 : 1;
      frames_total++;
    end
    sent.delete();
    foreach (TbStats::context_total[frame]) begin
      int total = TbStats::context_total[frame];
      int fclass = TbStats::frame_class_of.exists(frame) ? TbStats::frame_class_of[frame] : -1;
      if (fclass <= REF_FC_NONE || total <= 3) continue;
      if (total == 4 && (fclass == REF_FC_OPEN_SEQ || fclass == REF_FC_SINGLE)) four_access++;
      else
        env.error($sformatf("frame %0d (class %0d) made %0d context accesses", frame, fclass, total
                  ));
    end
    TbStats::clear_context();
  endfunction

  task run_round(int round);
    start_round(round);
    stop = 0;
    traffic_done = 0;
    reset_done = 0;
    fork
      traffic();
      events_loop(round == reset_round);
    join
    if (reset_done) begin
      tally();
      env.wait_init();
      env.setup(.cmd_log2(12), .cpl_log2(9), .uns_log2(12));
      env.set_tick(0);
      env.check_counters();
      stop = 0;
      streams.delete();
      install_all();
      return;
    end
    end_round(round);
  endtask

  task run();
    TbStats::watchdog = 400_000_000;
    env.mac.keep_history = 1'b0;
    env.mac.gap_percent = 5;
    if (reclaim) env.reclaim_built = 1;
    env.start(.cmd_log2(12), .cpl_log2(9), .uns_log2(12));

    // The model keeps every sequence open here, so the tick stops
    env.set_tick(0);
    install_all();
    for (int round = 0; round < rounds; round++) begin
      run_round(round);
      // a failing run stops early, because every later wait would time out
      if (tb_sb_errors() != 0) begin
        env.note($sformatf("stopping after round %0d with errors", round));
        break;
      end
    end
    report();
  endtask

  function void report();
    string line;
    $display("RESULT wide: %0d frames modeled, peak %0d exchanges and %0d sequences open",
             frames_total, peak_exchanges, peak_sequences);
    foreach (events[what]) $display("RESULT wide event %s: %0d", what, events[what]);
    foreach (drops[reason])
    $display("RESULT wide frames with drop reason %0d: %0d", reason, drops[reason]);
    $display(
        "RESULT wide: %0d frames made 4 context accesses (opening a sequence while another is open)",
        four_access);
  endfunction
endclass

// ---- Directed cases of the wide test's findings ---------------------------------
class WideCases;
  static function Frame frame(Env env, Xchg x, int seq_id, int cnt, longint offset, int length,
                              bit end_seq, bit sof);
    return env.data(x, 8'(seq_id), 16'(cnt), offset, length, end_seq, sof);
  endfunction

  // ABTS for an exchange that discards after a loss under Discard Exchange
  static task c1_abts_discarding(Env env);
    Login l;
    Xchg  x;
    env.start();
    env.install(1, 24'h7C0001, env.param(), l);
    TestLib::open_posted(env, l, 16'h0100, POLICY_DISCARD_EXCH, 65536, x);
    TestLib::expect_frame(env, frame(env, x, 1, 0, 0, 512, 0, 1), 0, "first frame");
    TestLib::expect_frame(env, frame(env, x, 1, 2, 1024, 512, 0, 0), 12, "frame after the gap");
    TestLib::expect_frame(env, TestLib::abts(env, x), 0, "ABTS of the discarding exchange");
    TestLib::expect_frame(env, frame(env, x, 1, 3, 1536, 512, 1, 0), 13, "frame after the ABTS");
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
  endtask

  // ABORTED after a sequence that ended discarded: the SEQ_CNT of its
  // discarded frames is the highest received
  static task c2_aborted_highest(Env env);
    Login l;
    Xchg  x;
    env.start();
    env.install(1, 24'h7C0002, env.param(.random(1), .ci(1)), l);
    TestLib::open_posted(env, l, 16'h0100, POLICY_DISCARD_SEQ, 65536, x);
    TestLib::expect_frame(env, frame(env, x, 1, 1, 0, 256, 0, 1), 0, "sequence 1 first frame");
    TestLib::expect_frame(env, frame(env, x, 1, 2, 256, 256, 0, 0), 0, "sequence 1 middle frame");
    TestLib::expect_frame(env, frame(env, x, 1, 3, 512, 256, 1, 0), 0, "sequence 1 end frame");
    TestLib::expect_frame(env, frame(env, x, 2, 4, 768, 256, 0, 1), 0, "sequence 2 first frame");
    TestLib::expect_frame(env, frame(env, x, 2, 16'h706E, 1024, 256, 0, 0), 12, "gap");
    TestLib::expect_frame(env, frame(env, x, 2, 16'hE0EC, 1280, 256, 0, 0), 12, "discarded");
    TestLib::expect_frame(env, frame(env, x, 2, 16'hFFE5, 1536, 256, 1, 0), 12,
                          "discarded end frame");
    TestLib::expect_frame(env, TestLib::abts(env, x, 0), 0, "ABTS by key");
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
  endtask

  // A flagged frame whose gap ends an open sequence of a login at its limit
  static task c3_gap_before_limit(Env env);
    Login l;
    Xchg  x;
    Xchg  y;
    env.start();
    env.install(1, 24'h7C0003, env.param(.concurrent(2), .ci(1)), l);
    TestLib::open_posted(env, l, 16'h0100, POLICY_PROCESS, 65536, x);
    TestLib::open_posted(env, l, 16'h0101, POLICY_PROCESS, 65536, y);
    TestLib::expect_frame(env, frame(env, y, 1, 1, 0, 256, 0, 1), 0,
                          "other exchange, open sequence");
    TestLib::expect_frame(env, frame(env, x, 1, 1, 0, 256, 0, 1), 0, "sequence 1 first frame");
    TestLib::expect_frame(env, frame(env, x, 2, 3, 512, 256, 0, 1), 0,
                          "sequence 2 first frame after the lost end of sequence 1");
    TestLib::expect_frame(env, frame(env, x, 2, 4, 768, 256, 1, 0), 0, "sequence 2 end frame");
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
    env.close_exchange(y);
  endtask

  // A flagged frame after a sequence that opened without its first frame and
  // was discarded: the frames between were received or already reported
  static task c4_gap_after_discard(Env env);
    Login l;
    Xchg  x;
    env.start();
    env.install(1, 24'h7C0004, env.param(.ci(1)), l);
    TestLib::open_posted(env, l, 16'h0100, POLICY_DISCARD_SEQ, 65536, x);
    TestLib::expect_frame(env, frame(env, x, 1, 1, 0, 256, 0, 1), 0, "sequence 1 first frame");
    TestLib::expect_frame(env, frame(env, x, 1, 2, 256, 256, 0, 0), 0, "sequence 1 middle frame");
    TestLib::expect_frame(env, frame(env, x, 2, 5, 1024, 256, 0, 0), 12,
                          "sequence 2 without its first frame");
    TestLib::expect_frame(env, frame(env, x, 2, 6, 1280, 256, 1, 0), 12, "sequence 2 end frame");
    TestLib::expect_frame(env, frame(env, x, 3, 7, 1536, 256, 1, 1), 0,
                          "single-frame sequence 3 at the next SEQ_CNT");
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
  endtask

  // A copy of a frame refused at the limit, in continuously increasing mode:
  // it is behind the next SEQ_CNT and matches no open sequence, so it is stale
  static task c6_refused_copy(Env env);
    Login l;
    Xchg  x;
    Xchg  y;
    Frame f;
    env.start();
    env.install(1, 24'h7C0006, env.param(.concurrent(1), .ci(1)), l);
    TestLib::open_posted(env, l, 16'h0100, POLICY_DISCARD_SEQ, 65536, x);
    TestLib::open_posted(env, l, 16'h0101, POLICY_DISCARD_SEQ, 65536, y);
    TestLib::expect_frame(env, frame(env, y, 1, 1, 0, 256, 0, 1), 0, "open sequence of the login");
    TestLib::expect_frame(env, frame(env, x, 1, 1, 0, 256, 0, 1), 11, "first frame refused");
    f = frame(env, x, 1, 2, 256, 256, 0, 0);
    TestLib::expect_frame(env, f, 11, "second frame refused");
    // a frame of the refused SEQ_ID without the start flag is never stale,
    // even behind the next SEQ_CNT, so the copy meets the limit again
    TestLib::expect_frame(env, f.copy(), 11, "copy of the second frame");
    TestLib::expect_frame(env, frame(env, y, 1, 2, 256, 256, 1, 0), 0, "end of the open sequence");
    TestLib::expect_frame(env, frame(env, x, 2, 3, 512, 256, 1, 1), 0, "single-frame sequence");
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
    env.close_exchange(y);
  endtask

  // A write error on the first frame of a sequence whose start ends an older one
  static task c5_write_error_held(Env env);
    Login   l;
    Xchg    x;
    longint addr;
    env.start();
    env.install(1, 24'h7C0005, env.param(.random(1), .ci(1)), l);
    TestLib::open_posted(env, l, 16'h0100, POLICY_DISCARD_SEQ, 65536, x);
    addr = x.pages[0] + 1024 + 34;
    env.mem.add_error(addr, addr, 1'b1);
    TestLib::expect_frame(env, frame(env, x, 1, 1, 512, 256, 0, 1), 0, "sequence 1 first frame");
    TestLib::expect_frame(env, frame(env, x, 1, 2, 256, 256, 0, 0), 0, "sequence 1 middle frame");
    TestLib::expect_frame(env, frame(env, x, 2, 4, 1024, 256, 0, 1), 0,
                          "sequence 2 first frame, with a write error");
    TestLib::expect_frame(env, frame(env, x, 2, 5, 768, 256, 1, 0), 0, "sequence 2 end frame");
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
  endtask
endclass
